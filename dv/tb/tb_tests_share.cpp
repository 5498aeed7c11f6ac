#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <vector>

#include "jv_regs.h"
#include "tb_env.h"

using namespace tb;

namespace {

const int kWindow = 1024;

struct StreamPair {
  unsigned acc, va, vb, dst;
};

// accumulator pairs split between banks 0/1 and 2/3, with va and vb in the other two banks
StreamPair stream_pair(int k) {
  unsigned acc = unsigned(2 * (k % 8));
  bool low = acc % 4 == 0;
  unsigned va = (low ? 18u : 16u) + 4u * unsigned((k / 2) % 2);
  return {acc, va, va + 1, 24u + unsigned(k % 8)};
}

// va shares the bank of the group-0 accumulator, so every op takes one extra read cycle
StreamPair conflict_pair(int k) {
  unsigned acc = unsigned(2 * (k % 8));
  unsigned base = 16u + 4u * unsigned((k / 2) % 2);
  return {acc, base + acc % 4, base + (acc + 1) % 4, 24u + unsigned(k % 8)};
}

// accumulators in banks 0/1 only, so that va can be v30 (bank 2) for every op
StreamPair stalled_pair(int k) {
  unsigned acc = 4u * unsigned(k % 4);
  return {acc, 30u, 19u + 4u * unsigned(k % 2), 24u};
}

ScriptOp when(ScriptOp s, int64_t cycle) {
  s.at = cycle;
  return s;
}

void fill_regs(Env& e, int c, Profile p) {
  for (int r = 0; r < kArchRegs; r++) e.push(c, load(unsigned(r), gen_vec(e.rng, p)));
}

// distinct raw words per register, so a store packet names its register
Vec512 pattern(unsigned k) {
  Vec512 v;
  for (int i = 0; i < 16; i++) v.w[i] = 0x3f800000u + (k << 16) + unsigned(i);
  return v;
}

bool packet_is(const Packet& p, const Vec512& v) {
  for (int i = 0; i < 16; i++)
    if (p.word[i / 8][i % 8] != v.w[i]) return false;
  return true;
}

// every context in mask keeps at least depth FMAW ops waiting in its core's script
void top_up(Env& e, unsigned mask, int* next, size_t depth, bool conflicts, int stalled = -1) {
  for (int c = 0; c < kCtx; c++) {
    if (!((mask >> c) & 1)) continue;
    while (e.core[c].script.size() < depth) {
      int k = next[c]++;
      StreamPair p = c == stalled ? stalled_pair(k) : conflicts ? conflict_pair(k) : stream_pair(k);
      e.push(c, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    }
  }
}

struct Shares {
  double low[kCtx];
  double high[kCtx];
  int64_t windows = 0;
  int64_t violations = 0;
  int64_t first_bad = -1;
};

// every window of kWindow cycles that starts in [from, to - kWindow]
Shares window_shares(const Env& e, int64_t from, int64_t to, const double* target) {
  Shares s;
  for (int c = 0; c < kCtx; c++) s.low[c] = 100.0, s.high[c] = 0.0;
  int64_t length = to - from;
  if (length < kWindow) return s;
  std::vector<std::array<int, kCtx>> prefix(size_t(length + 1));
  std::array<int, kCtx> running{};
  auto it = std::lower_bound(e.slot_events.begin(), e.slot_events.end(), std::make_pair(from, -1));
  for (int64_t t = 0; t <= length; t++) {
    prefix[size_t(t)] = running;
    while (it != e.slot_events.end() && it->first == from + t) {
      running[size_t(it->second)]++;
      ++it;
    }
  }
  for (int64_t start = 0; start + kWindow <= length; start++) {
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
      if (share < target[c] - 2.0 || share > target[c] + 2.0) bad = true;
    }
    if (bad && s.first_bad < 0) s.first_bad = from + start;
    if (bad) s.violations++;
  }
  return s;
}

void report_shares(Env& e, const char* what, const Shares& s, const double* target) {
  for (int c = 0; c < kCtx; c++)
    e.measure("%s: ctx %d share %.2f%% to %.2f%% (target %.2f%%) over %lld windows", what, c, s.low[c], s.high[c],
              target[c], (long long)s.windows);
  if (s.windows == 0) e.error("%s: no complete share window", what);
  if (s.violations)
    e.error("%s: %lld windows outside the target plus or minus 2 points, the first starting at cycle %lld", what,
            (long long)s.violations, (long long)s.first_bad);
}

// longest run of cycles in [from, to] without an fma grant to context c
int64_t longest_gap(const Env& e, int c, int64_t from, int64_t to) {
  int64_t last = from, gap = 0;
  for (const auto& ev : e.slot_events) {
    if (ev.second != c || ev.first < from || ev.first > to) continue;
    gap = std::max(gap, ev.first - last);
    last = ev.first;
  }
  return std::max(gap, to - last);
}

// weights changed from 1:1:1:1 to 4:2:1:1 over apb with all four contexts backlogged
void test_weight_change(Env& e) {
  for (int c = 0; c < kCtx; c++) fill_regs(e, c, PROF_NORMAL);
  e.drain();
  int next[kCtx] = {};
  auto feed = [&] { top_up(e, 0xf, next, 32, false); };
  feed();
  e.run(64);
  e.slot_events.clear();
  int64_t begin = e.cycle;
  while (e.cycle < begin + 3 * kWindow) {
    feed();
    e.step();
  }

  // the weights apply from the next replenish, so windows start one round at each weight set later
  int64_t change = e.cycle;
  feed();
  e.set_weights(4, 2, 1, 1);
  int64_t changed = e.cycle - 1;
  int64_t settle = changed + 1 + 4 + 8;
  while (e.cycle < settle + 5 * kWindow) {
    feed();
    e.step();
  }
  int64_t stop = e.cycle;
  for (int c = 0; c < kCtx; c++)
    if (e.core[c].script.empty()) e.error("ctx %d ran out of ops before the end of the measurement", c);

  static const double equal[4] = {25.0, 25.0, 25.0, 25.0};
  static const double weighted[4] = {50.0, 25.0, 12.5, 12.5};
  e.measure("CTRL writes from cycle %lld, last completes at %lld; windows at 4:2:1:1 start from %lld to %lld",
            (long long)change, (long long)changed, (long long)settle, (long long)(stop - kWindow));
  report_shares(e, "1:1:1:1 before the change", window_shares(e, begin + kWindow, change, equal), equal);
  report_shares(e, "4:2:1:1 after the change", window_shares(e, settle, stop, weighted), weighted);

  // a weight-1 context at 4:2:1:1 gets an FMAW about every 16 cycles
  const int64_t gap_bound = 64;
  for (int c = 0; c < kCtx; c++) {
    int64_t gap = longest_gap(e, c, begin, stop);
    e.measure("ctx %d: longest run without an fma grant %lld cycles (around the change %lld)", c, (long long)gap,
              (long long)longest_gap(e, c, change - 64, settle + 64));
    if (gap > gap_bound) e.error("ctx %d went %lld cycles without an fma grant, the bound is %lld", c, (long long)gap,
                                 (long long)gap_bound);
  }
  for (int c = 0; c < kCtx; c++) e.core[c].script.clear();
  e.final_checks();
}

// one core writes as fast as the contract allows and keeps trapping, while another streams at or below its
// share. Each victim op's latency from its issue-queue head to its retire is compared with a run without the flood.
struct FloodCase {
  unsigned weight[4];
  int flood;
  int victim;
  int period;
};

struct FloodOp {
  unsigned opcode, tag;
  int64_t write, head, rename, retire;
};

struct FloodRun {
  std::vector<int64_t> latency;
  std::vector<FloodOp> ops;
  int64_t traps = 0;
  int64_t writes = 0;
  int64_t discarded = 0;
  int64_t afull_writes = 0;
  int64_t late = 0;
};

ScriptOp flood_op(Rng& r, int k) {
  StreamPair p = stream_pair(k);
  unsigned spare = 28u + unsigned(k % 4);
  if (k % 12 == 11) return fmaw_vv(p.acc, 26, 27, p.acc);
  switch (r.below(8)) {
    case 0:
    case 1:
    case 2:
      return fmaw_vv(p.acc, p.va, p.vb, p.acc);
    case 3:
      return cvt_n(spare, p.acc);
    case 4:
      return load(spare);
    case 5:
      return store(r.below(32));
    case 6:
      return mov(spare, p.va);
    default:
      return fma_vv(spare, p.acc, p.acc + 1, spare);
  }
}

void flood_run(Env& e, const FloodCase& f, bool flooding, FloodRun* out) {
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0xf100d));
  e.load_random_order = false;
  e.set_weights(f.weight[0], f.weight[1], f.weight[2], f.weight[3]);
  for (int r = 0; r < kArchRegs; r++)
    e.push(f.flood, load(unsigned(r), r == 26 || r == 27 ? splat_bf16(0x7e40) : gen_vec(e.rng, PROF_NORMAL)));
  fill_regs(e, f.victim, PROF_NORMAL);
  e.drain();
  e.set_ctrl(f.flood, f.weight[f.flood], true, RM_RNE);
  e.core[f.flood].cfg.write_prob = 1.0;
  e.core[f.flood].cfg.ack_delay_max = 2;
  e.run(20);

  size_t base = e.write_log[f.victim].size();
  if (e.disp_log[f.victim].size() != base || e.retire_log[f.victim].size() != base)
    e.error("victim ctx %d: writes, dispatches and retires differ before the stream", f.victim);
  int64_t start = e.cycle + 8;
  const int pairs = 160;
  std::vector<unsigned> opcodes;
  for (int i = 0; i < pairs; i++) {
    StreamPair p = stream_pair(i);
    int64_t t = start + int64_t(i) * f.period;
    e.push(f.victim, when(fmaw_vv(p.acc, p.va, p.vb, p.acc), t));
    e.push(f.victim, when(cvt_n(p.dst, p.acc), t + 1));
    opcodes.push_back(OPC_FMAW_VV);
    opcodes.push_back(OPC_CVT_N);
    if (i % 4 == 3) {
      e.push(f.victim, when(store(p.dst), t + 2));
      opcodes.push_back(OPC_ST);
    }
  }
  Rng r(mix_hash(e.seed, 0xf1));
  int64_t late = e.late_writes;
  int reached = e.contract_reached[f.flood];
  int64_t writes = e.core[f.flood].writes;
  int k = 0;
  while (e.cycle < start + int64_t(pairs) * f.period + 4) {
    if (flooding)
      while (e.core[f.flood].script.size() < 8) e.push(f.flood, flood_op(r, k++));
    e.step();
  }
  e.core[f.flood].script.clear();
  e.drain();
  out->late = e.late_writes - late;
  out->afull_writes = e.contract_reached[f.flood] - reached;
  out->traps = e.traps[f.flood];
  out->writes = e.core[f.flood].writes - writes;
  out->discarded = e.discarded[f.flood];

  // the head cycle follows from the write cycle and the rename of the op ahead in the queue
  const auto& w = e.write_log[f.victim];
  const auto& d = e.disp_log[f.victim];
  const auto& t = e.retire_log[f.victim];
  if (d.size() != w.size() || t.size() != w.size()) {
    e.error("victim ctx %d: %zu writes, %zu dispatches, %zu retires", f.victim, w.size(), d.size(), t.size());
    return;
  }
  for (size_t i = base; i < w.size(); i++) {
    if (d[i].second != w[i].second || t[i].second != w[i].second)
      e.error("victim ctx %d: op %zu tag %02x dispatched as %02x and retired as %02x", f.victim, i, w[i].second,
              d[i].second, t[i].second);
    int64_t head = i > 0 ? std::max(w[i].first + 1, d[i - 1].first + 1) : w[i].first + 1;
    out->latency.push_back(t[i].first - head);
    unsigned opcode = i - base < opcodes.size() ? opcodes[i - base] : 99u;
    out->ops.push_back({opcode, w[i].second, w[i].first - start, head - start, d[i].first - start, t[i].first - start});
  }
  e.dump_regs((1u << f.flood) | (1u << f.victim));
  e.final_checks();
}

