#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "jv_regs.h"
#include "tb_env.h"

using namespace tb;

namespace {

const unsigned kModes[6] = {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM, RM_DYN};
const int kFreeAtReset = kPhysRegs - kCtx * kArchRegs;

// register plan of the trap tests
const unsigned kBigA = 2;  // bf16, large at a few elements shared with kBigB
const unsigned kBigB = 3;
const unsigned kTopA = 6;  // fp32, above the bf16 rounding boundary at a few lanes shared with kTopB
const unsigned kTopB = 7;
const unsigned kTrapPair = 12;
const unsigned kTrapSingle = 14;
const unsigned kFaultDest = 15;
const unsigned kStreamAcc[4] = {0, 10, 4, 8};

enum TrapKind { KIND_FMAW_VV, KIND_FMAW_VF, KIND_FMA_VV, KIND_CVT_N, KIND_ILLEGAL, KIND_LOAD_FAULT, KIND_COUNT };
const char* const kKindName[KIND_COUNT] = {"FMAW.VV", "FMAW.VF", "FMA.VV", "CVT.N", "illegal", "load fault"};

ScriptOp at(ScriptOp s, int64_t cycle, bool force = false) {
  s.at = cycle;
  s.force = force;
  return s;
}

uint32_t ctx_reg(int c, uint32_t offset) { return JV_CTX_REG(c, offset); }

uint32_t ctrl_word(unsigned weight, bool trap_en, unsigned rm) {
  return (weight << JV_CTRL_WEIGHT_SHIFT) | (trap_en ? JV_CTRL_TRAP_EN_MASK : 0) | (rm << JV_CTRL_RM_SHIFT);
}

std::string per_context(const unsigned* value, const char* separator) {
  std::string text;
  for (int c = 0; c < kCtx; c++) text += (c ? separator : "") + std::to_string(value[c]);
  return text;
}

std::string weights_text(const Env& e) { return per_context(e.ctrl_weight, ":"); }

std::string trap_enables_text(const Env& e) {
  unsigned value[kCtx];
  for (int c = 0; c < kCtx; c++) value[c] = e.ctrl_trap_en[c];
  return per_context(value, "");
}

void shuffle_contexts(Rng& r, int* order) {
  for (int c = 0; c < kCtx; c++) order[c] = c;
  for (int i = kCtx - 1; i > 0; i--) std::swap(order[i], order[r.below(unsigned(i + 1))]);
}

// an fp32 value that rounds to a bf16 overflow under RNE and RMM
uint32_t top_word(Rng& r) { return (uint32_t(r.below(2)) << 31) | (0x7f7f8001u + r.below(0x7fff)); }

uint16_t big_scalar(Rng& r) { return uint16_t((r.below(2) << 15) | 0x7f00 | r.below(128)); }

void init_context(Env& e, int c, Rng& r) {
  Vec512 big_a = gen_vec(r, PROF_NORMAL), big_b = gen_vec(r, PROF_NORMAL);
  Vec512 top_a = gen_vec(r, PROF_NORMAL), top_b = gen_vec(r, PROF_NORMAL);
  int count = 1 + int(r.below(4));
  for (int i = 0; i < count; i++) {
    int element = int(r.below(32));
    big_a.set_bf16(element, gen_bf16(r, PROF_BIG));
    big_b.set_bf16(element, gen_bf16(r, PROF_BIG));
    int lane = int(r.below(16));
    top_a.w[lane] = top_word(r);
    top_b.w[lane] = top_word(r);
  }
  for (unsigned reg = 0; reg < unsigned(kArchRegs); reg++) {
    Vec512 data = gen_vec(r, PROF_NORMAL);
    if (reg == kBigA) data = big_a;
    if (reg == kBigB) data = big_b;
    if (reg == kTopA) data = top_a;
    if (reg == kTopB) data = top_b;
    e.push(c, load(reg, data));
  }
}

ScriptOp illegal_op(Rng& r) {
  ScriptOp s;
  switch (r.below(3)) {
    case 0:
      s.op = make_op(16 + r.below(16), 24, 16, 17, 0);
      break;
    case 1:
      s.op = make_op(r.below(8), 24, 16, 17, 0, 5 + r.below(2));
      break;
    default:
      s.op = make_op(r.below(2), 2 * r.below(16) + 1, 16, 17, 0);
      break;
  }
  return s;
}

// an op that traps whenever it becomes the oldest entry, given the register plan and the trap enable
ScriptOp trap_op(Rng& r, int kind) {
  switch (kind) {
    case KIND_FMAW_VV:
      return fmaw_vv(kTrapPair, kBigA, kBigB, kStreamAcc[r.below(4)], kModes[r.below(6)]);
    case KIND_FMAW_VF:
      return fmaw_vf(kTrapPair, kBigA, big_scalar(r), kStreamAcc[r.below(4)], kModes[r.below(6)]);
    case KIND_FMA_VV:
      return fma_vv(kTrapSingle, kTopA, kTopB, 16 + r.below(8), kModes[r.below(6)]);
    case KIND_CVT_N:
      return cvt_n(kTrapSingle, kTopA, r.chance(0.5) ? RM_RNE : RM_RMM);
    case KIND_ILLEGAL:
      return illegal_op(r);
    default: {
      ScriptOp s = load(kFaultDest, gen_vec(r, PROF_NORMAL));
      int beat = int(r.below(3));
      for (int b = 0; b < 2; b++)
        if (beat == 2 || beat == b) s.fault[b] = uint16_t(1u << r.below(16)) | uint16_t(r.chance(0.3) ? r.next() : 0);
      return s;
    }
  }
}

bool needs_trap_enable(int kind) { return kind <= KIND_CVT_N; }

// ops on normal data that never overflow, for the younger ops of a trap and for background work
ScriptOp plain_op(Rng& r) {
  unsigned acc = kStreamAcc[r.below(4)];
  switch (r.below(7)) {
    case 0:
      return fmaw_vv(acc, 16 + r.below(8), 16 + r.below(8), acc, kModes[r.below(6)]);
    case 1:
      return cvt_n(24 + r.below(8), acc, kModes[r.below(6)]);
    case 2:
      return mov(24 + r.below(8), 16 + r.below(8));
    case 3:
      return load(24 + r.below(8), gen_vec(r, PROF_NORMAL));
    case 4:
      return store(r.below(32));
    case 5:
      return fmaw_vf(acc, 16 + r.below(8), gen_bf16(r, PROF_NORMAL), acc, kModes[r.below(6)]);
    default:
      return fma_vv(24 + r.below(8), 16 + r.below(8), 16 + r.below(8), 24 + r.below(8), kModes[r.below(6)]);
  }
}

// FMAW/CVT.N pairs on the stream accumulators, with operands in the other two banks
void feed_stream(Env& e, int c, int* next, size_t depth = 8) {
  while (e.core[c].script.size() < depth) {
    int k = next[c]++;
    unsigned acc = kStreamAcc[k % 4];
    unsigned va = (acc % 4 == 0 ? 18u : 16u) + 4u * unsigned((k / 4) % 2);
    e.push(c, fmaw_vv(acc, va, va + 1, acc, kModes[k % 6]));
    e.push(c, cvt_n(24u + unsigned(k % 8), acc, kModes[(k + 1) % 6]));
  }
}

struct Streams {
  int next[kCtx] = {};
  unsigned mask = 0;
  void tick(Env& e) {
    for (int c = 0; c < kCtx; c++)
      if ((mask >> c) & 1) feed_stream(e, c, next);
    e.step();
  }
  void stop(Env& e) {
    for (int c = 0; c < kCtx; c++)
      if ((mask >> c) & 1) e.core[c].script.clear();
    mask = 0;
  }
};

bool run_streams(Env& e, Streams& s, const std::function<bool()>& done, int64_t timeout, const char* what) {
  int64_t stop = e.cycle + timeout;
  while (!done()) {
    if (e.cycle >= stop) {
      e.error("timeout after %lld cycles waiting for %s", (long long)timeout, what);
      return false;
    }
    s.tick(e);
  }
  return true;
}

bool ctx_settled(Env& e, int c) { return !e.trap_valid(c) && e.core[c].script.empty(); }

// stop the streams of the masked contexts and wait until every op they wrote has retired or trapped
void quiesce(Env& e, Streams& s, unsigned mask) {
  s.mask &= ~mask;
  for (int c = 0; c < kCtx; c++)
    if ((mask >> c) & 1) e.core[c].script.clear();
  run_streams(
      e, s,
      [&] {
        for (int c = 0; c < kCtx; c++)
          if (((mask >> c) & 1) && (!ctx_settled(e, c) || e.model.pending(c))) return false;
        return true;
      },
      2000, "the contexts to go idle");
}

// the most frequent of the recent write-to-record latencies of a kind
struct LagTable {
  std::vector<int> seen[KIND_COUNT];
  int get(int kind) const {
    std::map<int, int> count;
    for (int l : seen[kind]) count[l]++;
    int best = 10, most = 0;
    for (const auto& c : count)
      if (c.second > most) best = c.first, most = c.second;
    return best;
  }
  void add(int kind, int lag) {
    seen[kind].push_back(lag);
    if (seen[kind].size() > 12) seen[kind].erase(seen[kind].begin());
  }
};

// write cycle of the op with this tag among the context's writes since index from
int64_t write_cycle(const Env& e, int c, size_t from, unsigned tag) {
  for (size_t i = from; i < e.write_log[c].size(); i++)
    if (e.write_log[c][i].second == tag) return e.write_log[c][i].first;
  return -1;
}

// write-to-record latency of each trap kind in context c while the contexts of the stream mask stream
void probe_lags(Env& e, Streams& s, Rng& r, int c, int* lag) {
  for (int kind = 0; kind < KIND_COUNT; kind++) {
    for (int i = 0; i < 24; i++) s.tick(e);
    size_t before = e.flush_cycles[c].size();
    int64_t write = e.cycle + 2;
    e.push(c, at(trap_op(r, kind), write));
    run_streams(e, s, [&] { return e.flush_cycles[c].size() > before; }, 1000, "a probe trap");
    lag[kind] = e.flush_cycles[c].size() > before ? int(e.flush_cycles[c].back() - write) : 10;
    run_streams(e, s, [&] { return ctx_settled(e, c); }, 1000, "the probe trap to clear");
  }
  e.measure("write to trap record with %d streams: FMAW.VV %d, FMAW.VF %d, FMA.VV %d, CVT.N %d, illegal %d, "
            "load fault %d",
            __builtin_popcount(s.mask), lag[0], lag[1], lag[2], lag[3], lag[4], lag[5]);
}

// the register invariant: at rest the free list holds every register no committed map holds, and the block
// allocates all of them and no other. Context 0 alone takes its reserve and every shared register, then the
// others take their reserves, so a lost register stops the fill short and a register both free and mapped is
// handed out a second time (the dispatch mirror rejects it).
void register_census(Env& e) {
  unsigned weight[kCtx], rm[kCtx];
  bool trap_en[kCtx];
  for (int c = 0; c < kCtx; c++) {
    weight[c] = e.ctrl_weight[c];
    trap_en[c] = e.ctrl_trap_en[c];
    rm[c] = e.ctrl_rm[c];
    e.set_ctrl(c, 1, false, RM_RNE);
  }
  e.drain();
  if (e.free_count() != kFreeAtReset)
    e.error("census: the mirror has %d free registers at rest, expected %d", e.free_count(), kFreeAtReset);
  for (int c = 0; c < kCtx; c++) {
    if (e.held_count(c) != 0 || e.rob_count(c) != 0)
      e.error("census: ctx %d holds %d registers in %d entries at rest", c, e.held_count(c), e.rob_count(c));
    e.load_hold[c] = true;
  }
  Rng r(mix_hash(e.seed, e.cycle, 0xce25));

  // context 0: 1 + 8 x 2 + 4 x 2 + 1 registers in 14 entries
  e.push(0, load(30, gen_vec(r, PROF_NORMAL)));
  for (unsigned i = 0; i < 8; i++) e.push(0, fmaw_vv(2 * i, 30, 30, 2 * i));
  for (unsigned i = 0; i < 4; i++) e.push(0, cvt_w(16 + 2 * i, 30));
  e.push(0, mov(29, 30));
  e.push(0, mov(28, 30));
  const int alone = 2 + kSharedRegs;
  e.run_until([&] { return e.held_count(0) == alone; }, 500, "context 0 to hold its reserve and the shared registers");
  e.run(20);
  int held0 = e.held_count(0);
  for (int c = 1; c < kCtx; c++) {
    e.push(c, load(30, gen_vec(r, PROF_NORMAL)));
    e.push(c, mov(29, 30));
    e.push(c, mov(28, 30));
    e.push(c, fmaw_vv(0, 30, 30, 0));
  }
  e.run_until([&] { return e.free_count() == 0; }, 500, "the census to take every free register");
  e.run(20);
  int held = 0;
  for (int c = 0; c < kCtx; c++) held += e.held_count(c);
  unsigned holds[kCtx];
  for (int c = 0; c < kCtx; c++) holds[c] = unsigned(e.held_count(c));
  e.measure("census: ctx 0 alone took %d registers, then the contexts hold %s, free %d", held0,
            per_context(holds, " ").c_str(), e.free_count());
  if (held0 != alone) e.error("census: ctx 0 alone took %d registers, the allocation rule gives %d", held0, alone);
  if (held != kFreeAtReset || e.free_count() != 0)
    e.error("census: %d registers allocated and %d free, expected all %d allocated", held, e.free_count(),
            kFreeAtReset);
  for (int c = 0; c < kCtx; c++) e.load_hold[c] = false;
  e.drain();
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, weight[c], trap_en[c], rm[c]);
}

