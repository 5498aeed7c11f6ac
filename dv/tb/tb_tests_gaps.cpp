#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#if __has_include("Vjv_top__Dpi.h")
#include "Vjv_top__Dpi.h"
#endif
#include "jv_regs.h"
#include "tb_env.h"

using namespace tb;

namespace {

// reports of the bound checkers and of the load-stream monitor
struct CheckerLog {
  std::string expected;  // an assertion a negative test provokes on purpose
  int expected_ctx = -1;
  std::vector<int64_t> hits;
  int64_t room_low[kCtx] = {};

  // the load stream at the port, this cycle and in total
  bool stalled = false;
  int beat_ctx = 0;
  int64_t beats[kCtx] = {};
};

CheckerLog g_log;

const unsigned kModes[5] = {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM};

void init_regs(Env& e, int c) {
  for (int r = 0; r < kArchRegs; r++) e.push(c, load(unsigned(r), gen_vec(e.rng, PROF_NORMAL)));
}

ScriptOp at(ScriptOp s, int64_t cycle) {
  s.at = cycle;
  return s;
}

int64_t wait_flush(Env& e, int c, size_t before, int64_t timeout = 2000) {
  e.run_until([&] { return e.flush_cycles[c].size() > before; }, timeout, "a trap");
  return e.flush_cycles[c].size() > before ? e.flush_cycles[c].back() : -1;
}

struct PairOps {
  unsigned acc, va, vb;
};

// accumulator pairs split between banks 0/1 and 2/3, with va and vb in the other two banks
void fmaw_pair(Env& e, int c, int k) {
  unsigned acc = unsigned(2 * (k % 8));
  unsigned va = (acc % 4 == 0 ? 18u : 16u) + 4u * unsigned((k / 2) % 2);
  e.push(c, fmaw_vv(acc, va, va + 1, acc));
  e.push(c, cvt_n(24u + unsigned(k % 8), acc));
}

// each context's convert queue filled behind a held load, with the other three streaming FMAW/CVT.N pairs
void test_cvt_queue_full(Env& e) {
  for (int c = 0; c < kCtx; c++) init_regs(e, c);
  e.drain();
  int next[kCtx] = {};
  for (int c = 0; c < kCtx; c++) {
    for (int j = 0; j < kCtx; j++) e.set_ctrl(j, j == c ? 8 : 1, false, RM_RNE);
    size_t writes = e.write_log[c].size();
    size_t retires = e.retire_log[c].size();
    int64_t groups = e.cvt_in_count[c];
    int64_t low_before = g_log.room_low[c];
    int64_t others_before = 0;
    for (int j = 0; j < kCtx; j++) others_before += j == c ? 0 : e.retired[j];

    // every convert reads v1, which the held LD writes
    e.load_hold[c] = true;
    e.push(c, load(1, gen_vec(e.rng, PROF_NORMAL)));
    const int converts = 15;
    int expected_groups = 0;
    for (int i = 0; i < converts; i++) {
      switch (i % 3) {
        case 0:
          e.push(c, cvt_n(10u + unsigned(i % 6), 0, kModes[i % 5]));
          expected_groups += 2;
          break;
        case 1:
          e.push(c, mov(16u + unsigned(i % 6), 1));
          expected_groups += 1;
          break;
        default:
          e.push(c, cvt_w(22u + 2u * unsigned(i % 3), 1));
          expected_groups += 2;
          break;
      }
    }
    for (int t = 0; t < 200; t++) {
      for (int j = 0; j < kCtx; j++)
        if (j != c && e.core[j].script.size() < 4) fmaw_pair(e, j, next[j]++);
      e.step();
    }
    int64_t low = g_log.room_low[c] - low_before;
    int64_t others = -others_before;
    for (int j = 0; j < kCtx; j++) others += j == c ? 0 : e.retired[j];
    e.load_hold[c] = false;
    for (int j = 0; j < kCtx; j++)
      if (j != c) e.core[j].script.clear();
    e.drain();

    // nothing lost: every op written retires in order and every convert group entered the unit
    size_t written = e.write_log[c].size() - writes;
    size_t retired = e.retire_log[c].size() - retires;
    int64_t entered = e.cvt_in_count[c] - groups;
    bool order = written == retired;
    for (size_t i = 0; order && i < written; i++)
      order = e.write_log[c][writes + i].second == e.retire_log[c][retires + i].second;
    e.measure("ctx %d: convert queue full for %lld of 200 cycles behind the held LD; other contexts retired %lld ops "
              "meanwhile; %zu ops written, %zu retired, %lld of %d convert groups entered the unit",
              c, (long long)low, (long long)others, written, retired, (long long)entered, expected_groups);
    if (low < 100) e.error("ctx %d: cvt_room was low for only %lld cycles while the LD was held", c, (long long)low);
    if (others == 0) e.error("ctx %d: the other contexts retired nothing while its convert queue was full", c);
    if (written != size_t(converts + 1) || !order)
      e.error("ctx %d: %zu ops written and %zu retired, or retired out of order", c, written, retired);
    if (entered != expected_groups)
      e.error("ctx %d: %lld convert groups entered the unit, expected %d", c, (long long)entered, expected_groups);
  }
  for (int j = 0; j < kCtx; j++) e.set_ctrl(j, 1, false, RM_RNE);
  e.dump_regs();
  e.final_checks();
}

// bf16 operands whose product overflows fp32, and whose product is tiny and inexact
const uint16_t kHuge = 0x7f00;
const uint16_t kTiny = 0x1a81;

struct UnderflowCase {
  unsigned opcode;
  int overflow;   // element that overflows
  int underflow;  // element that underflows
};

// context 0 traps on overflow while another lane or group of the same op underflows
void test_trap_record_uf(Env& e) {
  static const UnderflowCase cases[4] = {
      {OPC_FMAW_VV, 3, 5}, {OPC_FMAW_VV, 18, 7}, {OPC_FMAW_VV, 2, 30}, {OPC_FMA_VV, 9, 1}};
  init_regs(e, 0);
  e.drain();
  const unsigned wanted = FLAG_OF | FLAG_UF | FLAG_NX;
  int checked = 0;
  for (const UnderflowCase& u : cases) {
    Vec512 a = splat_bf16(0), zero = splat_f32(0), wide = splat_f32(0);
    a.set_bf16(u.overflow, kHuge);
    a.set_bf16(u.underflow, kTiny);
    wide.w[u.overflow % 16] = uint32_t(kHuge) << 16;
    wide.w[u.underflow % 16] = uint32_t(kTiny) << 16;
    e.push(0, load(2, a));
    e.push(0, load(3, a));
    e.push(0, load(4, zero));
    e.push(0, load(5, zero));
    e.push(0, load(6, wide));
    e.push(0, load(7, wide));
    e.drain();
    for (int m = 0; m < 5; m++) {
      e.set_ctrl(0, 1, true, RM_RNE);
      size_t flushes = e.flush_cycles[0].size();
      size_t records = e.trap_records[0].size();
      e.push(0, u.opcode == OPC_FMA_VV ? fma_vv(8, 6, 7, 4, kModes[m]) : fmaw_vv(8, 2, 3, 4, kModes[m]));
      e.push(0, mov(9, 10));
      e.push(0, store(9));
      if (wait_flush(e, 0, flushes) < 0 || e.trap_records[0].size() != records + 1) continue;
      const ApbRecord& r = e.trap_records[0].back();
      uint32_t info = e.apb_read_wait(JV_CTX_REG(0, JV_REG_TRAP_INFO));
      unsigned info_flags = (info & JV_TRAP_INFO_FLAGS_MASK) >> JV_TRAP_INFO_FLAGS_SHIFT;
      e.measure("opcode %u rm %u, overflow in element %d, underflow in element %d: record cause %u element %u "
                "flags %02x, TRAP_INFO %08x",
                u.opcode, kModes[m], u.overflow, u.underflow, r.cause, r.element, r.flags, info);
      if (r.cause != JV_CAUSE_OVERFLOW || int(r.element) != u.overflow || (r.flags & wanted) != wanted)
        e.error("trap record cause %u element %u flags %02x, expected overflow at %d with OF, UF and NX", r.cause,
                r.element, r.flags, u.overflow);
      if ((info_flags & wanted) != wanted) e.error("TRAP_INFO flags %02x lack OF, UF or NX", info_flags);
      checked++;
      e.drain();
    }

    // without the trap enable the same op retires with the same flags
    e.set_ctrl(0, 1, false, RM_RNE);
    size_t retires = e.retire_log[0].size();
    e.push(0, u.opcode == OPC_FMA_VV ? fma_vv(8, 6, 7, 4) : fmaw_vv(8, 2, 3, 4));
    e.drain();
    uint32_t flags = e.apb_read_wait(JV_CTX_REG(0, JV_REG_FLAGS));
    if (e.retire_log[0].size() != retires + 1 || (flags & wanted) != wanted)
      e.error("the op without the trap enable did not retire or left accrued flags %02x", flags);
    e.apb_write_wait(JV_CTX_REG(0, JV_REG_FLAGS), JV_FLAGS_MASK);
  }
  if (checked != 20) e.error("%d of 20 trap records checked", checked);

  // an overflow with no underflow leaves UF clear in the next record
  Vec512 a = splat_bf16(0);
  a.set_bf16(11, kHuge);
  e.push(0, load(2, a));
  e.push(0, load(3, a));
  e.drain();
  e.set_ctrl(0, 1, true, RM_RNE);
  size_t flushes = e.flush_cycles[0].size();
  e.push(0, fmaw_vv(8, 2, 3, 4));
  if (wait_flush(e, 0, flushes) >= 0) {
    const ApbRecord& r = e.trap_records[0].back();
    e.measure("overflow alone in element 11: record cause %u element %u flags %02x", r.cause, r.element, r.flags);
    if (r.cause != JV_CAUSE_OVERFLOW || r.element != 11 || r.flags != (FLAG_OF | FLAG_NX))
      e.error("trap record cause %u element %u flags %02x, expected overflow at 11 with OF and NX only", r.cause,
              r.element, r.flags);
  }
  e.drain();
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
}

// a core that sees the record three cycles late and acknowledges it before its last op launched ahead of it
void test_core_ack_early(Env& e) {
  const int see = 3;
  e.set_ctrl(0, 1, true, RM_RNE);
  for (int r = 0; r < kArchRegs; r++)
    e.push(0, load(unsigned(r), gen_vec(e.rng, r == 2 || r == 4 ? PROF_BIG : PROF_NORMAL)));
  e.drain();
  e.core[0].cfg.see_delay = see;
  e.core[0].cfg.manual_ack = true;
  g_log.expected = "core_ack_after_launch";
  g_log.expected_ctx = 0;

  // the record's rise cycle, counted from the write of the trapping op
  int64_t s = e.cycle + 3;
  e.push(0, at(fmaw_vv(0, 2, 4, 6), s));
  int64_t rise = wait_flush(e, 0, 0);
  e.run(2);
  e.manual_ack(0);
  e.drain();
  int64_t lag = rise - s;

  // acknowledge d cycles after the rise while the core keeps writing
  for (int trial = 0; trial < 8; trial++) {
    int d = trial % 4;
    size_t hits = g_log.hits.size();
    size_t writes = e.write_log[0].size();
    size_t flushes = e.flush_cycles[0].size();
    s = e.cycle + 3;
    int64_t predicted = s + lag;
    e.push(0, at(fmaw_vv(0, 2, 4, 6), s));
    for (int k = 0; k < 8; k++)
      e.push(0, at(k % 2 ? mov(8 + unsigned(k), 9) : load(8 + unsigned(k), gen_vec(e.rng, PROF_NORMAL)), predicted - 1));
    e.push(0, store(15));
    e.run_until([&] { return e.cycle == predicted + d; }, 200, "the acknowledge cycle");
    e.manual_ack(0);
    e.step();
    int64_t ack = e.cycle - 1;
    if (e.flush_cycles[0].size() != flushes + 1 || e.flush_cycles[0].back() != predicted) {
      e.error("trial %d: the record did not rise at the predicted cycle %lld", trial, (long long)predicted);
      if (e.trap_valid(0)) e.manual_ack(0);
    }
    e.drain();

    // the writes between the acknowledge and the first cycle the core sees the record
    int launched = 0;
    for (size_t i = writes; i < e.write_log[0].size(); i++) {
      int64_t w = e.write_log[0][i].first;
      if (w > ack && w < predicted + see) launched++;
    }
    int fired = int(g_log.hits.size() - hits);
    int expected = d == 0 ? 2 : d == 1 ? 1 : 0;
    e.measure("trial %d: record at %lld, acknowledge at +%d, ops launched before the core saw it and written after "
              "the acknowledge %d, core_ack_after_launch fired %d times",
              trial, (long long)predicted, d, launched, fired);
    if (launched != expected)
      e.error("trial %d: %d writes fell between the acknowledge and the see cycle, the script wants %d", trial,
              launched, expected);
    if (fired != launched)
      e.error("trial %d: core_ack_after_launch fired %d times for %d early writes", trial, fired, launched);
  }
  e.core[0].cfg.manual_ack = false;
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
}

const int kWindow = 1024;
const int kLandingBeats = 16;

// share of FMA slots per context in every window of kWindow cycles that starts in [from, to - kWindow]
struct ShareRange {
  double low[kCtx], high[kCtx];
  int64_t windows = 0;
  int64_t outside = 0;
};

ShareRange window_shares(const Env& e, int64_t from, int64_t to, const double* target) {
  ShareRange s;
  for (int c = 0; c < kCtx; c++) s.low[c] = 100.0, s.high[c] = 0.0;
  if (to - from < kWindow) return s;
  std::vector<std::vector<int>> prefix(size_t(to - from + 1), std::vector<int>(kCtx, 0));
  std::vector<int> running(kCtx, 0);
  size_t next = 0;
  while (next < e.slot_events.size() && e.slot_events[next].first < from) next++;
  for (int64_t t = 0; t <= to - from; t++) {
    prefix[size_t(t)] = running;
    while (next < e.slot_events.size() && e.slot_events[next].first == from + t) running[size_t(e.slot_events[next++].second)]++;
  }
  for (int64_t start = 0; start + kWindow <= to - from; start++) {
    int count[kCtx], sum = 0;
    for (int c = 0; c < kCtx; c++) {
      count[c] = prefix[size_t(start + kWindow)][size_t(c)] - prefix[size_t(start)][size_t(c)];
      sum += count[c];
    }
    s.windows++;
    bool bad = sum == 0;
    for (int c = 0; c < kCtx && sum; c++) {
      double share = 100.0 * count[c] / sum;
      s.low[c] = std::min(s.low[c], share);
      s.high[c] = std::max(s.high[c], share);
      bad = bad || share < target[c] - 2.0 || share > target[c] + 2.0;
    }
    s.outside += bad;
  }
  return s;
}

PairOps stream_pair(int k) {
  unsigned acc = unsigned(2 * (k % 8));
  unsigned va = (acc % 4 == 0 ? 18u : 16u) + 4u * unsigned((k / 2) % 2);
  return {acc, va, va + 1};
}

// per-op latency of a paced stream, from the cycle the op reaches the head of its issue queue to its retire
struct VictimRun {
  std::vector<int64_t> latency;
  std::vector<bool> is_load;
  int64_t flood_traps = 0;
  int64_t flood_writes = 0;
  int64_t late = 0;
};

const int kFlood = 3;
const int kVictims = 3;
const int kPeriod = 16;

ScriptOp flood_op(Rng& r, int k) {
  PairOps p = stream_pair(k);
  if (k % 16 == 15) return fmaw_vv(p.acc, 26, 27, p.acc);
  if (k % 3 == 0) return fmaw_vv(p.acc, p.va, p.vb, p.acc);
  return load(28u + unsigned(k % 4), gen_vec(r, PROF_NORMAL));
}

void victim_run(Env& e, bool flooding, VictimRun* out) {
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0xea51));
  e.load_random_order = false;
  e.set_weights(4, 2, 1, 1);
  for (int c = 0; c < kVictims; c++) init_regs(e, c);
  for (int r = 0; r < kArchRegs; r++)
    e.push(kFlood, load(unsigned(r), r == 26 || r == 27 ? splat_bf16(0x7e40) : gen_vec(e.rng, PROF_NORMAL)));
  e.drain();
  e.set_ctrl(kFlood, 1, true, RM_RNE);
  e.core[kFlood].cfg.write_prob = 1.0;
  e.core[kFlood].cfg.ack_delay_max = 2;
  e.run(20);

  size_t base[kVictims];
  for (int c = 0; c < kVictims; c++) base[c] = e.write_log[c].size();
  int64_t start = e.cycle + 8;
  const int pairs = 96;
  for (int c = 0; c < kVictims; c++)
    for (int i = 0; i < pairs; i++) {
      PairOps p = stream_pair(i + 2 * c);
      int64_t t = start + int64_t(i) * kPeriod + c;
      e.push(c, at(fmaw_vv(p.acc, p.va, p.vb, p.acc), t));
      e.push(c, at(load(24u + unsigned(i % 8), gen_vec(e.rng, PROF_NORMAL)), t + 1));
    }
  Rng r(mix_hash(e.seed, 0xf1));
  int64_t late = e.late_writes;
  int64_t writes = e.core[kFlood].writes;
  int k = 0;
  while (e.cycle < start + int64_t(pairs) * kPeriod + 4) {
    if (flooding)
      while (e.core[kFlood].script.size() < 8) e.push(kFlood, flood_op(r, k++));
    e.step();
  }
  e.core[kFlood].script.clear();
  e.drain();
  out->late = e.late_writes - late;
  out->flood_traps = e.traps[kFlood];
  out->flood_writes = e.core[kFlood].writes - writes;

  for (int c = 0; c < kVictims; c++) {
    const auto& w = e.write_log[c];
    const auto& d = e.disp_log[c];
    const auto& t = e.retire_log[c];
    if (d.size() != w.size() || t.size() != w.size()) {
      e.error("ctx %d: %zu writes, %zu dispatches, %zu retires", c, w.size(), d.size(), t.size());
      continue;
    }
    for (size_t i = base[c]; i < w.size(); i++) {
      if (d[i].second != w[i].second || t[i].second != w[i].second)
        e.error("ctx %d: op tag %02x dispatched as %02x and retired as %02x", c, w[i].second, d[i].second,
                t[i].second);
      int64_t head = i > 0 ? std::max(w[i].first + 1, d[i - 1].first + 1) : w[i].first + 1;
      out->latency.push_back(t[i].first - head);
      out->is_load.push_back((i - base[c]) % 2 == 1);
    }
  }
  e.final_checks();
}