void test_flooding(Env& e) {
  static const FloodCase cases[3] = {
      {{1, 1, 1, 1}, 0, 1, 8}, {{4, 2, 1, 1}, 0, 3, 16}, {{4, 2, 1, 1}, 3, 0, 8}};
  for (const FloodCase& f : cases) {
    FloodRun idle, busy;
    flood_run(e, f, false, &idle);
    flood_run(e, f, true, &busy);
    if (idle.latency.empty() || idle.latency.size() != busy.latency.size()) {
      e.error("victim stream measured %zu ops idle and %zu flooded", idle.latency.size(), busy.latency.size());
      continue;
    }
    int64_t worst_idle = *std::max_element(idle.latency.begin(), idle.latency.end());
    int64_t worst_busy = *std::max_element(busy.latency.begin(), busy.latency.end());
    int over = 0;
    size_t worst_op = 0;
    for (size_t i = 0; i < busy.latency.size(); i++) {
      if (busy.latency[i] > worst_idle + 8) over++;
      if (busy.latency[i] > busy.latency[worst_op]) worst_op = i;
    }
    e.measure("weights %u:%u:%u:%u, flood ctx %d, victim ctx %d (one FMAW/CVT.N pair per %d cycles): head to retire "
              "worst %lld idle, %lld flooded (op %zu), excess %+lld, bound +8",
              f.weight[0], f.weight[1], f.weight[2], f.weight[3], f.flood, f.victim, f.period, (long long)worst_idle,
              (long long)worst_busy, worst_op, (long long)(worst_busy - worst_idle));
    const FloodOp& a = idle.ops[worst_op];
    const FloodOp& b = busy.ops[worst_op];
    e.measure("op %zu (opcode %u tag %02x), cycles from the stream start: idle written %lld head %lld renamed %lld "
              "retired %lld; flooded written %lld head %lld renamed %lld retired %lld",
              worst_op, b.opcode, b.tag, (long long)a.write, (long long)a.head, (long long)a.rename,
              (long long)a.retire, (long long)b.write, (long long)b.head, (long long)b.rename, (long long)b.retire);
    e.measure("flood ctx %d: %lld writes, %lld traps, %lld discarded, %lld writes with afull high; "
              "victim late writes %lld",
              f.flood, (long long)busy.writes, (long long)busy.traps, (long long)busy.discarded,
              (long long)busy.afull_writes, (long long)busy.late);
    if (busy.traps < 10) e.error("the flooding context took only %lld traps", (long long)busy.traps);
    if (busy.afull_writes == 0) e.error("the flooding core never wrote with almost-full high");
    if (idle.traps != 0) e.error("the idle run took %lld traps", (long long)idle.traps);
    if (idle.late || busy.late) e.error("victim ops written late: %lld idle, %lld flooded", (long long)idle.late,
                                        (long long)busy.late);
    if (over) e.error("%d victim ops took more than 8 cycles longer than the idle worst case", over);
  }
}