// the flag invariant: accrued flags are the OR over committed ops only, as the model keeps them; trapping and
// squashed ops never reach them. Every register is written before use, so every flag is known.
void check_flags(Env& e, const char* when) {
  e.drain();
  int overflow_traps_only = 0;
  for (int c = 0; c < kCtx; c++) {
    uint32_t flags = e.apb_read_wait(ctx_reg(c, JV_REG_FLAGS)) & JV_FLAGS_MASK;
    unsigned want = e.model.accrued_flags(c);
    if (flags != want) e.error("%s: ctx %d FLAGS %02x, the OR over its committed ops is %02x", when, c, flags, want);
    bool overflow_trap = false;
    for (const ApbRecord& rec : e.trap_records[c]) overflow_trap = overflow_trap || (rec.flags & FLAG_OF);
    if (overflow_trap && !(want & FLAG_OF)) overflow_traps_only++;
  }
  uint32_t status = e.apb_read_wait(JV_REG_STATUS);
  uint32_t idle = ((1u << kCtx) - 1) << 4;
  if (status != idle) e.error("%s: STATUS %08x at rest, expected %08x", when, status, idle);
  e.measure("%s: contexts whose only OF came from trapping ops %d", when, overflow_traps_only);
}

void end_of_run(Env& e) {
  check_flags(e, "end of run");
  register_census(e);
  e.dump_regs();
  e.final_checks();
}