// a low-weight context's load beats arrive long before its LDs rename, at 4:2:1:1
void test_share_early_beats(Env& e) {
  static const double target[4] = {50.0, 25.0, 12.5, 12.5};
  e.set_weights(4, 2, 1, 1);
  for (int c = 0; c < kCtx; c++) init_regs(e, c);
  e.drain();
  e.load_random_order = false;

  // all four backlogged with FMAW streams, context 3 with six LDs after every two FMAWs
  int next[kCtx] = {};
  auto feed = [&] {
    for (int c = 0; c < kCtx; c++)
      while (e.core[c].script.size() < 24) {
        int k = next[c]++;
        PairOps p = stream_pair(k);
        bool ld = c == kFlood ? k % 8 >= 2 : k % 6 == 5;
        e.push(c, ld ? load(24u + unsigned(k % 8), gen_vec(e.rng, PROF_NORMAL)) : fmaw_vv(p.acc, p.va, p.vb, p.acc));
      }
  };
  int64_t beats[kCtx], written[kCtx];
  for (int c = 0; c < kCtx; c++) beats[c] = g_log.beats[c], written[c] = e.ld_done_count[c];
  for (int i = 0; i < 256; i++) {
    feed();
    e.step();
  }
  e.slot_events.clear();
  int64_t begin = e.cycle;
  int landed_peak = 0;
  int64_t landed_sum = 0, stall_room[kCtx] = {}, stall_full[kCtx] = {};
  while (e.cycle < begin + 6 * kWindow) {
    feed();
    e.step();
    int landed[kCtx];
    for (int c = 0; c < kCtx; c++) landed[c] = int(g_log.beats[c] - beats[c] - (e.ld_done_count[c] - written[c]));
    landed_peak = std::max(landed_peak, landed[kFlood]);
    landed_sum += landed[kFlood];
    if (g_log.stalled) (landed[g_log.beat_ctx] >= kLandingBeats ? stall_full : stall_room)[g_log.beat_ctx]++;
  }
  int64_t stop = e.cycle;
  for (int c = 0; c < kCtx; c++)
    if (e.core[c].script.empty()) e.error("ctx %d ran out of ops before the end of the measurement", c);
  for (int c = 0; c < kCtx; c++) e.core[c].script.clear();
  e.drain();

  ShareRange s = window_shares(e, begin, stop, target);
  for (int c = 0; c < kCtx; c++)
    e.measure("ctx %d: FMA share %.2f%% to %.2f%% over %lld windows, bound %.1f%% plus or minus 2; load stream held "
              "%lld cycles on its beats with room in its landing area, %lld with the area full",
              c, s.low[c], s.high[c], (long long)s.windows, target[c], (long long)stall_room[c],
              (long long)stall_full[c]);
  e.measure("ctx %d: beats landed and not yet written peak %d, mean %.1f, of %d per context", kFlood, landed_peak,
            double(landed_sum) / double(stop - begin), kLandingBeats);
  if (s.windows == 0) e.error("no complete share window");
  if (s.outside) e.error("%lld windows outside the 4:2:1:1 shares plus or minus 2 points", (long long)s.outside);
  if (landed_peak < kLandingBeats / 2) e.error("ctx %d never held more than %d early beats", kFlood, landed_peak);
  e.dump_regs();
  e.final_checks();

  // the others' op latencies below their share, against a run with context 3 idle
  VictimRun idle, busy;
  victim_run(e, false, &idle);
  victim_run(e, true, &busy);
  if (idle.latency.empty() || idle.latency.size() != busy.latency.size()) {
    e.error("victim streams measured %zu ops idle and %zu with early beats", idle.latency.size(), busy.latency.size());
    return;
  }
  int64_t worst_idle = 0, worst_busy = 0, worst_load_idle = 0, worst_load_busy = 0;
  for (size_t i = 0; i < idle.latency.size(); i++) {
    worst_idle = std::max(worst_idle, idle.latency[i]);
    worst_busy = std::max(worst_busy, busy.latency[i]);
    if (idle.is_load[i]) worst_load_idle = std::max(worst_load_idle, idle.latency[i]);
    if (busy.is_load[i]) worst_load_busy = std::max(worst_load_busy, busy.latency[i]);
  }
  int over = 0;
  for (int64_t l : busy.latency) over += l > worst_idle + 8;
  e.measure("contexts 0 to 2 at one FMAW and one LD per %d cycles: head to retire worst %lld with ctx %d idle, %lld "
            "with its early beats (LDs %lld and %lld), excess %+lld, bound +8",
            kPeriod, (long long)worst_idle, kFlood, (long long)worst_busy, (long long)worst_load_idle,
            (long long)worst_load_busy, (long long)(worst_busy - worst_idle));
  e.measure("ctx %d: %lld writes, %lld traps; victim ops written late %lld idle, %lld busy", kFlood,
            (long long)busy.flood_writes, (long long)busy.flood_traps, (long long)idle.late, (long long)busy.late);
  if (busy.flood_traps == 0) e.error("ctx %d took no trap", kFlood);
  if (idle.late || busy.late) e.error("victim ops written late");
  if (over) e.error("%d victim ops took more than 8 cycles longer than the idle worst case", over);
}