// load and store streams of one context
void test_stream_throughput_load(Env& e) {
  e.load_gap_prob = 0.0;
  e.load_random_order = false;
  for (int i = 0; i < 1400; i++) e.push(0, load(unsigned(i % kArchRegs)));
  e.run_until([&] { return e.load_beats_accepted >= 200; }, 2000, "the load stream to start");
  const int64_t span = 2000;
  int64_t first = e.load_beats_accepted;
  int64_t from = e.cycle;
  int starved = 0;
  for (int64_t i = 0; i < span; i++) {
    if (e.loads_owed(0) == 0) starved++;
    e.step();
  }
  int64_t beats = e.load_beats_accepted - first;
  double rate = double(beats) / double(span);
  e.measure("load beats accepted %lld over %lld cycles from cycle %lld = %.3f per cycle; cycles with no beat owed %d; "
            "longest stall %d",
            (long long)beats, (long long)span, (long long)from, rate, starved, e.load_stall_worst);
  if (starved) e.error("the load-store model had no beat to send in %d cycles of the window", starved);
  if (rate < 1.0) e.error("load stream sustained %.3f beats per cycle, below 1", rate);
  e.drain();
  e.dump_regs(1);
  e.final_checks();
}

void test_stream_throughput_store(Env& e) {
  fill_regs(e, 0, PROF_NORMAL);
  e.drain();
  e.store_ready_prob = 1.0;
  for (int i = 0; i < 1200; i++) e.push(0, store(unsigned(i % kArchRegs)));
  e.run_until([&] { return e.store_beats_sent >= 200; }, 2000, "the store stream to start");
  const int64_t span = 2000;
  int64_t first = e.store_beats_sent;
  int64_t from = e.cycle;
  int empty = 0;
  for (int64_t i = 0; i < span; i++) {
    if (e.core[0].script.empty()) empty++;
    e.step();
  }
  int64_t beats = e.store_beats_sent - first;
  double rate = double(beats) / double(span);
  e.measure("store beats sent %lld over %lld cycles from cycle %lld = %.3f per cycle", (long long)beats,
            (long long)span, (long long)from, rate);
  if (empty) e.error("the core ran out of stores in %d cycles of the window", empty);
  if (rate < 1.0) e.error("store stream sustained %.3f beats per cycle, below 1", rate);
  e.drain();
  e.final_checks();
}