// traps of two, three and four contexts in one cycle and in nearby cycles, with the others committing. Each unit
// reports one group per cycle, so traps line up best when each trapping context finishes in its own unit: FMA,
// convert, load, or none for an illegal op.
int unit_kind(Rng& r, int unit) {
  switch (unit) {
    case 0:
      return int(r.below(3));
    case 1:
      return KIND_CVT_N;
    case 2:
      return KIND_LOAD_FAULT;
    default:
      return KIND_ILLEGAL;
  }
}

void test_corner_multi_trap(Env& e) {
  Rng r(mix_hash(e.seed, 0x3717));
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, 1, true, r.below(5));
    e.core[c].cfg.see_delay = r.range(0, 1);
    e.core[c].cfg.ack_delay_max = r.range(0, 6);
    init_context(e, c, r);
  }
  e.drain();
  Streams s;
  LagTable lags;
  s.mask = 0xe;
  for (int c = 1; c < kCtx; c++) e.core[c].cfg.write_prob = 0.3;
  int probe[KIND_COUNT];
  probe_lags(e, s, r, 0, probe);
  for (int kind = 0; kind < KIND_COUNT; kind++) lags.add(kind, probe[kind]);

  const int trials = 150;
  int same[5] = {};
  int same_commit[5] = {};
  int spread_hist[8] = {};
  for (int trial = 0; trial < trials; trial++) {
    int count = 2 + int(r.below(3));
    int order[kCtx];
    shuffle_contexts(r, order);
    unsigned trap_mask = 0;
    for (int i = 0; i < count; i++) trap_mask |= 1u << order[i];
    quiesce(e, s, trap_mask);
    s.mask = 0xfu & ~trap_mask;
    for (int c = 0; c < kCtx; c++) e.core[c].cfg.write_prob = ((s.mask >> c) & 1) ? 0.2 + 0.4 * r.below(2) : 1.0;
    size_t stream_writes[kCtx];
    int64_t stream_retired[kCtx];
    for (int c = 0; c < kCtx; c++) stream_writes[c] = e.write_log[c].size(), stream_retired[c] = e.retired[c];
    int settle = r.range(8, 20);
    for (int i = 0; i < settle; i++) s.tick(e);

    int units[4] = {0, 1, 2, 3};
    for (int i = 3; i > 0; i--) std::swap(units[i], units[r.below(unsigned(i + 1))]);
    bool distinct = r.chance(0.75);
    int64_t target = e.cycle + 40;
    size_t before[kCtx], writes[kCtx];
    int64_t traps[kCtx];
    int kind[kCtx] = {};
    for (int c = 0; c < kCtx; c++) {
      before[c] = e.flush_cycles[c].size();
      writes[c] = e.write_log[c].size();
      traps[c] = e.traps[c];
      if (!((trap_mask >> c) & 1)) continue;
      kind[c] = distinct ? unit_kind(r, units[c]) : int(r.below(KIND_COUNT));
      int offset = r.chance(0.6) ? 0 : r.range(-2, 2);
      int64_t write = target - lags.get(kind[c]) + offset;
      if (r.chance(0.3)) e.push(c, at(plain_op(r), write - 6));
      e.push(c, at(trap_op(r, kind[c]), write));
      int young = int(r.below(4));
      for (int i = 0; i < young; i++) e.push(c, plain_op(r));
    }
    run_streams(
        e, s,
        [&] {
          for (int c = 0; c < kCtx; c++)
            if (((trap_mask >> c) & 1) && (e.flush_cycles[c].size() == before[c] || !ctx_settled(e, c)))
              return false;
          return true;
        },
        1500, "every planned trap and its acknowledge");

    // one trap per planned context, none elsewhere, and the others kept committing
    std::map<int64_t, int> at_cycle;
    int64_t first = -1, last = -1;
    for (int c = 0; c < kCtx; c++) {
      bool planned = (trap_mask >> c) & 1;
      int64_t taken = e.traps[c] - traps[c];
      if (taken != (planned ? 1 : 0))
        e.error("trial %d: ctx %d took %lld traps, expected %d", trial, c, (long long)taken, planned ? 1 : 0);
      bool early_write = e.write_log[c].size() > stream_writes[c] && e.write_log[c][stream_writes[c]].first <= e.cycle - 40;
      if (!planned && early_write && e.retired[c] == stream_retired[c])
        e.error("trial %d: streaming ctx %d wrote from cycle %lld and retired nothing by %lld", trial, c,
                (long long)e.write_log[c][stream_writes[c]].first, (long long)e.cycle);
      if (!planned || e.flush_cycles[c].size() <= before[c]) continue;
      int64_t flush = e.flush_cycles[c][before[c]];
      int64_t written = write_cycle(e, c, writes[c], e.trap_records[c][e.trap_records[c].size() - size_t(taken)].tag);
      if (written >= 0) lags.add(kind[c], int(flush - written));
      at_cycle[flush]++;
      first = first < 0 ? flush : std::min(first, flush);
      last = std::max(last, flush);
    }
    if (first >= 0) spread_hist[std::min<int64_t>(last - first, 7)]++;
    for (const auto& hit : at_cycle) {
      if (hit.second < 2) continue;
      same[hit.second]++;
      bool commit = false;
      for (int c = 0; c < kCtx; c++)
        if (!((trap_mask >> c) & 1))
          commit = commit || std::find(e.retire_cycles[c].begin(), e.retire_cycles[c].end(), hit.first) !=
                                 e.retire_cycles[c].end();
      if (commit) same_commit[hit.second]++;
    }
  }
  s.stop(e);
  e.measure("%d trials: traps in one cycle of 2, 3 and 4 contexts %d, %d, %d; with a commit elsewhere in that cycle "
            "%d, %d",
            trials, same[2], same[3], same[4], same_commit[2], same_commit[3]);
  e.measure("spread of the trap cycles in a trial: 0: %d, 1: %d, 2: %d, 3: %d, 4: %d, 5: %d, 6: %d, 7 or more: %d",
            spread_hist[0], spread_hist[1], spread_hist[2], spread_hist[3], spread_hist[4], spread_hist[5],
            spread_hist[6], spread_hist[7]);
  if (same_commit[2] + same_commit[3] == 0)
    e.error("no trial put traps of several contexts in one cycle with a commit of another context");
  if (same[3] + same[4] == 0) e.error("no trial put traps of three or four contexts in one cycle");
  for (int c = 0; c < kCtx; c++) e.core[c].cfg.write_prob = 1.0;
  end_of_run(e);
}