const TestRegistrar kGapTests[] = {
    {"cvt_queue_full", test_cvt_queue_full},
    {"trap_record_uf", test_trap_record_uf},
    {"core_ack_early", test_core_ack_early},
    {"share_early_beats", test_share_early_beats},
};

}  // namespace

// dpi entry points of jv_core_chk, jv_cvt_room_chk and jv_load_stream_mon

int jv_core_see_delay(int ctx) {
  if (!g_env || ctx < 0 || ctx >= kCtx) return 0;
  return g_env->core[ctx].cfg.see_delay;
}

void jv_chk_fail(const char* what, int ctx) {
  if (!g_env) return;
  if (g_log.expected == what && g_log.expected_ctx == ctx) {
    g_log.hits.push_back(g_env->cycle);
    return;
  }
  g_env->error("assertion %s failed (context %d)", what, ctx);
}

void jv_load_stream_state(int valid, int ready, int ctx) {
  g_log.stalled = valid && !ready;
  g_log.beat_ctx = ctx;
  if (valid && ready && ctx >= 0 && ctx < kCtx) g_log.beats[ctx]++;
}

void jv_cvt_room_state(int room) {
  for (int c = 0; c < kCtx; c++)
    if (!((room >> c) & 1)) g_log.room_low[c]++;
}