// stores behind a trapping op never reach the stream, and a retired store is sent across a later trap
void test_store_precision(Env& e) {
  e.set_ctrl(0, 1, true, RM_RNE);
  for (int r = 0; r < kArchRegs; r++)
    e.push(0, load(unsigned(r), r == 26 || r == 27 ? splat_bf16(0x7e40) : pattern(unsigned(r))));
  e.drain();
  const ScriptOp overflow = fmaw_vv(0, 26, 27, 0);
  auto wait_trap = [&](size_t before) {
    e.run_until([&] { return e.flush_cycles[0].size() > before; }, 2000, "a trap");
    return e.flush_cycles[0].size() > before ? e.flush_cycles[0].back() : int64_t(-1);
  };

  // ST A (v8) and ST B (v9) squashed, ST C (v10) written after the acknowledge
  for (int trial = 0; trial < 6; trial++) {
    int gap = trial % 3;
    e.store_ready_prob = trial < 3 ? 1.0 : 0.5;
    size_t packets = e.store_log[0].size();
    int64_t beats = e.store_beats_sent;
    int64_t discarded = e.discarded[0];
    size_t writes = e.write_log[0].size();
    int64_t s = e.cycle + 3;
    e.push(0, when(overflow, s));
    e.push(0, when(store(8), s + 1 + gap));
    e.push(0, when(store(9), s + 2 + 2 * gap));
    int64_t trap = wait_trap(e.flush_cycles[0].size());
    e.push(0, store(10));
    e.drain();
    if (e.discarded[0] != discarded || e.write_log[0].size() != writes + 4 || e.write_log[0][writes + 2].first >= trap)
      e.error("trial %d: A and B were not both written before the trap record", trial);
    const auto& log = e.store_log[0];
    size_t got = log.size() - packets;
    int64_t c_write = e.write_log[0].back().first;
    const char* first = got == 0                              ? ""
                        : packet_is(log[packets], pattern(10)) ? ", the first is C's"
                                                               : ", the first is not C's";
    e.measure("trial %d: trap record at %lld, ST C written at %lld, packets after the trapping op %zu%s", trial,
              (long long)trap, (long long)c_write, got, first);
    for (size_t i = packets; i < log.size(); i++)
      if (packet_is(log[i], pattern(8)) || packet_is(log[i], pattern(9)))
        e.error("trial %d: a squashed store's data reached the stream at cycle %lld", trial, (long long)log[i].cycle);
    if (got != 1 || !packet_is(log[packets], pattern(10)))
      e.error("trial %d: expected exactly C's packet after the trap, got %zu packets", trial, got);
    if (e.store_beats_sent - beats != 2)
      e.error("trial %d: %lld store beats after the trapping op, expected 2", trial,
              (long long)(e.store_beats_sent - beats));
  }

  // ST D (v11) retires with TREADY low, then the op behind it traps; ST E (v12) squashed, ST F (v13) after
  for (int trial = 0; trial < 4; trial++) {
    e.store_ready_prob = 0.0;
    e.run(2);
    size_t packets = e.store_log[0].size();
    int64_t beats = e.store_beats_sent;
    int64_t retired = e.retired[0];
    int64_t s = e.cycle + 3;
    e.push(0, when(store(11), s));
    e.push(0, when(overflow, s + 1 + trial));
    e.push(0, when(store(12), s + 2 + trial));
    int64_t trap = wait_trap(e.flush_cycles[0].size());
    int64_t d_retire = e.retired[0] == retired + 1 ? e.retire_log[0].back().first : -1;
    if (d_retire < 0 || d_retire >= trap)
      e.error("trial %d: ST D did not retire before the trap (retired %lld)", trial,
              (long long)(e.retired[0] - retired));
    e.run_until([&] { return !e.trap_valid(0); }, 200, "the acknowledge");
    e.run(8 + 8 * trial);
    e.push(0, store(13));
    e.run(20);
    if (e.store_beats_sent != beats) e.error("trial %d: a store beat was taken with TREADY low", trial);
    int64_t release = e.cycle;
    e.store_ready_prob = 1.0;
    e.drain();
    const auto& log = e.store_log[0];
    size_t got = log.size() - packets;
    e.measure("trial %d: D retired at %lld, trap record at %lld, TREADY high from %lld; packets %zu, first at %lld",
              trial, (long long)d_retire, (long long)trap, (long long)release, got,
              got ? (long long)log[packets].first_cycle : -1ll);
    if (got != 2 || !packet_is(log[packets], pattern(11)) || !packet_is(log[packets + 1], pattern(13)))
      e.error("trial %d: expected D's packet then F's, got %zu packets", trial, got);
    if (e.store_beats_sent - beats != 4)
      e.error("trial %d: %lld store beats, expected 4", trial, (long long)(e.store_beats_sent - beats));
    for (size_t i = packets; i < log.size(); i++)
      if (packet_is(log[i], pattern(12))) e.error("trial %d: squashed ST E reached the stream", trial);
  }
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
}