// trap acknowledges early, late and with an op in the acknowledge cycle, stray acknowledges before the record,
// and a trap on the first op after an acknowledge
void test_corner_trap_ack(Env& e) {
  Rng r(mix_hash(e.seed, 0xac4));
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, 1, true, r.below(5));
    init_context(e, c, r);
  }
  e.drain();
  Streams s;
  s.mask = 0xe;
  for (int c = 1; c < kCtx; c++) e.core[c].cfg.write_prob = 0.5;
  int lag[KIND_COUNT];
  probe_lags(e, s, r, 0, lag);

  const int trials = 40;
  int held_checked = 0, ack_writes = 0, pending_writes = 0, second_traps = 0, strays = 0, stray_in_trap_cycle = 0;
  int rise_acks = 0, late_acks = 0;
  for (int trial = 0; trial < trials; trial++) {
    int c = int(r.below(kCtx));
    quiesce(e, s, 1u << c);
    s.mask = 0xfu & ~(1u << c) & unsigned(r.below(16));
    for (int j = 0; j < kCtx; j++) e.core[j].cfg.write_prob = j == c ? 1.0 : 0.5;
    Core& k = e.core[c];
    for (int i = 0; i < 8; i++) s.tick(e);

    int kind = int(r.below(KIND_COUNT));
    int64_t write = e.cycle + 3;
    int64_t predicted = write + lag[kind];
    size_t flushes = e.flush_cycles[c].size();
    int64_t traps = e.traps[c];
    e.push(c, at(trap_op(r, kind), write));
    int young = int(r.below(4));
    for (int i = 0; i < young; i++) e.push(c, plain_op(r));

    if (r.chance(0.25)) {
      // the core acknowledges in the rise cycle itself and writes around it
      k.cfg.manual_ack = false;
      k.cfg.see_delay = 0;
      k.cfg.ack_delay_min = k.cfg.ack_delay_max = 0;
      int64_t w = predicted + r.range(-1, 1);
      e.push(c, at(plain_op(r), w, true));
      e.push(c, at(r.chance(0.5) ? trap_op(r, r.chance(0.5) ? KIND_ILLEGAL : KIND_FMAW_VV) : plain_op(r), w + 1, true));
      run_streams(e, s, [&] { return e.flush_cycles[c].size() > flushes; }, 800, "the trap");
      run_streams(e, s, [&] { return ctx_settled(e, c); }, 800, "the context to settle");
      rise_acks++;
      continue;
    }

    k.cfg.manual_ack = true;
    bool stray = r.chance(0.4);
    int64_t stray_at = predicted - 1 + r.range(-1, 0);
    std::vector<int64_t> stray_cycles;
    while (e.flush_cycles[c].size() == flushes) {
      if (e.cycle > write + 800) {
        e.error("trial %d: ctx %d: no trap from the %s op", trial, c, kKindName[kind]);
        break;
      }
      if (stray && e.cycle >= stray_at && e.cycle <= stray_at + 1) {
        e.manual_ack(c);
        stray_cycles.push_back(e.cycle);
      }
      s.tick(e);
    }
    if (e.flush_cycles[c].size() == flushes) continue;
    int64_t rise = e.flush_cycles[c].back();
    k.script.clear();
    bool taken_at_rise = !e.ack_log[c].empty() && e.ack_log[c].back() == rise;
    for (int64_t t : stray_cycles)
      if (t < rise) {
        strays++;
        if (t == rise - 1) stray_in_trap_cycle++;
      }

    // acknowledge h cycles after the rise, with up to two writes while the record is pending
    int h = 1 + int(r.below(4));
    if (r.chance(0.4)) h = r.range(8, 24);
    if (r.chance(0.2)) h = r.range(60, 120);
    int64_t ack = taken_at_rise ? rise : rise + h;
    std::vector<int64_t> planned;
    int during = taken_at_rise ? 0 : int(r.below(3));
    for (int i = 0; i < during && ack - rise > 1; i++) planned.push_back(rise + 1 + r.range(0, int(ack - rise) - 2));
    std::sort(planned.begin(), planned.end());
    planned.erase(std::unique(planned.begin(), planned.end()), planned.end());
    bool write_in_ack = !taken_at_rise && r.chance(0.6);
    if (write_in_ack) planned.push_back(ack);
    bool second = r.chance(0.5);
    int second_kind = int(r.below(KIND_COUNT));
    if (needs_trap_enable(second_kind) && !e.ctrl_trap_en[c]) second_kind = KIND_ILLEGAL;
    for (int64_t t : planned) e.push(c, at(plain_op(r), t, true));
    e.push(c, at(second ? trap_op(r, second_kind) : plain_op(r), ack + 1, true));
    for (int i = 0; i < 2; i++) e.push(c, plain_op(r));
    int64_t discarded = e.discarded[c];
    size_t writes = e.write_log[c].size();
    bool dropped_early = false;
    while (e.cycle <= ack + 1) {
      if (e.cycle == ack && !taken_at_rise) e.manual_ack(c);
      s.tick(e);
      int64_t t = e.cycle - 1;
      if (t <= ack && !e.trap_valid(c)) dropped_early = true;
      if (t == ack + 1 && e.trap_valid(c))
        e.error("trial %d: ctx %d trap_valid still high the cycle after its acknowledge", trial, c);
    }
    k.cfg.manual_ack = false;
    k.cfg.ack_delay_min = k.cfg.ack_delay_max = 0;
    if (dropped_early)
      e.error("trial %d: ctx %d trap_valid fell before its acknowledge at %lld (record at %lld)", trial, c,
              (long long)ack, (long long)rise);
    held_checked++;
    if (h >= 60) late_acks++;

    // writes from the rise to the acknowledge are discarded, the write after it is taken
    int in_window = 0;
    int64_t after_tag = -1;
    for (size_t i = writes; i < e.write_log[c].size(); i++) {
      int64_t t = e.write_log[c][i].first;
      if (t >= rise && t <= ack) in_window++;
      if (t == ack + 1) after_tag = e.write_log[c][i].second;
    }
    for (size_t i = writes; i < e.write_log[c].size(); i++)
      if (e.write_log[c][i].first == ack && write_in_ack) ack_writes++;
    pending_writes += in_window;
    size_t want = flushes + (second ? 2 : 1);
    run_streams(e, s, [&] { return ctx_settled(e, c) && e.flush_cycles[c].size() >= want; }, 800,
                "the context to settle");
    if (e.discarded[c] - discarded != in_window)
      e.error("trial %d: ctx %d: %d ops written from the record to the acknowledge, %lld discarded", trial, c,
              in_window, (long long)(e.discarded[c] - discarded));
    if (after_tag < 0) e.error("trial %d: ctx %d: no op written in the cycle after the acknowledge", trial, c);
    if (second && after_tag >= 0) {
      if (e.traps[c] - traps != 2 || e.trap_records[c].back().tag != unsigned(after_tag))
        e.error("trial %d: ctx %d: the %s op written right after the acknowledge (tag %02llx) did not take the next "
                "trap",
                trial, c, kKindName[second_kind], (long long)after_tag);
      else
        second_traps++;
    }
  }
  s.stop(e);
  for (int c = 0; c < kCtx; c++) e.core[c].cfg.write_prob = 1.0;
  e.measure("%d trials: acknowledge in the rise cycle %d, record held to a later acknowledge %d (%d of 60 cycles or "
            "more); writes in the acknowledge cycle %d, writes while pending %d; trap on the first op after the "
            "acknowledge %d; stray acknowledges before the record %d, %d of them in the trap cycle",
            trials, rise_acks, held_checked, late_acks, ack_writes, pending_writes, second_traps, strays,
            stray_in_trap_cycle);
  if (ack_writes == 0 || second_traps == 0 || stray_in_trap_cycle == 0 || late_acks == 0)
    e.error("a case of the acknowledge family was never reached");
  end_of_run(e);
}

// rollback with the free list empty, with every reorder window full at equal weights
struct FillPlan {
  int limit;
  bool fault;
};

void fill_context(Env& e, Rng& r, int c, const FillPlan& plan) {
  ScriptOp held = load(30, gen_vec(r, PROF_NORMAL));
  if (plan.fault) held.fault[r.below(2)] = uint16_t(1u << r.below(16));
  e.push(c, held);
  int pairs = std::max(0, std::min(plan.limit - kRobEntries / 2, (plan.limit - 1) / 2));
  int singles = plan.limit - 1 - 2 * pairs;
  for (int i = 0; i < pairs; i++) {
    unsigned d = 2u * unsigned(i % 14);
    e.push(c, i % 2 ? cvt_w(d, 30) : fmaw_vv(d, 30, 30, d, kModes[r.below(6)]));
  }
  for (int i = 0; i < singles; i++) {
    unsigned d = 16u + unsigned(i % 13);
    e.push(c, i % 3 == 2 ? load(d, gen_vec(r, PROF_NORMAL)) : mov(d, 30));
  }
  int stores = std::min(8, kRobEntries - 1 - pairs - singles);
  for (int i = 0; i < stores; i++) e.push(c, store(r.chance(0.5) ? 30 : r.below(32)));
  int extra = int(r.below(4));
  for (int i = 0; i < extra; i++) e.push(c, r.chance(0.2) ? illegal_op(r) : plain_op(r));
}

void test_corner_rollback_full(Env& e) {
  Rng r(mix_hash(e.seed, 0xf011));
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, 1, true, RM_RNE);
    e.core[c].cfg.ack_delay_max = r.range(0, 8);
    e.core[c].cfg.replay = r.chance(0.4);
    init_context(e, c, r);
  }
  e.drain();
  e.hang_cycles = 100000;
  static const unsigned kWeightSets[5][4] = {{1, 1, 1, 1}, {4, 2, 1, 1}, {3, 1, 1, 1}, {2, 2, 1, 1}, {5, 1, 1, 1}};
  const int trials = 24;
  int full_rollbacks = 0, empty_rollbacks = 0, windows_full = 0, reached = 0, flushes_total = 0;
  for (int trial = 0; trial < trials; trial++) {
    int set = trial % 2 ? int(1 + r.below(4)) : 0;
    unsigned w[kCtx];
    int total = 0;
    for (int c = 0; c < kCtx; c++) w[c] = kWeightSets[set][(c + trial) % kCtx], total += int(w[c]);
    for (int c = 0; c < kCtx; c++) e.set_ctrl(c, w[c], true, e.ctrl_rm[c]);
    e.run(6);
    for (int c = 0; c < kCtx; c++) e.load_hold[c] = true;
    unsigned faults = 0;
    while (!faults) faults = unsigned(r.below(16));
    for (int c = 0; c < kCtx; c++) {
      FillPlan plan{2 + kSharedRegs * int(w[c]) / total, bool((faults >> c) & 1)};
      fill_context(e, r, c, plan);
    }
    bool full = e.run_until(
        [&] {
          if (e.free_count() != 0) return false;
          for (int c = 0; c < kCtx; c++)
            if (set == 0 && e.rob_count(c) != kRobEntries) return false;
          return true;
        },
        600, "the free list to empty with the reorder windows filled");
    if (full) reached++;
    int wait = r.range(0, 12);
    e.run(wait);

    // release the held loads in a random order, some in one cycle
    int order[kCtx];
    shuffle_contexts(r, order);
    size_t before[kCtx];
    for (int c = 0; c < kCtx; c++) before[c] = e.flush_cycles[c].size();
    size_t free_before = e.free_at_flush.size();
    int rob_before[kCtx];
    int free_prev = e.free_count();
    for (int c = 0; c < kCtx; c++) rob_before[c] = e.rob_count(c);
    for (int i = 0; i < kCtx; i++) {
      e.load_hold[order[i]] = false;
      int gap = r.chance(0.4) ? 0 : r.range(1, 4);
      for (int g = 0; g < gap; g++) {
        for (int c = 0; c < kCtx; c++) rob_before[c] = e.rob_count(c);
        free_prev = e.free_count();
        size_t f = e.free_at_flush.size();
        e.step();
        if (e.free_at_flush.size() > f && free_prev == 0) {
          bool all = true;
          for (int c = 0; c < kCtx; c++) all = all && rob_before[c] == kRobEntries;
          if (all) windows_full++;
        }
      }
    }
    while (!e.quiet()) {
      for (int c = 0; c < kCtx; c++) rob_before[c] = e.rob_count(c);
      free_prev = e.free_count();
      size_t f = e.free_at_flush.size();
      e.step();
      if (e.free_at_flush.size() > f && free_prev == 0) {
        bool all = true;
        for (int c = 0; c < kCtx; c++) all = all && rob_before[c] == kRobEntries;
        if (all) windows_full++;
      }
      if (e.cycle > 3000000) break;
    }
    for (size_t i = free_before; i < e.free_at_flush.size(); i++) {
      flushes_total++;
      if (e.free_at_flush[i] == 0) empty_rollbacks++;
    }
    for (int c = 0; c < kCtx; c++) {
      size_t taken = e.flush_cycles[c].size() - before[c];
      if (((faults >> c) & 1) && taken == 0) e.error("trial %d: ctx %d: the faulting held load did not trap", trial, c);
    }
    if (full && set == 0) full_rollbacks++;
  }
  e.measure("%d trials: free list emptied %d times (%d with every window full); %d rollbacks, %d with the free list "
            "empty, %d of them with all four reorder windows full",
            trials, reached, full_rollbacks, flushes_total, empty_rollbacks, windows_full);
  if (windows_full == 0) e.error("no rollback came with the free list empty and every reorder window full");
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, 1, true, e.ctrl_rm[c]);
  end_of_run(e);
}

// long FMA -> CVT.N -> ST -> LD chains on the same registers, overflow in either group, every rounding mode,
// subnormal and NaN operands
struct Chain {
  unsigned src = 16;
  int length = 0;
};

Vec512 chain_data(Rng& r, int* overflow_group) {
  *overflow_group = -1;
  unsigned pick = r.below(100);
  Profile p = pick < 45 ? PROF_NORMAL : pick < 70 ? PROF_WIDE : PROF_TINY;
  Vec512 v = gen_vec(r, p);
  if (r.chance(0.18)) {
    int g = int(r.below(2));
    *overflow_group = g;
    int count = 1 + int(r.below(3));
    for (int i = 0; i < count; i++) v.set_bf16(16 * g + int(r.below(16)), gen_bf16(r, PROF_BIG));
  }
  return v;
}

void chain_step(Env& e, Rng& r, int c, Chain& chain, int* overflow_groups) {
  unsigned acc = 2 * r.below(6);
  unsigned n = 16 + r.below(16);
  unsigned rm = kModes[r.below(6)];
  switch (r.below(5)) {
    case 0:
      e.push(c, fmaw_vf(acc, chain.src, r.chance(0.8) ? gen_bf16(r, PROF_NORMAL) : gen_bf16(r, PROF_WIDE), acc, rm));
      break;
    case 1:
      e.push(c, fma_vv(acc + r.below(2), acc, acc + 1, acc + r.below(2), rm));
      break;
    case 2:
      e.push(c, cvt_w(acc, chain.src));
      e.push(c, fmaw_vv(acc, chain.src, chain.src, acc, rm));
      break;
    default:
      e.push(c, fmaw_vv(acc, chain.src, r.chance(0.7) ? chain.src : 16 + r.below(16), acc, rm));
      break;
  }
  e.push(c, cvt_n(n, acc, kModes[r.below(6)]));
  e.push(c, store(n));
  int group = -1;
  e.push(c, load(n, chain_data(r, &group)));
  if (group >= 0) overflow_groups[group]++;
  if (r.chance(0.15)) {
    // an accumulator half near the top of the range, so the convert overflows in that group
    int g = int(r.below(2));
    Vec512 v = gen_vec(r, PROF_NORMAL);
    for (int lane = 0; lane < 16; lane++)
      if (r.chance(0.2)) v.w[lane] = top_word(r);
    e.push(c, load(acc + unsigned(g), v));
    e.push(c, cvt_n(n, acc, kModes[r.below(6)]));
  }
  if (r.chance(0.1)) e.push(c, load(acc + r.below(2), gen_vec(r, r.chance(0.5) ? PROF_WIDE : PROF_TINY)));
  if (r.chance(0.1)) e.push(c, mov(16 + r.below(16), n));
  chain.src = n;
  chain.length++;
}