// trap isolation at 15:1:1:1, a stated limitation: the shift is reported, correctness is checked
void test_isolation_15111(Env& e) {
  IsolationCase setup;
  static const unsigned w[4] = {15, 1, 1, 1};
  std::copy(w, w + kCtx, setup.weight);
  IsolationShift below = isolation_shift(e, setup);
  setup.backlogged = true;
  IsolationShift backlog = isolation_shift(e, setup);
  e.measure("weights 15:1:1:1, contexts 1 to 3 below their share: commit cycle shift from %lld to %+lld",
            (long long)below.earliest, (long long)below.latest);
  e.measure("weights 15:1:1:1, all backlogged: commit cycle shift from %lld to %+lld", (long long)backlog.earliest,
            (long long)backlog.latest);
  e.measure("largest commit shift of contexts 1 to 3: %lld cycles (reported only)",
            (long long)std::max({-below.earliest, below.latest, -backlog.earliest, backlog.latest}));
}

// a weight-1 context's overflowing FMAW becomes oldest in an empty reorder buffer at 4:2:1:1
void test_trap_latency_weight1(Env& e) {
  e.set_weights(4, 2, 1, 1);
  e.set_ctrl(3, 1, true, RM_RNE);
  for (int c = 0; c < 3; c++) fill_regs(e, c, PROF_NORMAL);
  for (int r = 0; r < kArchRegs; r++)
    e.push(3, load(unsigned(r), r == 2 || r == 4 || r == 5 ? splat_bf16(0x7e40) : gen_vec(e.rng, PROF_NORMAL)));
  e.drain();
  int worst_overall = -1;
  for (int pass = 0; pass < 2; pass++) {
    bool conflicts = pass == 1;
    int next[kCtx] = {};
    auto feed = [&] { top_up(e, 0x7, next, 32, conflicts); };
    for (int i = 0; i < 200; i++) {
      feed();
      e.step();
    }
    int worst = -1, best = 1 << 30, worst_checked = -1, disagree = 0;
    for (int trial = 0; trial < 32; trial++) {
      if (e.rob_count(3) != 0 || e.trap_valid(3)) e.error("trial %d: ctx 3 is not empty before its op", trial);
      size_t flushes = e.flush_cycles[3].size();
      size_t disps = e.disp_log[3].size();
      size_t latencies = e.trap_latency_log[3].size();
      // vb (v2) shares bank 2 with the accumulator v6, so group 0 takes a second read cycle
      e.push(3, conflicts ? fmaw_vv(0, 4, 2, 6) : fmaw_vv(0, 2, 5, 6));
      int64_t stop = e.cycle + 500;
      while (e.flush_cycles[3].size() == flushes && e.cycle < stop) {
        feed();
        e.step();
      }
      if (e.flush_cycles[3].size() == flushes || e.disp_log[3].size() <= disps ||
          e.trap_latency_log[3].size() <= latencies) {
        e.error("trial %d: no trap of ctx 3", trial);
        break;
      }
      // the entry is the oldest from the cycle after its rename
      int latency = int(e.flush_cycles[3].back() - (e.disp_log[3][disps].first + 1));
      int checked = e.trap_latency_log[3].back().second;
      worst = std::max(worst, latency);
      best = std::min(best, latency);
      worst_checked = std::max(worst_checked, checked);
      if (checked != latency) disagree++;
      if (latency > 20) e.error("trial %d: trap record %d cycles after the entry became oldest", trial, latency);
      for (int i = 0; i < 6 + trial % 16 || e.trap_valid(3); i++) {
        feed();
        e.step();
      }
    }
    e.measure("4:2:1:1%s, contexts 0 to 2 backlogged: ctx 3 oldest to trap record %d to %d cycles over 32 traps "
              "(monitor's figure worst %d, %d differ), bound 20",
              conflicts ? " with one bank conflict per op" : "", best, worst, worst_checked, disagree);
    worst_overall = std::max(worst_overall, worst);
    for (int c = 0; c < 3; c++) e.core[c].script.clear();
    e.drain();
  }
  e.set_ctrl(3, 1, false, RM_RNE);
  e.dump_regs();
  e.final_checks();
}