void test_corner_chain_memory(Env& e) {
  Rng r(mix_hash(e.seed, 0xc4a1));
  e.load_gap_prob = 0.2;
  e.store_ready_prob = 0.7;
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, unsigned(r.range(1, 4)), c == 0 || (c != 3 && r.chance(0.6)), r.below(5));
    e.core[c].cfg.write_prob = 0.5 + 0.5 * double(r.below(100)) / 100.0;
    e.core[c].cfg.ack_delay_max = r.range(0, 8);
    for (unsigned reg = 0; reg < unsigned(kArchRegs); reg++) e.push(c, load(reg, gen_vec(r, PROF_NORMAL)));
  }
  e.drain();
  e.measure("weights %s, trap enables %s", weights_text(e).c_str(), trap_enables_text(e).c_str());
  int overflow_groups[2] = {};
  Chain chain[kCtx];
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < 160; i++) chain_step(e, r, c, chain[c], overflow_groups);
  int64_t stop = e.cycle + 400000;
  while (!e.quiet() && e.cycle < stop) {
    if (e.apb_idle() && r.chance(0.01)) {
      int c = int(r.below(kCtx));
      if (r.chance(0.5))
        e.apb_write(ctx_reg(c, JV_REG_CTRL), ctrl_word(0, false, r.below(5)), 0x4);
      else
        e.apb_write(ctx_reg(c, JV_REG_CTRL), ctrl_word(0, c == 0 || r.chance(0.5), 0), 0x2);
    }
    e.step();
  }
  e.drain();
  int64_t traps = 0, overflow = 0;
  for (int c = 0; c < kCtx; c++) {
    traps += e.traps[c];
    for (const ApbRecord& rec : e.trap_records[c]) overflow += rec.cause == JV_CAUSE_OVERFLOW;
  }
  unsigned packets[kCtx];
  for (int c = 0; c < kCtx; c++) packets[c] = unsigned(e.store_log[c].size());
  e.measure("chains of %d steps per context; loads with large elements in group 0 %d, group 1 %d; traps %lld, "
            "overflow traps %lld; store packets checked %s",
            chain[0].length, overflow_groups[0], overflow_groups[1], (long long)traps, (long long)overflow,
            per_context(packets, " ").c_str());
  if (overflow == 0) e.error("no overflow trap in the chains");
  end_of_run(e);
}

// load element faults as precise traps, mixed with FMA overflow traps in the same and other contexts, with the
// load stream stalled
void test_corner_load_fault_mix(Env& e) {
  Rng r(mix_hash(e.seed, 0x1f4a));
  e.load_gap_prob = 0.4;
  e.store_ready_prob = 0.6;
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, unsigned(r.range(1, 4)), c != 3 || r.chance(0.5), r.below(5));
    e.core[c].cfg.write_prob = 0.4 + 0.6 * double(r.below(100)) / 100.0;
    e.core[c].cfg.see_delay = r.range(0, 2);
    e.core[c].cfg.ack_delay_max = r.range(0, 10);
    init_context(e, c, r);
  }
  e.drain();
  e.measure("weights %s, trap enables %s", weights_text(e).c_str(), trap_enables_text(e).c_str());
  int patterns[4] = {};
  for (int c = 0; c < kCtx; c++) {
    for (int i = 0; i < 260;) {
      unsigned pick = r.below(100);
      if (pick < 12) {
        // an older faulting load ahead of an overflowing FMA that finishes first
        e.push(c, trap_op(r, KIND_LOAD_FAULT));
        int between = int(r.below(3));
        for (int j = 0; j < between; j++) e.push(c, plain_op(r));
        e.push(c, trap_op(r, int(r.below(3))));
        patterns[0]++;
        i += 2 + between;
      } else if (pick < 20) {
        // an overflowing FMA ahead of a faulting load
        e.push(c, trap_op(r, int(r.below(4))));
        e.push(c, trap_op(r, KIND_LOAD_FAULT));
        patterns[1]++;
        i += 2;
      } else if (pick < 27) {
        // an FMA that reads the faulting load's register
        ScriptOp faulting = trap_op(r, KIND_LOAD_FAULT);
        faulting.op.vd = 16 + r.below(8);
        e.push(c, faulting);
        e.push(c, fmaw_vv(kStreamAcc[r.below(4)], faulting.op.vd, faulting.op.vd, kStreamAcc[0]));
        patterns[2]++;
        i += 2;
      } else if (pick < 32) {
        ScriptOp fine = load(24 + r.below(8), gen_vec(r, PROF_NORMAL));
        e.push(c, fine);
        patterns[3]++;
        i++;
      } else {
        e.push(c, plain_op(r));
        i++;
      }
    }
  }

  int64_t hold_until[kCtx] = {};
  int64_t held_cycles = 0;
  int64_t stop = e.cycle + 400000;
  while (!e.quiet() && e.cycle < stop) {
    if (r.chance(0.02)) {
      int64_t until = e.cycle + r.range(4, 120);
      if (r.chance(0.3)) {
        for (int c = 0; c < kCtx; c++) hold_until[c] = until;
      } else {
        hold_until[r.below(kCtx)] = until;
      }
    }
    bool any = false;
    for (int c = 0; c < kCtx; c++) {
      e.load_hold[c] = e.cycle < hold_until[c];
      any = any || e.load_hold[c];
    }
    held_cycles += any;
    e.step();
  }
  for (int c = 0; c < kCtx; c++) e.load_hold[c] = false;
  e.drain();

  int64_t by_cause[4] = {};
  int both = 0;
  for (int c = 0; c < kCtx; c++) {
    int64_t mine[4] = {};
    for (const ApbRecord& rec : e.trap_records[c]) mine[rec.cause & 3]++;
    for (int k = 0; k < 4; k++) by_cause[k] += mine[k];
    if (mine[JV_CAUSE_OVERFLOW] && mine[JV_CAUSE_MEMFAULT]) both++;
  }
  e.measure("patterns: fault ahead of overflow %d, overflow ahead of fault %d, FMA on the faulted register %d, "
            "clean loads %d; traps by cause: overflow %lld, illegal %lld, load fault %lld; contexts with both %d; "
            "cycles with some context's loads held %lld, longest TREADY stall %d",
            patterns[0], patterns[1], patterns[2], patterns[3], (long long)by_cause[1], (long long)by_cause[2],
            (long long)by_cause[3], both, (long long)held_cycles, e.load_stall_worst);
  if (both == 0 || by_cause[JV_CAUSE_MEMFAULT] == 0) e.error("no context took both load-fault and overflow traps");
  end_of_run(e);
}

// a CTRL write completing in the cycles around a trap: the trapping context's weight, trap enable or rounding
// mode, or another context's weight
void test_corner_cfg_at_trap(Env& e) {
  Rng r(mix_hash(e.seed, 0xcf9));
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, unsigned(r.range(1, 4)), true, r.below(5));
    e.core[c].cfg.replay = true;
    e.core[c].cfg.ack_delay_max = r.range(0, 6);
    init_context(e, c, r);
  }
  e.drain();
  Streams s;
  s.mask = 0xe;
  int lag[KIND_COUNT];
  probe_lags(e, s, r, 0, lag);

  // an apb write pushed in cycle t completes in t + 1 when the bus is idle
  int apb_delay = -1;
  e.run_until([&] { return e.apb_idle(); }, 100, "an idle apb");
  int64_t pushed = e.cycle;
  e.apb_read(JV_REG_ID, [&](uint32_t, bool, int64_t done) { apb_delay = int(done - pushed); });
  e.run_until([&] { return apb_delay >= 0; }, 100, "the apb probe");

  const int trials = 60;
  int hist[9] = {};
  int changes[5] = {};
  for (int trial = 0; trial < trials; trial++) {
    int c = int(r.below(kCtx));
    quiesce(e, s, 1u << c);
    s.mask = 0xfu & ~(1u << c);
    for (int i = 0; i < 10; i++) s.tick(e);
    int kind = int(r.below(KIND_COUNT));
    if (needs_trap_enable(kind) && !e.ctrl_trap_en[c]) kind = r.chance(0.5) ? KIND_ILLEGAL : KIND_LOAD_FAULT;
    int64_t write = e.cycle + 4;
    int64_t rise = write + lag[kind];
    size_t flushes = e.flush_cycles[c].size();
    e.push(c, at(trap_op(r, kind), write));
    int young = 2 + int(r.below(4));
    for (int i = 0; i < young; i++) {
      ScriptOp y = r.chance(0.3) ? trap_op(r, r.chance(0.5) ? KIND_FMAW_VV : KIND_FMA_VV) : plain_op(r);
      if (r.chance(0.4)) y.op.rm = RM_DYN;
      e.push(c, y);
    }

    // the write completes between four cycles before the record and three after it
    int offset = r.range(-4, 3);
    int64_t done = rise + offset;
    int change = int(r.below(5));
    int target = change == 2 ? int((c + 1 + r.below(kCtx - 1)) % kCtx) : c;
    unsigned weight = unsigned(r.range(1, 15));
    uint32_t data = 0;
    unsigned strobe = 0xf;
    switch (change) {
      case 0:
      case 2:
        data = ctrl_word(weight, e.ctrl_trap_en[target], e.ctrl_rm[target]);
        strobe = 0x1;
        break;
      case 1:
        data = ctrl_word(0, !e.ctrl_trap_en[c], 0);
        strobe = 0x2;
        break;
      case 3:
        data = ctrl_word(weight, !e.ctrl_trap_en[c], r.below(5));
        break;
      default:
        data = ctrl_word(0, false, r.below(5));
        strobe = 0x4;
        break;
    }
    changes[change]++;
    int64_t push_at = done - apb_delay;
    while (e.cycle < push_at) s.tick(e);
    if (e.cycle == push_at && e.apb_idle()) e.apb_write(ctx_reg(target, JV_REG_CTRL), data, strobe);
    run_streams(e, s, [&] { return e.flush_cycles[c].size() > flushes; }, 800, "the trap");
    if (e.flush_cycles[c].size() > flushes) {
      int64_t actual = done - e.flush_cycles[c][flushes];
      hist[std::min<int64_t>(std::max<int64_t>(actual + 4, 0), 8)]++;
    }
    run_streams(e, s, [&] { return ctx_settled(e, c) && e.apb_idle(); }, 2000, "the context to settle");
    uint32_t ctrl = e.apb_read_wait(ctx_reg(target, JV_REG_CTRL));
    uint32_t want = ctrl_word(e.ctrl_weight[target], e.ctrl_trap_en[target], e.ctrl_rm[target]);
    if (ctrl != want) e.error("trial %d: ctx %d CTRL %08x, expected %08x", trial, target, ctrl, want);
  }
  s.stop(e);
  e.measure("CTRL writes: own weight %d, own trap enable %d, other weight %d, whole word %d, rounding mode %d",
            changes[0], changes[1], changes[2], changes[3], changes[4]);
  e.measure("write completion from the record rise: -4 or less %d, -3 %d, -2 %d, -1 %d (trap cycle), 0 %d, +1 %d, "
            "+2 %d, +3 %d, +4 or more %d",
            hist[0], hist[1], hist[2], hist[3], hist[4], hist[5], hist[6], hist[7], hist[8]);
  if (hist[3] == 0) e.error("no CTRL write completed in a trap cycle");
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, 1, true, e.ctrl_rm[c]);
  end_of_run(e);
}

// load writes queued behind FMA writebacks and moves on banks 0 and 1 while contexts take load-fault and
// overflow traps, so a flush takes entries out of the middle of the load-write buffer
ScriptOp bank0_op(Rng& r) {
  static const unsigned kBank0[4] = {16, 20, 24, 28};
  unsigned pick = r.below(100);
  if (pick < 40) {
    ScriptOp s = load(kBank0[r.below(4)], gen_vec(r, PROF_NORMAL));
    if (r.chance(0.08)) s.fault[r.below(2)] = uint16_t(1u << r.below(16));
    return s;
  }
  if (pick < 65) {
    unsigned acc = 4 * r.below(3);
    return fmaw_vv(acc, 18 + 4 * r.below(2), 19 + 4 * r.below(2), acc, kModes[r.below(6)]);
  }
  if (pick < 75) return mov(kBank0[2 + r.below(2)], kBank0[r.below(2)]);
  if (pick < 80) return trap_op(r, int(r.below(2)));
  if (pick < 85) return store(kBank0[r.below(4)]);
  return plain_op(r);
}

void test_corner_load_flush_buffer(Env& e) {
  Rng r(mix_hash(e.seed, 0xb0f));
  e.load_gap_prob = r.chance(0.5) ? 0.0 : 0.2;
  e.store_ready_prob = 0.8;
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, unsigned(r.range(1, 4)), true, r.below(5));
    e.core[c].cfg.ack_delay_max = r.range(0, 6);
    e.core[c].cfg.replay = r.chance(0.3);
    init_context(e, c, r);
  }
  e.drain();
  e.measure("weights %s", weights_text(e).c_str());
  int64_t requests = e.load_requests;
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < 300; i++) e.push(c, bank0_op(r));
  int64_t stop = e.cycle + 400000;
  while (!e.quiet() && e.cycle < stop) e.step();
  e.drain();

  int64_t by_cause[4] = {};
  for (int c = 0; c < kCtx; c++)
    for (const ApbRecord& rec : e.trap_records[c]) by_cause[rec.cause & 3]++;
  int64_t beats = 0;
  for (int c = 0; c < kCtx; c++) beats += int64_t(e.load_beat_log[c].size());
  e.measure("traps by cause: overflow %lld, load fault %lld; %lld beats written, load-write request cycles %lld, "
            "beat to write worst %d cycles, longest TREADY stall %d",
            (long long)by_cause[1], (long long)by_cause[3], (long long)beats, (long long)(e.load_requests - requests),
            e.load_latency_worst, e.load_stall_worst);
  if (!by_cause[JV_CAUSE_OVERFLOW] || !by_cause[JV_CAUSE_MEMFAULT]) e.error("no overflow or no load-fault trap");
  if (e.load_latency_worst < 4) e.error("no load beat waited for its write");
  end_of_run(e);
}