// one context's LD held 300 cycles by the load-store model under equal weights, then every window from the release
void test_load_stall_300(Env& e) {
  for (int c = 0; c < kCtx; c++) fill_regs(e, c, PROF_NORMAL);
  e.drain();
  int next[kCtx] = {};
  int64_t written = e.cycle + 2;
  int64_t release = written + 300;
  ScriptOp stalled = when(load(30, gen_vec(e.rng, PROF_NORMAL)), written);
  stalled.beat_at = release;
  e.push(0, stalled);
  int64_t beats = e.ld_done_count[0];
  e.slot_events.clear();
  auto feed = [&] { top_up(e, 0xf, next, 32, false, 0); };
  while (e.cycle < release) {
    feed();
    e.step();
  }
  int stall_slots = 0;
  for (const auto& ev : e.slot_events) stall_slots += ev.second == 0;
  if (e.ld_done_count[0] != beats || stall_slots)
    e.error("ctx 0 was not stalled: %lld beats written, %d fma slots before the release",
            (long long)(e.ld_done_count[0] - beats), stall_slots);
  if (e.rob_count(0) == 0) e.error("ctx 0 had no renamed op waiting during the stall");
  int rob_during = e.rob_count(0);
  while (e.cycle < release + 6 * kWindow) {
    feed();
    e.step();
  }
  int64_t stop = e.cycle;
  int64_t first = -1;
  for (const auto& ev : e.slot_events)
    if (ev.second == 0) {
      first = ev.first;
      break;
    }
  static const double equal[4] = {25.0, 25.0, 25.0, 25.0};
  Shares first_window = window_shares(e, release, release + kWindow, equal);
  e.measure("LD written at %lld, beats from %lld, ctx 0 reorder entries held during the stall %d, "
            "first fma slot at %lld; first window share of ctx 0 %.2f%%",
            (long long)written, (long long)release, rob_during, (long long)first, first_window.low[0]);
  report_shares(e, "after the release", window_shares(e, release, stop, equal), equal);
  for (int c = 0; c < kCtx; c++) e.core[c].script.clear();
  e.final_checks();
}

const TestRegistrar kShareTests[] = {
    {"weight_change", test_weight_change},
    {"flooding", test_flooding},
    {"stream_throughput_load", test_stream_throughput_load},
    {"stream_throughput_store", test_stream_throughput_store},
    {"store_precision", test_store_precision},
    {"isolation_15111", test_isolation_15111},
    {"trap_latency_weight1", test_trap_latency_weight1},
    {"load_stall_300", test_load_stall_300},
};

}  // namespace