// a core that ignores almost-full while its loads are held, so writes, loads among them, are dropped at a full
// queue while load-fault and overflow traps come in it and in the other contexts
void test_corner_contract_drop_trap(Env& e) {
  Rng r(mix_hash(e.seed, 0xd40b));
  const int breaker = 1;
  e.load_gap_prob = 0.1;
  e.store_ready_prob = 0.8;
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, unsigned(r.range(1, 4)), true, r.below(5));
    e.core[c].cfg.ack_delay_max = r.range(0, 8);
    e.core[c].cfg.see_delay = r.range(0, 1);
    init_context(e, c, r);
  }
  e.drain();
  e.measure("weights %s", weights_text(e).c_str());
  e.core[breaker].cfg.break_contract = true;
  e.contract_break_ok[breaker] = true;
  for (int c = 0; c < kCtx; c++) {
    for (int i = 0; i < 240; i++) {
      unsigned pick = r.below(100);
      if (c == breaker && pick < 45) {
        ScriptOp s = load(16 + r.below(16), gen_vec(r, PROF_NORMAL));
        if (r.chance(0.06)) s.fault[r.below(2)] = uint16_t(1u << r.below(16));
        e.push(c, s);
      } else if (pick < 5) {
        e.push(c, trap_op(r, int(r.below(KIND_COUNT))));
      } else {
        e.push(c, plain_op(r));
      }
    }
  }

  // hold the breaking core's beats now and then, so its reorder window and queue fill
  int64_t hold_until = 0;
  int64_t stop = e.cycle + 400000;
  while (!e.quiet() && e.cycle < stop) {
    if (e.cycle >= hold_until + 20 && r.chance(0.03)) hold_until = e.cycle + r.range(10, 80);
    e.load_hold[breaker] = e.cycle < hold_until;
    e.step();
  }
  e.load_hold[breaker] = false;
  e.drain();
  e.core[breaker].cfg.break_contract = false;
  uint32_t error = e.apb_read_wait(ctx_reg(breaker, JV_REG_ERROR));
  e.apb_write_wait(ctx_reg(breaker, JV_REG_ERROR), JV_ERROR_OVERFLOW);

  int64_t traps = 0;
  for (int c = 0; c < kCtx; c++) traps += e.traps[c];
  e.measure("ctx %d: %lld writes dropped, %lld discarded during traps, %lld traps; all contexts %lld traps; ERROR "
            "%08x; contract assertion reports %d",
            breaker, (long long)e.dropped[breaker], (long long)e.discarded[breaker], (long long)e.traps[breaker],
            (long long)traps, error, e.contract_hits[breaker]);
  if (e.dropped[breaker] == 0 || e.traps[breaker] == 0) e.error("ctx %d lost no write or took no trap", breaker);
  if (!(error & JV_ERROR_OVERFLOW)) e.error("ctx %d dropped writes but ERROR %08x lacks the overflow bit", breaker, error);
  end_of_run(e);
}

// convert overflow traps on a register-file source while the other three contexts stream chained FMAW/CVT.N
// pairs at full rate, at 1:1:1:1 on odd seeds and 4:2:1:1 on even ones; the trap-latency monitor checks each record
void test_corner_convert_trap_latency(Env& e) {
  Rng r(mix_hash(e.seed, 0xc71a));
  static const unsigned kWeighted[4] = {4, 2, 1, 1};
  bool weighted = e.seed % 2 == 0;
  int c = int((e.seed / 2) % kCtx);
  for (int j = 0; j < kCtx; j++) {
    e.set_ctrl(j, weighted ? kWeighted[j] : 1, true, r.below(5));
    init_context(e, j, r);
  }
  e.drain();
  Streams s;
  s.mask = 0xfu & ~(1u << c);
  const int traps = 24;
  for (int i = 0; i < traps; i++) {
    int gap = r.range(20, 60);
    for (int t = 0; t < gap; t++) s.tick(e);
    size_t before = e.flush_cycles[c].size();
    e.push(c, at(trap_op(r, KIND_CVT_N), e.cycle + 1));
    run_streams(e, s, [&] { return e.flush_cycles[c].size() > before && ctx_settled(e, c); }, 1000,
                "the convert trap");
  }
  s.stop(e);
  int worst = -1, over = 0;
  for (const auto& entry : e.trap_latency_log[c]) {
    worst = std::max(worst, entry.second);
    over += entry.second > 20;
  }
  e.measure("ctx %d at %s: %zu convert overflow traps, oldest to record worst %d cycles, %d over 20", c,
            weighted ? "4:2:1:1" : "1:1:1:1", e.trap_latency_log[c].size(), worst, over);
  if (e.traps[c] != traps) e.error("ctx %d took %lld traps, expected %d", c, (long long)e.traps[c], traps);
  end_of_run(e);
}

// two traps that become oldest together at 1:1:1:1 while the other two contexts stream chained FMAW/CVT.N pairs,
// whose accumulators and convert results also use bank 2: a CVT.N predicted to overflow with its destination in
// bank 2, and either an overflowing FMAW whose destination pair starts in bank 2 or a second such CVT.N. The
// trap-latency monitor checks both records against the 20-cycle bound.
void urgent_convert_pair(Env& e, bool fma_partner) {
  Rng r(mix_hash(e.seed, fma_partner ? 0x34b1 : 0x35c2));
  int order[kCtx];
  shuffle_contexts(r, order);
  int a = order[0], b = order[1];
  for (int j = 0; j < kCtx; j++) {
    e.set_ctrl(j, 1, true, r.below(5));
    init_context(e, j, r);
  }
  e.drain();
  Streams s;
  s.mask = 0xfu & ~(1u << a) & ~(1u << b);
  const int rounds = 16;
  for (int i = 0; i < rounds; i++) {
    int gap = r.range(20, 60);
    for (int t = 0; t < gap; t++) s.tick(e);
    size_t before_a = e.flush_cycles[a].size(), before_b = e.flush_cycles[b].size();
    ScriptOp partner = fma_partner ? fmaw_vv(kTrapSingle, kBigA, kBigB, kStreamAcc[r.below(4)], kModes[r.below(6)])
                                   : trap_op(r, KIND_CVT_N);
    e.push(a, at(trap_op(r, KIND_CVT_N), e.cycle + 1));
    e.push(b, at(partner, e.cycle + 1));
    run_streams(
        e, s,
        [&] {
          return e.flush_cycles[a].size() > before_a && e.flush_cycles[b].size() > before_b && ctx_settled(e, a) &&
                 ctx_settled(e, b);
        },
        1000, "both traps");
  }
  s.stop(e);
  int worst[2] = {-1, -1};
  for (int k = 0; k < 2; k++)
    for (const auto& entry : e.trap_latency_log[k ? b : a]) worst[k] = std::max(worst[k], entry.second);
  e.measure("ctx %d CVT.N and ctx %d %s, %d rounds: oldest to record worst %d and %d cycles", a, b,
            fma_partner ? "FMAW.VV" : "CVT.N", rounds, worst[0], worst[1]);
  if (e.traps[a] != rounds || e.traps[b] != rounds)
    e.error("ctx %d and %d took %lld and %lld traps, expected %d each", a, b, (long long)e.traps[a],
            (long long)e.traps[b], rounds);
  end_of_run(e);
}

void test_trap_latency_urgent_convert_bank(Env& e) { urgent_convert_pair(e, true); }

void test_trap_latency_two_urgent_converts(Env& e) { urgent_convert_pair(e, false); }

const TestRegistrar kCorner2Tests[] = {
    {"corner_multi_trap", test_corner_multi_trap},
    {"corner_trap_ack", test_corner_trap_ack},
    {"corner_rollback_full", test_corner_rollback_full},
    {"corner_chain_memory", test_corner_chain_memory},
    {"corner_load_fault_mix", test_corner_load_fault_mix},
    {"corner_cfg_at_trap", test_corner_cfg_at_trap},
    {"corner_convert_trap_latency", test_corner_convert_trap_latency},
    {"trap_latency_urgent_convert_bank", test_trap_latency_urgent_convert_bank},
    {"trap_latency_two_urgent_converts", test_trap_latency_two_urgent_converts},
    {"corner_load_flush_buffer", test_corner_load_flush_buffer},
    {"corner_contract_drop_trap", test_corner_contract_drop_trap, "+jv_contract_off=2"},
};

}  // namespace
