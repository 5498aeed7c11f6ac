#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vjv_top.h"
#include "jv_regs.h"
#include "tb_env.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace tb;

namespace {

const unsigned kRoundingModes[6] = {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM, RM_DYN};

Vec512 rvec(Env& e, Profile p) { return gen_vec(e.rng, p); }

void init_regs(Env& e, int c, Profile p) {
  for (int r = 0; r < kArchRegs; r++) e.push(c, load(unsigned(r), rvec(e, p)));
}

ScriptOp at(ScriptOp s, int64_t cycle, bool force = false) {
  s.at = cycle;
  s.force = force;
  return s;
}

uint32_t ctx_reg(int c, uint32_t offset) { return JV_CTX_REG(c, offset); }

// wait until context c has taken a trap after `since`, return the cycle trap_valid rose
int64_t wait_trap(Env& e, int c, size_t before, int64_t timeout = 2000) {
  e.run_until([&] { return e.flush_cycles[c].size() > before; }, timeout, "a trap");
  return e.flush_cycles[c].size() > before ? e.flush_cycles[c].back() : -1;
}

bool contains(const std::vector<int64_t>& v, int64_t x) { return std::find(v.begin(), v.end(), x) != v.end(); }

// accumulator pair k of eight, with operands in the other two banks
struct PairOps {
  unsigned acc, va, vb, dst;
};

PairOps bank_rule_pair(int k) {
  unsigned acc = unsigned(2 * (k % 8));
  bool low = (acc % 4) == 0;
  unsigned va = low ? 18u + 4u * unsigned((k / 2) % 2) : 16u + 4u * unsigned((k / 2) % 2);
  return {acc, va, va + 1, 24u + unsigned(k % 8)};
}

// va shares the bank of the group-0 accumulator and vb that of the group-1 accumulator
PairOps colliding_pair(int k) {
  unsigned acc = unsigned(2 * (k % 8));
  unsigned base = 16u + 4u * unsigned((k / 2) % 2);
  return {acc, base + acc % 4, base + (acc + 1) % 4, 24u + unsigned(k % 8)};
}

// op mixes: cumulative percentages of FMAW.VV, FMAW.VF, FMA.VV, CVT.N, CVT.W, MOV, LD (ST is the rest)
struct Mix {
  unsigned edge[7];
  double big_loads;
  double illegal;
};

const Mix kMixGeneral = {{22, 30, 38, 52, 59, 66, 83}, 0.09, 0.01};
const Mix kMixChain = {{35, 42, 50, 75, 80, 86, 93}, 0.03, 0.005};
const Mix kMixMemory = {{10, 14, 18, 26, 30, 36, 70}, 0.05, 0.01};
const Mix kMixTraps = {{25, 33, 41, 55, 60, 66, 84}, 0.3, 0.03};

ScriptOp random_op(Rng& r, const Mix& mix, bool allow_illegal) {
  auto any = [&] { return r.below(32); };
  auto even = [&] { return 2 * r.below(16); };
  unsigned rm = kRoundingModes[r.below(6)];
  unsigned pick = r.below(100);
  ScriptOp s;
  if (pick < mix.edge[0]) {
    s = fmaw_vv(even(), any(), any(), even(), rm);
  } else if (pick < mix.edge[1]) {
    s = fmaw_vf(even(), any(), gen_bf16(r, r.chance(0.8) ? PROF_NORMAL : PROF_WIDE), even(), rm);
  } else if (pick < mix.edge[2]) {
    s = fma_vv(any(), any(), any(), any(), rm);
  } else if (pick < mix.edge[3]) {
    s = cvt_n(any(), even(), rm);
  } else if (pick < mix.edge[4]) {
    s = cvt_w(even(), any());
    s.op.rm = rm;
  } else if (pick < mix.edge[5]) {
    s = mov(any(), any());
  } else if (pick < mix.edge[6]) {
    double choice = double(r.below(1000)) / 1000.0;
    Profile p = choice < mix.big_loads ? PROF_BIG : choice < mix.big_loads + 0.05 ? PROF_WIDE
              : choice < mix.big_loads + 0.08 ? PROF_TINY : PROF_NORMAL;
    s = load(any(), gen_vec(r, p));
    if (r.chance(0.02)) s.fault[r.below(2)] = uint16_t(1u << r.below(16));
    if (r.chance(0.02)) s.wrong_last = true;
  } else {
    s = store(any());
  }
  if (allow_illegal && r.chance(mix.illegal)) {
    switch (r.below(3)) {
      case 0:
        s.op.opcode = 16 + r.below(16);
        break;
      case 1:
        s.op.rm = 5 + r.below(2);
        break;
      default:
        s = fmaw_vv(even() + 1, any(), any(), even());
        break;
    }
  }
  return s;
}

void apb_background(Env& e, Rng& r, double rate) {
  if (!e.apb_idle() || !r.chance(rate)) return;
  int c = int(r.below(kCtx));
  unsigned pick = r.below(100);
  if (pick < 35) {
    e.apb_read(ctx_reg(c, JV_REG_FLAGS));
  } else if (pick < 60) {
    e.apb_read(ctx_reg(c, JV_REG_TRAP_INFO));
  } else if (pick < 70) {
    e.apb_read(JV_REG_STATUS);
  } else if (pick < 78) {
    e.apb_read(ctx_reg(c, JV_REG_CTRL));
  } else if (pick < 88) {
    e.apb_write(ctx_reg(c, JV_REG_FLAGS), r.below(32));
  } else {
    e.apb_write(ctx_reg(c, JV_REG_CTRL), r.below(5) << JV_CTRL_RM_SHIFT, 0x4);
  }
}

// 1
void test_smoke(Env& e) {
  Vec512 a = rvec(e, PROF_NORMAL), b = rvec(e, PROF_NORMAL), c0 = rvec(e, PROF_NORMAL), c1 = rvec(e, PROF_NORMAL);
  e.push(0, load(2, a));
  e.push(0, load(4, b));
  e.push(0, load(6, c0));
  e.push(0, load(7, c1));
  e.push(0, fmaw_vv(8, 2, 4, 6));
  e.push(0, store(8));
  e.push(0, store(9));
  int64_t start = e.cycle;
  e.drain();
  e.measure("seven ops retired in %lld cycles", (long long)(e.cycle - start));
  if (e.retired[0] != 7) e.error("retired %lld ops, expected 7", (long long)e.retired[0]);
  e.dump_regs(1);
  e.final_checks();
}

// 2
void test_fmaw_chain(Env& e) {
  Profile profile[4] = {PROF_WIDE, PROF_NORMAL, PROF_WIDE, PROF_NORMAL};
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, 1, false, kRoundingModes[(c + 1) % 5]);
    init_regs(e, c, profile[c]);
  }
  for (int c = 0; c < kCtx; c++) {
    for (int i = 0; i < 60; i++) {
      PairOps p = bank_rule_pair(i);
      unsigned rm = kRoundingModes[(i / 8 + c) % 6];
      if (i % 5 == 4)
        e.push(c, fmaw_vf(p.acc, p.va, gen_bf16(e.rng, profile[c]), p.acc, rm));
      else
        e.push(c, fmaw_vv(p.acc, p.va, p.vb, p.acc, rm));
      e.push(c, cvt_n(p.dst, p.acc, kRoundingModes[(i + c) % 6]));
    }
  }
  e.drain();
  e.dump_regs();
  if (e.cvt_checked == 0) e.error("no chained convert group was measured");
  e.final_checks();
}

// 3: the seed picks the op mix, the pacing and the backpressure
void test_random_mix(Env& e) {
  Rng r(mix_hash(e.seed, 0x3a11));
  static const Mix* mixes[4] = {&kMixTraps, &kMixGeneral, &kMixChain, &kMixMemory};
  static const char* names[4] = {"traps", "general", "chained", "memory"};
  int kind = int(e.seed % 4);
  const Mix& mix = *mixes[kind];
  e.load_gap_prob = kind == 3 ? 0.5 : 0.3;
  e.store_ready_prob = kind == 3 ? 0.3 : 0.6;
  for (int c = 0; c < kCtx; c++) {
    e.core[c].cfg.write_prob = 0.3 + 0.7 * double(r.below(100)) / 100.0;
    e.core[c].cfg.see_delay = r.range(0, 2);
    e.core[c].cfg.ack_delay_min = 0;
    e.core[c].cfg.ack_delay_max = 6;
    bool trap = kind == 0 || c == 1 || c == 3;
    e.set_ctrl(c, unsigned(r.range(1, 4)), trap, r.below(5));
    init_regs(e, c, c == 2 ? PROF_WIDE : PROF_NORMAL);
  }
  e.measure("%s mix, weights %u:%u:%u:%u", names[kind], e.ctrl_weight[0], e.ctrl_weight[1], e.ctrl_weight[2],
            e.ctrl_weight[3]);
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < 1000; i++) e.push(c, random_op(r, mix, true));
  int64_t stop = e.cycle + 400000;
  while (!e.quiet() && e.cycle < stop) {
    apb_background(e, r, 0.05);
    e.step();
  }
  e.drain();
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, e.ctrl_weight[c], false, e.ctrl_rm[c]);
  e.dump_regs();
  int64_t traps = 0;
  for (int c = 0; c < kCtx; c++) traps += e.traps[c];
  e.measure("%s mix: traps %lld", names[kind], (long long)traps);
  if (e.traps[1] + e.traps[3] == 0) e.error("no trap was taken in the trap-enabled contexts");
  e.final_checks();
}

// 4: overflow in group 1 after the convert consumed group 0
void test_corner_group1_overflow(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  e.drain();
  int hits = 0;
  for (int trial = 0; trial < 16; trial++) {
    Vec512 a = rvec(e, PROF_NORMAL), b = rvec(e, PROF_NORMAL);
    int lane = (trial * 5 + 3) % 16;
    for (int l = lane; l < 16; l += 4) {
      a.set_bf16(16 + l, 0x7e00 | uint16_t(e.rng.below(128)));
      b.set_bf16(16 + l, 0x7e00 | uint16_t(e.rng.below(128)));
    }
    bool trap = trial < 14;
    e.set_ctrl(0, 1, trap, RM_RNE);
    e.push(0, load(20, a));
    e.push(0, load(21, b));
    e.drain();
    // an older load with late beats holds the fma op back from the head for a while
    int delay = trial % 14;
    size_t flushes = e.flush_cycles[0].size();
    size_t events = e.group_events.size();
    int64_t s = e.cycle + 3;
    ScriptOp older = at(load(28, rvec(e, PROF_NORMAL)), s);
    older.beat_at = s + delay;
    e.push(0, older);
    e.push(0, fmaw_vv(0, 20, 21, 2));
    e.push(0, cvt_n(10, 0));
    e.push(0, mov(12, 0));
    e.push(0, store(10));
    e.drain();
    if (!trap) continue;
    if (e.flush_cycles[0].size() == flushes) {
      e.error("trial %d: the group-1 overflow did not trap", trial);
      continue;
    }
    int64_t flush = e.flush_cycles[0].back();
    int groups = 0;
    for (size_t i = events; i < e.group_events.size(); i++) {
      const GroupEvent& g = e.group_events[i];
      if (g.ctx == 0 && g.unit == 2 && g.cycle < flush && (g.tag & 0xff) == ((e.core[0].next_tag - 3) & 0xff))
        groups |= 1 << g.group;
    }
    if (groups & 1) hits++;
    e.measure("trial %d, load beats %d cycles late: convert groups seen before the trap %s", trial, delay,
              groups == 3 ? "0 and 1" : groups == 1 ? "0" : groups == 2 ? "1" : "none");
  }
  if (hits == 0) e.error("the convert never consumed group 0 before the group-1 trap");
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
}

// 4: a product beyond fp32 whose fused sum is finite
void test_corner_product_overflow(Env& e) {
  for (int c = 0; c < 2; c++) e.set_ctrl(c, 1, true, RM_RNE);
  init_regs(e, 0, PROF_NORMAL);
  init_regs(e, 1, PROF_NORMAL);
  e.drain();
  // bf16 2^64 x 1.9375 x 2^64 exceeds the fp32 range, -max brings it back
  Vec512 a = splat_bf16(0x5f80), b = splat_bf16(0x5ff8), c = splat_f32(0xff7fffff);
  for (int l = 0; l < 32; l += 3) {
    a.set_bf16(l, 0xdf80);
    c.w[l / 2] = 0x7f7fffff;
  }
  Vec512 fa = splat_f32(0x5f800000), fb = splat_f32(0x5fc00000), fc = splat_f32(0xff7fffff);
  fb.w[3] = 0x5fff0000;
  fb.w[7] = 0x60000000;
  fa.w[9] = 0xdf800000;
  fc.w[9] = 0x7f7fffff;
  e.push(0, load(2, a));
  e.push(0, load(3, b));
  e.push(0, load(4, c));
  e.push(0, load(5, c));
  e.push(1, load(8, fa));
  e.push(1, load(9, fb));
  e.push(1, load(10, fc));
  for (int i = 0; i < 6; i++) {
    e.push(0, fmaw_vv(12 + 2 * unsigned(i % 3), 2, 3, 4, kRoundingModes[i]));
    e.push(0, fmaw_vf(18, 2, 0x5ff8, 4, kRoundingModes[i]));
    e.push(1, fma_vv(12 + unsigned(i), 8, 9, 10, kRoundingModes[i]));
  }
  e.drain();
  e.measure("traps ctx 0: %lld, ctx 1: %lld", (long long)e.traps[0], (long long)e.traps[1]);
  e.dump_regs(3);
  e.final_checks();
}

// 4: fp32 values between bf16's maximum and the rounding boundary, each mode
void test_corner_bf16_boundary(Env& e) {
  static const uint32_t values[16] = {0x7f7f0000, 0x7f7f0001, 0x7f7f4000, 0x7f7f7fff, 0x7f7f8000, 0x7f7f8001,
                                      0x7f7fc000, 0x7f7fffff, 0xff7f0000, 0xff7f0001, 0xff7f7fff, 0xff7f8000,
                                      0xff7f8001, 0xff7fffff, 0x7f7e8000, 0xff7e8000};
  Vec512 lo, hi;
  for (int i = 0; i < 16; i++) {
    lo.w[i] = values[i];
    hi.w[i] = values[15 - i];
  }
  e.push(0, load(2, lo));
  e.push(0, load(3, hi));
  e.drain();
  for (int pass = 0; pass < 2; pass++) {
    bool trap = pass == 1;
    for (int m = 0; m < 6; m++) {
      unsigned rm = kRoundingModes[m];
      e.set_ctrl(0, 1, trap, m == 5 ? RM_RUP : RM_RNE);
      e.push(0, cvt_n(unsigned(8 + m), 2, rm));
      e.push(0, cvt_n(unsigned(16 + m), 2, rm == RM_DYN ? RM_DYN : rm));
      e.drain();
    }
    e.set_ctrl(0, 1, trap, RM_RDN);
    e.push(0, cvt_n(15, 2, RM_DYN));
    e.drain();
  }
  e.measure("overflow traps %lld", (long long)e.traps[0]);
  if (e.traps[0] == 0) e.error("no narrowing overflow trapped with the trap enabled");
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
}

// 4: traps in two contexts in one cycle while a third commits
void test_corner_two_traps(Env& e) {
  for (int c = 0; c < 2; c++) {
    e.set_ctrl(c, 1, true, RM_RNE);
    for (int r = 0; r < kArchRegs; r++) e.push(c, load(unsigned(r), rvec(e, r == 2 || r == 4 ? PROF_BIG : PROF_NORMAL)));
  }
  init_regs(e, 2, PROF_NORMAL);
  e.drain();
  ScriptOp overflow = fmaw_vv(0, 2, 4, 6);
  ScriptOp illegal;
  illegal.op = make_op(25, 0, 0, 0, 0);
  int stream = 0;
  auto feed = [&] {
    while (e.core[2].script.size() < 40) {
      PairOps p = bank_rule_pair(stream++);
      e.push(2, fmaw_vv(p.acc, p.va, p.vb, p.acc));
      e.push(2, cvt_n(p.dst, p.acc));
    }
  };
  // write-to-record latency of each kind with context 2 streaming
  int64_t lag[2];
  for (int kind = 0; kind < 2; kind++) {
    feed();
    e.run(20);
    int64_t s = e.cycle + 2;
    e.push(0, at(kind ? illegal : overflow, s));
    lag[kind] = wait_trap(e, 0, e.flush_cycles[0].size()) - s;
    e.run(10);
  }
  e.measure("record latency with context 2 streaming: overflow %lld, illegal %lld", (long long)lag[0], (long long)lag[1]);
  int hits = 0, same = 0;
  for (int pair = 0; pair < 3; pair++) {
    int kind0 = pair == 2 ? 0 : 1;
    int kind1 = pair == 1 ? 1 : 0;
    for (int j = -3; j <= 3; j++) {
      for (int phase = 0; phase < 3; phase++) {
        feed();
        e.run(20 + phase);
        size_t f0 = e.flush_cycles[0].size(), f1 = e.flush_cycles[1].size();
        int64_t s = e.cycle + 20;
        int64_t w0 = s - lag[kind0], w1 = s - lag[kind1] + j;
        e.push(0, at(kind0 ? illegal : overflow, w0));
        e.push(1, at(kind1 ? illegal : overflow, w1));
        e.push(0, mov(10, 12));
        e.push(1, mov(10, 12));
        e.run_until([&] { return e.flush_cycles[0].size() > f0 && e.flush_cycles[1].size() > f1; }, 2000,
                    "both traps");
        if (e.flush_cycles[0].size() > f0 && e.flush_cycles[1].size() > f1) {
          int64_t t0 = e.flush_cycles[0].back(), t1 = e.flush_cycles[1].back();
          e.run(4);
          if (t0 == t1) {
            same++;
            if (contains(e.retire_cycles[2], t0)) hits++;
          }
        }
        e.run_until([&] { return !e.trap_valid(0) && !e.trap_valid(1) && e.core[0].script.empty() &&
                                 e.core[1].script.empty(); },
                    2000, "the traps to clear");
      }
    }
  }
  e.core[2].script.clear();
  e.drain();
  e.measure("same-cycle traps %d, with a retire of context 2 in that cycle %d", same, hits);
  if (hits == 0) e.error("no trial put both traps in one cycle with a commit of context 2");
  e.dump_regs(7);
  e.final_checks();
}

// 4: rollback with the free list empty
void test_corner_rollback_empty(Env& e) {
  for (int c = 0; c < kCtx; c++) init_regs(e, c, PROF_NORMAL);
  e.drain();
  for (int c = 0; c < kCtx; c++) e.load_hold[c] = true;
  for (int c = 0; c < kCtx; c++) {
    ScriptOp l = load(30, rvec(e, PROF_NORMAL));
    if (c == 0) l.fault[1] = 0x0120;
    e.push(c, l);
    e.push(c, fmaw_vv(0, 30, 30, 2));
    e.push(c, fmaw_vv(4, 30, 30, 6));
    e.push(c, fmaw_vv(8, 30, 30, 10));
    e.push(c, mov(29, 30));
    e.push(c, fmaw_vv(12, 30, 30, 14));
    e.push(c, fmaw_vv(16, 18, 19, 16));
  }
  e.hang_cycles = 100000;
  e.run_until([&] { return e.free_count() == 0; }, 3000, "the free list to empty");
  e.measure("free registers %d, held %d %d %d %d", e.free_count(), e.held_count(0), e.held_count(1), e.held_count(2),
            e.held_count(3));
  size_t before = e.free_at_flush.size();
  e.run(10);
  e.load_hold[0] = false;
  wait_trap(e, 0, 0);
  if (e.free_at_flush.size() > before)
    e.measure("free registers in the rollback cycle: %d", e.free_at_flush[before]);
  if (e.free_at_flush.size() <= before || e.free_at_flush[before] != 0)
    e.error("the load-fault rollback did not happen with the free list empty");
  e.run(30);
  for (int c = 1; c < kCtx; c++) e.load_hold[c] = false;
  e.drain();
  e.dump_regs();
  e.final_checks();
}

// 4: trap with the same context's next op arriving at each cycle around it
void test_corner_trap_next_op(Env& e) {
  e.set_ctrl(0, 1, true, RM_RNE);
  for (int r = 0; r < kArchRegs; r++) e.push(0, load(unsigned(r), rvec(e, r == 2 || r == 4 ? PROF_BIG : PROF_NORMAL)));
  init_regs(e, 1, PROF_NORMAL);
  e.core[0].cfg.ack_delay_min = e.core[0].cfg.ack_delay_max = 2;
  e.drain();
  for (int kind = 0; kind < 2; kind++) {
    ScriptOp trap_op = fmaw_vv(0, 2, 4, 6);
    if (kind == 1) trap_op.op = make_op(28, 0, 0, 0, 0);
    // probe the trap latency from the write
    int64_t s = e.cycle + 3;
    e.push(0, at(trap_op, s));
    int64_t flush = wait_trap(e, 0, e.flush_cycles[0].size());
    e.drain();
    int64_t lag = flush - s;
    e.measure("%s trap: record %lld cycles after the write", kind ? "illegal" : "overflow", (long long)lag);
    for (int d = -4; d <= 5; d++) {
      PairOps p = bank_rule_pair(d + 4);
      e.push(1, fmaw_vv(p.acc, p.va, p.vb, p.acc));
      s = e.cycle + 3;
      int64_t trap_cycle = s + lag - 1;
      e.push(0, at(trap_op, s));
      e.push(0, at(load(12, rvec(e, PROF_NORMAL)), trap_cycle + d, true));
      e.push(0, at(store(12), trap_cycle + d + 1, true));
      size_t before = e.flush_cycles[0].size();
      e.drain();
      if (e.flush_cycles[0].size() == before)
        e.error("d %d: no trap", d);
      else if (e.flush_cycles[0].back() != trap_cycle + 1)
        e.measure("d %d: trap record at %+lld from the probe", d, (long long)(e.flush_cycles[0].back() - trap_cycle - 1));
      e.push(0, load(14, rvec(e, PROF_NORMAL)));
      e.push(0, store(14));
      e.drain();
    }
  }
  e.dump_regs(3);
  e.final_checks();
}

// 4: overflow traps rolled back while another context streams, with checks that need only the ports
void test_trap_rollback(Env& e) {
  e.set_ctrl(0, 1, true, RM_RNE);
  for (int r = 0; r < kArchRegs; r++) e.push(0, load(unsigned(r), rvec(e, r == 2 || r == 4 ? PROF_BIG : PROF_NORMAL)));
  init_regs(e, 1, PROF_NORMAL);
  e.drain();
  const int trials = 8;
  for (int trial = 0; trial < trials; trial++) {
    for (int k = 0; k < 4; k++) {
      PairOps p = bank_rule_pair(trial * 4 + k);
      e.push(1, fmaw_vv(p.acc, p.va, p.vb, p.acc));
      e.push(1, cvt_n(p.dst, p.acc));
    }

    // the younger ops accumulate into their own sources, so a write that escaped the rollback changes what the
    // replay computes
    e.core[0].cfg.replay = trial % 2 == 1;
    e.push(0, fmaw_vv(0, 2, 4, 6));
    e.push(0, fma_vv(16, 17, 18, 16));
    e.push(0, mov(12, 16));
    e.push(0, cvt_n(20, 16));
    e.push(0, fmaw_vv(22, 24, 25, 22));
    e.push(0, store(12));
    e.push(0, store(20));
    e.drain();
  }
  e.measure("traps %lld, retired ctx 0: %lld, ctx 1: %lld", (long long)e.traps[0], (long long)e.retired[0],
            (long long)e.retired[1]);
  if (e.traps[0] != trials) e.error("%lld traps in context 0, expected one per trial (%d)", (long long)e.traps[0], trials);
  if (e.traps[1] != 0) e.error("context 1 trapped with its traps disabled");
  e.core[0].cfg.replay = false;
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(3);
  e.final_checks();
}

// 4: a core that launches three ops after the trap and acknowledges at the earliest legal cycle
void test_corner_ack_after_three(Env& e) {
  e.set_ctrl(0, 1, true, RM_RNE);
  for (int r = 0; r < kArchRegs; r++) e.push(0, load(unsigned(r), rvec(e, r == 2 || r == 4 ? PROF_BIG : PROF_NORMAL)));
  e.core[0].cfg.see_delay = 3;
  e.drain();
  int64_t s = e.cycle + 3;
  e.push(0, at(fmaw_vv(0, 2, 4, 6), s));
  int64_t flush = wait_trap(e, 0, 0);
  e.drain();
  int64_t lag = flush - s;
  for (int trial = 0; trial < 4; trial++) {
    int64_t writes = e.core[0].trap_writes;
    s = e.cycle + 3;
    e.push(0, at(fmaw_vv(0, 2, 4, 6), s));
    e.push(0, at(trial % 2 ? load(8, rvec(e, PROF_NORMAL)) : mov(8, 9), s + lag));
    e.push(0, load(9, rvec(e, PROF_NORMAL)));
    e.push(0, store(9));
    e.push(0, load(10, rvec(e, PROF_NORMAL)));
    e.push(0, store(10));
    e.push(0, mov(11, 12));
    e.drain();
    int64_t launched = e.core[0].trap_writes - writes;
    e.measure("trial %d: ops written while the record was pending %lld", trial, (long long)launched);
    if (launched != 3) e.error("trial %d: the core launched %lld ops after the trap, expected 3", trial, (long long)launched);
  }
  e.dump_regs(1);
  e.final_checks();
}

// 4: illegal ops of each kind
void test_corner_illegal(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  init_regs(e, 2, PROF_NORMAL);
  e.drain();
  std::vector<jv::Op> bad;
  for (unsigned opc = 16; opc < 32; opc++) bad.push_back(make_op(opc, 2, 4, 6, 8));
  for (unsigned opc = 0; opc < 8; opc++) {
    bad.push_back(make_op(opc, 2, 4, 6, 8, 5));
    bad.push_back(make_op(opc, 2, 4, 6, 8, 6));
  }
  bad.push_back(make_op(OPC_FMAW_VV, 3, 4, 6, 8));
  bad.push_back(make_op(OPC_FMAW_VV, 2, 4, 6, 9));
  bad.push_back(make_op(OPC_FMAW_VF, 5, 4, 6, 8));
  bad.push_back(make_op(OPC_FMAW_VF, 2, 4, 6, 11));
  bad.push_back(make_op(OPC_CVT_N, 2, 5, 0, 0));
  bad.push_back(make_op(OPC_CVT_W, 7, 4, 0, 0));
  int index = 0;
  for (const jv::Op& op : bad) {
    int c = index % 2 ? 2 : 0;
    e.set_ctrl(c, 1, index % 3 == 0, RM_RNE);
    if (!op_illegal(op)) e.error("op %u is not illegal by the testbench's own rule", op.opcode);
    ScriptOp s;
    s.op = op;
    if (index % 4 == 1) e.push(c, fmaw_vv(12, 14, 15, 12));
    e.push(c, s);
    e.push(c, mov(20, 21));
    e.push(c, load(23, rvec(e, PROF_NORMAL)));
    e.push(c, store(22));
    e.drain();
    e.push(c, store(20));
    index++;
  }
  e.drain();
  e.measure("illegal traps ctx 0: %lld, ctx 2: %lld", (long long)e.traps[0], (long long)e.traps[2]);
  if (e.traps[0] + e.traps[2] != int64_t(bad.size()))
    e.error("%zu illegal ops gave %lld traps", bad.size(), (long long)(e.traps[0] + e.traps[2]));
  e.dump_regs(5);
  e.final_checks();
}

// 5: rename blocked while a core writes until the contract stops it
void test_contract_blocked(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  e.drain();
  for (int i = 0; i < 80; i++) e.push(0, fmaw_vv(0, 2, 3, 0));
  e.drain();
  int chain = e.contract_reached[0];
  e.measure("dependency chain: writes with afull high %d", chain);
  e.set_weights(1, 15, 15, 15);
  for (int c = 1; c < kCtx; c++) init_regs(e, c, PROF_NORMAL);
  e.drain();
  for (int c = 1; c < kCtx; c++)
    for (int i = 0; i < 150; i++) {
      PairOps p = bank_rule_pair(i);
      e.push(c, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    }
  e.run(40);
  for (int i = 0; i < 60; i++) {
    PairOps p = bank_rule_pair(i);
    e.push(0, fmaw_vv(p.acc, p.va, p.vb, p.acc));
  }
  e.drain();
  e.measure("hogging contexts: writes with afull high %d", e.contract_reached[0] - chain);
  if (chain == 0 || e.contract_reached[0] == chain) e.error("a phase never reached almost-full");
  e.dump_regs(1);
  e.final_checks();
}

// 5: a second core breaks the contract
void test_contract_break(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  init_regs(e, 1, PROF_NORMAL);
  e.drain();
  e.core[1].cfg.break_contract = true;
  e.contract_break_ok[1] = true;
  for (int i = 0; i < 40; i++) e.push(0, fmaw_vv(0, 2, 3, 0));
  for (int i = 0; i < 12; i++) e.push(1, fmaw_vv(0, 2, 3, 0));
  for (int i = 0; i < 24; i++) {
    e.push(1, load(unsigned(8 + i % 12), rvec(e, PROF_NORMAL)));
    if (i % 3 == 2) e.push(1, fmaw_vv(0, 2, 3, 0));
  }
  e.drain();
  e.core[1].cfg.break_contract = false;
  for (int r = 8; r < 20; r++) e.push(1, store(unsigned(r)));
  e.drain();
  e.measure("dropped ops ctx 1: %lld, contract assertion reports ctx 1: %d", (long long)e.dropped[1],
            e.contract_hits[1]);
  if (e.dropped[1] == 0) e.error("the contract-breaking core lost no op, so the case was not reached");
  if (e.contract_hits[1] == 0) e.error("the port assertion did not see the broken contract");
  e.dump_regs(3);
  e.final_checks();
}

// 6: rounding mode and trap enable changed between two ops of a backlogged context
void test_cfg_ctrl_change(Env& e) {
  for (int r = 0; r < kArchRegs; r++) e.push(0, load(unsigned(r), rvec(e, r >= 24 ? PROF_BIG : PROF_NORMAL)));
  e.drain();
  for (int trial = 0; trial < 8; trial++) {
    int offset = trial % 4 - 1;
    bool enable_trap = trial < 4;
    e.set_ctrl(0, 1, !enable_trap, RM_RNE);
    e.drain();
    for (int i = 0; i < 12; i++) e.push(0, fmaw_vv(0, 2, 3, 0));
    e.run(20);
    int64_t late = e.late_writes;
    int64_t s = e.cycle + 1;
    e.apb_write(ctx_reg(0, JV_REG_CTRL), 1u | (enable_trap ? JV_CTRL_TRAP_EN_MASK : 0) | (RM_RUP << JV_CTRL_RM_SHIFT));
    e.push(0, at(fmaw_vv(10, 4, 5, 6, RM_DYN), s + offset));
    e.push(0, at(fmaw_vv(12, 24, 25, 6, RM_DYN), s + offset + 1));
    e.push(0, at(fmaw_vv(14, 7, 8, 6, RM_DYN), s + offset + 2));
    e.push(0, at(fmaw_vv(16, 26, 27, 6, RM_DYN), s + offset + 3));
    size_t before = e.flush_cycles[0].size();
    e.drain();
    if (e.late_writes != late) e.error("trial %d: an op could not be written in its planned cycle", trial);
    e.measure("trial %d: apb write completes at %lld, ops written from %lld, trap %s", trial, (long long)(s + 1),
              (long long)(s + offset), e.flush_cycles[0].size() > before ? "taken" : "not taken");
  }
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
}

// 6: write-one-to-clear of FLAGS in the cycle of a retire
void test_cfg_flags_w1c(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  e.drain();
  int64_t s = e.cycle + 2;
  e.push(0, at(fmaw_vv(10, 2, 3, 4), s));
  size_t before = e.retire_cycles[0].size();
  e.run_until([&] { return e.retire_cycles[0].size() > before; }, 500, "a retire");
  int64_t lag = e.retire_cycles[0].back() - s;
  e.drain();
  e.measure("retire %lld cycles after the write", (long long)lag);
  int hits = 0;
  for (int k = -3; k <= 3; k++) {
    for (unsigned mask : {0x1fu, 0x01u, 0x1eu}) {
      e.apb_write_wait(ctx_reg(0, JV_REG_FLAGS), 0x1f);
      e.drain();
      e.apb_read_wait(ctx_reg(0, JV_REG_FLAGS));
      s = e.cycle + 3;
      e.push(0, at(fmaw_vv(10, 2, 3, 4), s));
      int64_t complete = s + lag + k;
      e.run_until([&] { return e.cycle == complete - 1; }, 500, "the clear's setup cycle");
      bool done = false;
      e.apb_write(ctx_reg(0, JV_REG_FLAGS), mask);
      e.apb_read(ctx_reg(0, JV_REG_FLAGS), [&](uint32_t, bool, int64_t) { done = true; });
      e.run_until([&] { return done; }, 100, "the flags read");
      if (contains(e.retire_cycles[0], complete)) hits++;
      e.drain();
      e.apb_read_wait(ctx_reg(0, JV_REG_FLAGS));
    }
  }
  e.measure("clears completing in a retire cycle: %d", hits);
  if (hits == 0) e.error("no clear completed in the cycle of a retire");
  e.dump_regs(1);
  e.final_checks();
}

// 6: reset values and access of every register
void test_cfg_regs(Env& e) {
  bool err = false;
  auto expect = [&](uint32_t addr, uint32_t want, const char* name) {
    bool slverr = false;
    uint32_t got = e.apb_read_wait(addr, &slverr);
    if (got != want || slverr) e.error("%s (%03x) = %08x slverr %d, expected %08x", name, addr, got, int(slverr), want);
  };
  expect(JV_REG_ID, JV_ID_RESET, "ID");
  expect(JV_REG_STATUS, JV_STATUS_RESET, "STATUS");
  static const struct {
    uint32_t offset;
    uint32_t reset;
    const char* name;
  } regs[] = {{JV_REG_CTRL, JV_CTRL_RESET, "CTRL"},
              {JV_REG_FLAGS, JV_FLAGS_RESET, "FLAGS"},
              {JV_REG_ERROR, JV_ERROR_RESET, "ERROR"},
              {JV_REG_TRAP_INFO, JV_TRAP_INFO_RESET, "TRAP_INFO"},
              {JV_REG_TRAP_COUNT, JV_COUNTER_RESET, "TRAP_COUNT"},
              {JV_REG_OPS_ACCEPTED, JV_COUNTER_RESET, "OPS_ACCEPTED"},
              {JV_REG_OPS_DISCARDED, JV_COUNTER_RESET, "OPS_DISCARDED"},
              {JV_REG_FMA_SLOTS, JV_COUNTER_RESET, "FMA_SLOTS"},
              {JV_REG_CVT_GROUPS, JV_COUNTER_RESET, "CVT_GROUPS"},
              {JV_REG_AFULL_CYCLES, JV_COUNTER_RESET, "AFULL_CYCLES"},
              {JV_REG_FMA_LOST, JV_COUNTER_RESET, "FMA_LOST"},
              {JV_REG_TURN_LIMIT, JV_TURN_LIMIT_RESET, "TURN_LIMIT"}};
  for (int c = 0; c < kCtx; c++)
    for (const auto& r : regs) expect(ctx_reg(c, r.offset), r.reset, r.name);

  // read-only registers ignore writes without an error
  e.apb_write_wait(JV_REG_ID, 0x12345678, 0xf, &err);
  e.apb_write_wait(JV_REG_STATUS, 0xffffffff, 0xf, &err);
  for (int c = 0; c < kCtx; c++)
    for (const auto& r : regs)
      if (r.offset >= JV_REG_TRAP_INFO && r.offset != JV_REG_TURN_LIMIT)
        e.apb_write_wait(ctx_reg(c, r.offset), 0xffffffff, 0xf, &err);
  expect(JV_REG_ID, JV_ID_RESET, "ID after write");
  for (int c = 0; c < kCtx; c++)
    for (const auto& r : regs)
      if (r.offset >= JV_REG_TRAP_INFO) expect(ctx_reg(c, r.offset), r.reset, r.name);

  // TURN_LIMIT keeps bits 9:0 under the byte strobes
  for (int c = 0; c < kCtx; c++) {
    uint32_t addr = ctx_reg(c, JV_REG_TURN_LIMIT);
    static const struct {
      uint32_t data;
      unsigned strb;
      uint32_t want;
    } limits[] = {{0xffffffff, 0xf, 0x3ff}, {0x00000000, 0x1, 0x300}, {0x00000000, 0x2, 0x000},
                  {0xffffffff, 0xc, 0x000}, {0x00000155, 0x3, 0x155}, {JV_TURN_LIMIT_RESET, 0xf, JV_TURN_LIMIT_RESET}};
    for (const auto& w : limits) {
      e.apb_write_wait(addr, w.data, w.strb, &err);
      if (err) e.error("TURN_LIMIT write reported pslverr");
      expect(addr, w.want, "TURN_LIMIT");
    }
  }

  // CTRL fields, byte strobes and the ignored values
  for (int c = 0; c < kCtx; c++) {
    uint32_t addr = ctx_reg(c, JV_REG_CTRL);
    static const struct {
      uint32_t data;
      unsigned strb;
    } writes[] = {{0xffffffff, 0xf}, {0x00000000, 0xf}, {0x00040105, 0x1}, {0x00040105, 0x2}, {0x00040105, 0x4},
                  {0x00050000, 0x4}, {0x00060000, 0x4}, {0x00070000, 0x4}, {0x0003010c, 0x8}, {0x0002000a, 0x7},
                  {0x00000100, 0x3}, {0x00010000, 0xf}, {0x00000001, 0xf}};
    for (const auto& w : writes) {
      e.apb_write_wait(addr, w.data, w.strb, &err);
      if (err) e.error("CTRL write reported pslverr");
      e.apb_read_wait(addr);
    }
  }

  // W1C registers honour the byte strobes
  for (int c = 0; c < kCtx; c++) {
    e.apb_write_wait(ctx_reg(c, JV_REG_FLAGS), 0x1f, 0xe);
    e.apb_read_wait(ctx_reg(c, JV_REG_FLAGS));
    e.apb_write_wait(ctx_reg(c, JV_REG_ERROR), 0x3, 0x0);
    e.apb_read_wait(ctx_reg(c, JV_REG_ERROR));
  }

  // unmapped and unaligned addresses
  static const uint32_t holes[] = {0x008, 0x00c, 0x0fc, 0x101, 0x102, 0x103, 0x12c, 0x130, 0x13c,
                                   0x16c, 0x1fc, 0x200, 0x400, 0x800, 0xffc, 0x005, 0x0ff};
  for (uint32_t a : holes) {
    e.apb_read_wait(a, &err);
    e.apb_write_wait(a, 0xffffffff, 0xf, &err);
  }
  for (int c = 0; c < kCtx; c++) e.apb_read_wait(ctx_reg(c, JV_REG_CTRL));
  e.push(0, load(1, rvec(e, PROF_NORMAL)));
  e.push(0, store(1));
  e.drain();
  e.final_checks();
}

// 7: lane utilization with one context streaming pairs
void run_utilization(Env& e, bool colliding) {
  init_regs(e, 0, PROF_NORMAL);
  e.drain();
  e.convert_strict = true;
  int64_t fma_before = e.fma_in_count;
  e.fma_in_first = -1;
  for (int i = 0; i < 1000; i++) {
    PairOps p = colliding ? colliding_pair(i) : bank_rule_pair(i);
    e.push(0, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    e.push(0, cvt_n(p.dst, p.acc));
  }
  for (int c = 0; c < kCtx; c++) e.rob_peak[c] = e.regs_peak[c] = 0;
  e.drain();
  int64_t busy = e.fma_in_count - fma_before;
  int64_t span = e.fma_in_last - e.fma_in_first + 1;
  double percent = 100.0 * double(busy) / double(span);
  e.measure("%s placement: FMA lanes busy %lld of %lld cycles = %.1f%%; peak reorder occupancy %d, peak registers held %d; convert latency worst %d",
            colliding ? "colliding" : "bank-rule", (long long)busy, (long long)span, percent, e.rob_peak[0],
            e.regs_peak[0], e.cvt_worst);
  if (!colliding && percent < 90.0) e.error("FMA lane utilization %.1f%% is below 90%%", percent);
  e.dump_regs(1);
  e.final_checks();
}

void test_target_utilization(Env& e) { run_utilization(e, false); }

// context 0 paces pairs with its converts into bank 0, and context 1 may stream the same
// pairs unpaced into bank 0 beside it
int64_t one_bank_run(Env& e, bool flood, int64_t* late) {
  e.reset(10);
  init_regs(e, 0, PROF_NORMAL);
  init_regs(e, 1, PROF_NORMAL);
  e.drain();
  e.convert_strict = false;
  size_t base = e.write_log[0].size();
  size_t rbase = e.retire_log[0].size();
  int64_t start = e.cycle + 10;
  for (int i = 0; i < 200; i++) {
    PairOps p = bank_rule_pair(i);
    p.dst = 24u + 4u * unsigned(i % 2);
    e.push(0, at(fmaw_vv(p.acc, p.va, p.vb, p.acc), start + 6 * i));
    e.push(0, at(cvt_n(p.dst, p.acc), start + 6 * i + 1));
  }
  if (flood)
    for (int i = 0; i < 400; i++) {
      PairOps p = bank_rule_pair(i + 3);
      p.dst = 24u + 4u * unsigned(i % 2);
      e.push(1, fmaw_vv(p.acc, p.va, p.vb, p.acc));
      e.push(1, cvt_n(p.dst, p.acc));
    }
  e.drain();
  int64_t worst = 0;
  for (size_t i = base, j = rbase; i < e.write_log[0].size() && j < e.retire_log[0].size(); i++, j++)
    worst = std::max(worst, e.retire_log[0][j].first - e.write_log[0][i].first);
  *late = e.cvt_worst;
  e.final_checks();
  return worst;
}

void test_convert_one_bank_two_contexts(Env& e) {
  int64_t late_idle = 0, late_flood = 0;
  int64_t idle = one_bank_run(e, false, &late_idle);
  int64_t flood = one_bank_run(e, true, &late_flood);
  e.measure("victim write to retire worst %lld alone, %lld beside the other stream, excess %+lld, bound +8; convert latency worst %lld / %lld",
            (long long)idle, (long long)flood, (long long)(flood - idle), (long long)late_idle, (long long)late_flood);
  if (flood - idle > 8) e.error("victim op latency excess %lld above 8", (long long)(flood - idle));
}

// bank-rule accumulators with every convert destination in bank 0 (v24, v28)
void test_utilization_convert_one_bank(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  e.drain();
  e.convert_strict = false;
  int64_t fma_before = e.fma_in_count;
  e.fma_in_first = -1;
  for (int i = 0; i < 1000; i++) {
    PairOps p = bank_rule_pair(i);
    p.dst = 24u + 4u * unsigned(i % 2);
    e.push(0, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    e.push(0, cvt_n(p.dst, p.acc));
  }
  for (int c = 0; c < kCtx; c++) e.rob_peak[c] = e.regs_peak[c] = 0;
  e.drain();
  int64_t busy = e.fma_in_count - fma_before;
  int64_t span = e.fma_in_last - e.fma_in_first + 1;
  double percent = 100.0 * double(busy) / double(span);
  e.measure("one-bank converts: FMA lanes busy %lld of %lld cycles = %.1f%%; peak reorder %d; convert latency worst %d",
            (long long)busy, (long long)span, percent, e.rob_peak[0], e.cvt_worst);
  if (percent < 90.0) e.error("FMA lane utilization %.1f%% is below 90%%", percent);
  if (e.cvt_worst > 2) e.error("convert selected %d cycles after its source's writeback, the bound is 2", e.cvt_worst);
  e.final_checks();
}

void test_target_utilization_collide(Env& e) { run_utilization(e, true); }

// the same stream with the overflow trap enabled, on normal data (no group marked) or on data whose every
// group carries the early overflow mark through its accumulator (exponent field 254) and stays finite
double utilization_stream(Env& e, bool marked) {
  Rng data(mix_hash(e.seed, 0x3a7c));
  for (int r = 0; r < kArchRegs; r++) {
    Vec512 v = gen_vec(data, PROF_NORMAL);
    if (marked && r < 16)
      for (int i = 0; i < 16; i++)
        v.w[i] = uint32_t(data.below(2)) << 31 | 254u << 23 | (0x100000 + data.below(0x500000));
    // products below 2^107 move the accumulators by a few units in the last place per op
    if (marked && r >= 16 && r < 24)
      for (int i = 0; i < 32; i++)
        v.set_bf16(i, uint16_t(data.below(2) << 15 | (172 + data.below(8)) << 7 | data.below(128)));
    e.push(0, load(unsigned(r), v));
  }
  e.drain();
  e.set_ctrl(0, 1, true, RM_RNE);
  e.convert_strict = true;
  int64_t fma_before = e.fma_in_count;
  e.fma_in_first = -1;
  for (int i = 0; i < 1000; i++) {
    PairOps p = bank_rule_pair(i);
    e.push(0, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    e.push(0, cvt_n(p.dst, p.acc));
  }
  e.drain();
  int64_t busy = e.fma_in_count - fma_before;
  int64_t span = e.fma_in_last - e.fma_in_first + 1;
  double percent = 100.0 * double(busy) / double(span);
  e.measure("%s data, overflow trap enabled: FMA lanes busy %lld of %lld cycles = %.1f%%; traps %lld",
            marked ? "marked" : "normal", (long long)busy, (long long)span, percent, (long long)e.traps[0]);
  if (e.traps[0]) e.error("%lld traps on data that never overflows", (long long)e.traps[0]);
  for (int r = 0; marked && r < 16; r++) {
    const jv::Reg& acc = e.model.reg(0, r);
    for (int i = 0; i < 16; i++)
      if (!((acc.known >> i) & 1) || ((acc.word[i] >> 23) & 0xff) != 254)
        e.error("accumulator v%d word %d left the exponent field 254, so later ops were not all marked", r, i);
  }
  if (busy != 2000) e.error("%lld FMA groups entered the lanes, expected 2000", (long long)busy);
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
  return percent;
}

void test_target_utilization_trap_enabled(Env& e) {
  double percent = utilization_stream(e, false);
  if (percent < 90.0) e.error("FMA lane utilization %.1f%% is below 90%%", percent);
}

// Alone and held by every group's mark, the context issues two conflict-free ops every eleven cycles
// (specification, Early overflow mark), four lane-busy cycles in eleven.
void test_target_utilization_marked(Env& e) {
  double percent = utilization_stream(e, true);
  double expected = 100.0 * 4.0 / 11.0;
  e.measure("specified for a context alone with every group marked: %.1f%%", expected);
  if (percent < expected) e.error("FMA lane utilization %.1f%% is below the specified %.1f%%", percent, expected);
  if (percent > expected + 1.0)
    e.error("FMA lane utilization %.1f%% is above the specified %.1f%%, so the marks held nothing", percent, expected);
}

// 7: share of FMA slots in sliding 1,024-cycle windows
void run_share(Env& e, const unsigned* weight) {
  e.set_weights(weight[0], weight[1], weight[2], weight[3]);
  for (int c = 0; c < kCtx; c++) init_regs(e, c, PROF_NORMAL);
  e.drain();
  unsigned total = weight[0] + weight[1] + weight[2] + weight[3];
  e.slot_events.clear();
  for (int c = 0; c < kCtx; c++) {
    int ops = int(4096 * weight[c] / total);
    for (int i = 0; i < ops; i++) {
      PairOps p = bank_rule_pair(i);
      e.push(c, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    }
  }
  e.drain();
  const int window = 1024;
  int64_t first = e.slot_events.empty() ? 0 : e.slot_events.front().first;
  int64_t end = INT64_MAX;
  for (int c = 0; c < kCtx; c++) end = std::min(end, e.last_fma_in[c] - 16);
  int64_t length = end - first;
  if (length < 3 * window) {
    e.error("backlogged period of %lld cycles is too short for the share windows", (long long)length);
    return;
  }
  std::vector<std::array<int, kCtx>> prefix(size_t(length + 1));
  std::array<int, kCtx> running{};
  size_t next = 0;
  for (int64_t t = 0; t <= length; t++) {
    prefix[size_t(t)] = running;
    while (next < e.slot_events.size() && e.slot_events[next].first == first + t) {
      running[size_t(e.slot_events[next].second)]++;
      next++;
    }
  }
  double low[kCtx], high[kCtx];
  for (int c = 0; c < kCtx; c++) low[c] = 100.0, high[c] = 0.0;
  int violations = 0;
  for (int64_t s = window; s + window <= length; s++) {
    int sum = 0;
    for (int c = 0; c < kCtx; c++) sum += prefix[size_t(s + window)][size_t(c)] - prefix[size_t(s)][size_t(c)];
    if (sum == 0) continue;
    for (int c = 0; c < kCtx; c++) {
      double share = 100.0 * (prefix[size_t(s + window)][size_t(c)] - prefix[size_t(s)][size_t(c)]) / sum;
      double target = 100.0 * weight[c] / total;
      low[c] = std::min(low[c], share);
      high[c] = std::max(high[c], share);
      if (share < target - 2.0 || share > target + 2.0) violations++;
    }
  }
  for (int c = 0; c < kCtx; c++)
    e.measure("ctx %d weight %u: share %.2f%% to %.2f%% (target %.2f%%)", c, weight[c], low[c], high[c],
              100.0 * weight[c] / total);
  if (violations) e.error("%d window shares outside the target plus or minus 2 points", violations);
  e.final_checks();
}

void test_target_share_equal(Env& e) {
  static const unsigned w[4] = {1, 1, 1, 1};
  run_share(e, w);
}

void test_target_share_4211(Env& e) {
  static const unsigned w[4] = {4, 2, 1, 1};
  run_share(e, w);
}

// 7: trap isolation, one run without and one with a trap in context 0

// context 1's chain: FMAW.VV v0:v1 = v18 x v19 + v0:v1, CVT.N v20 = v0:v1, FMAW.VV v2:v3 = v20 x v17 + v2:v3,
// CVT.N v18 = v2:v3, with every operand in its own bank
ScriptOp chain_op(int i) {
  switch (i % 4) {
    case 0:
      return fmaw_vv(0, 18, 19, 0);
    case 1:
      return cvt_n(20, 0);
    case 2:
      return fmaw_vv(2, 20, 17, 2);
    default:
      return cvt_n(18, 2);
  }
}

// multipliers below 1/8 keep the chain's accumulators within a few powers of two
Vec512 chain_data(Env& e, int r) {
  if (r != 17 && r != 19) return rvec(e, PROF_NORMAL);
  Vec512 v;
  for (int i = 0; i < 32; i++)
    v.set_bf16(i, uint16_t(e.rng.below(2) << 15 | (119 + e.rng.below(5)) << 7 | e.rng.below(128)));
  return v;
}

// op i of context 0's pairs: pair j is FMA.VV v(8+b+4a) = v9 x v11 + v(8+b+4a), then FMAW.VV v(4a+b) with va and vb
// in the other two banks, where b is 0 or 2 for even or odd j and a = (j / 2) mod 2. An overflowing FMAW.VV reads
// v26 and v27, so it must fall on a pair with b = 0 to keep the bank rule.
ScriptOp isolation_pair_op(int i, bool overflow, int gap) {
  unsigned j = unsigned(i / 2);
  unsigned b = 2 * (j % 2);
  unsigned a = (j / 2) % 2;
  if (i % 2 == 0) {
    ScriptOp op = fma_vv(8 + b + 4 * a, 9, 11, 8 + b + 4 * a);
    op.gap = gap;
    return op;
  }
  unsigned va = overflow ? 26 : b == 0 ? 18 : 16;
  return fmaw_vv(4 * a + b, va, va + 1, 4 * a + b);
}

// context 0's dependent chain: FMAW.VV v0:v1 = va x vb + v0:v1 with va and vb in bank 0, so group 0 reads three
// halves from one port and the op takes five read cycles; the overflowing op reads v24 and v28 instead of v4 and v8
ScriptOp dependent_op(bool overflow, int gap) {
  ScriptOp op = overflow ? fmaw_vv(0, 24, 28, 0) : fmaw_vv(0, 4, 8, 0);
  op.gap = gap;
  return op;
}

void isolation_run(Env& e, const IsolationCase& setup, bool trap, std::vector<int64_t>* ctx_cycles) {
  const unsigned* weight = setup.weight;
  bool backlogged = setup.backlogged;
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0x150));
  e.load_random_order = false;
  e.set_weights(weight[0], weight[1], weight[2], weight[3]);
  bool chain = setup.chain_ops > 0;
  for (int r = 0; r < kArchRegs; r++) {
    bool big = r == 26 || r == 27 || (setup.dependent_gap && (r == 24 || r == 28));
    e.push(0, load(unsigned(r), splat_bf16(big ? setup.overflow_bf16 : 0x3f90)));
  }
  if (chain) {
    // one context at a time, so that every load finds a free register in bank r mod 4
    e.drain();
    for (int r = 0; r < kArchRegs; r++) e.push(1, load(unsigned(r), chain_data(e, r)));
  } else {
    for (int c = 1; c < kCtx; c++) init_regs(e, c, PROF_NORMAL);
  }
  e.drain();
  for (int c = 0; chain && c < 2; c++)
    for (int r = 0; r < kArchRegs; r++)
      if ((e.committed_phys(c, r) & 3) != (r & 3))
        e.error("ctx %d: v%d loaded into p%d, outside bank %d", c, r, e.committed_phys(c, r), r & 3);
  for (int c = 0; c < kCtx; c++) e.spilled[c] = 0;
  e.set_ctrl(0, weight[0], trap, RM_RNE);
  e.core[0].cfg.replay = true;
  e.core[0].cfg.see_delay = 0;
  e.core[0].cfg.ack_delay_min = e.core[0].cfg.ack_delay_max = setup.ack_delay;
  if (setup.turn_limit >= 0) e.apb_write_wait(JV_CTX_REG(0, JV_REG_TURN_LIMIT), uint32_t(setup.turn_limit));
  e.run(20);
  // a limit written again while the kept turns run
  bool rewritten = false;
  if (setup.limit_rewrite >= 0) {
    e.on_drive = [&e, &setup, &rewritten] {
      if (!rewritten && !e.flush_cycles[0].empty() && e.cycle >= e.flush_cycles[0].back() + setup.limit_rewrite &&
          e.apb_idle()) {
        e.apb_write(JV_CTX_REG(0, JV_REG_TURN_LIMIT), uint32_t(setup.limit_rewritten));
        rewritten = true;
      }
    };
  }
  int64_t start = e.cycle + 5 + setup.phase;
  unsigned total = weight[0] + weight[1] + weight[2] + weight[3];
  int64_t chain_period = int64_t(5 * total / weight[3]) / 2;
  for (int i = 0; i < setup.stream_ops; i++) {
    PairOps p = bank_rule_pair(i);
    bool overflow = i == setup.trap_op;
    ScriptOp op = setup.pair_gap        ? isolation_pair_op(i, overflow, setup.pair_gap)
                  : setup.dependent_gap ? dependent_op(overflow, setup.dependent_gap)
                  : overflow            ? fmaw_vv(p.acc, 26, 27, p.acc)
                                        : fmaw_vv(p.acc, p.va, p.vb, p.acc);
    if (i == 0 && setup.together) op = at(op, start);
    e.push(0, op);
  }
  for (int i = 0; i < setup.chain_ops; i++) e.push(1, i == 0 ? at(chain_op(0), start) : chain_op(i));
  for (int c = 1; c < kCtx && !chain; c++) {
    int period = backlogged ? 0 : int(16 * total / (weight[c] * kCtx)) * 2;
    for (int i = 0; i < (backlogged ? 300 : 60); i++) {
      PairOps p = bank_rule_pair(i);
      ScriptOp op = fmaw_vv(p.acc, p.va, p.vb, p.acc);
      // context 3 runs a dependent chain, lightly loaded but sensitive to every grant
      if (!backlogged && c == 3 && setup.paced_chain) op = at(fmaw_vv(0, 16, 17, 0), start + i * chain_period);
      else if (!backlogged && c == 3) op = i == 0 ? at(fmaw_vv(0, 16, 17, 0), start) : fmaw_vv(0, 16, 17, 0);
      else if (!backlogged) op = at(op, start + int64_t(i) * period);
      else if (i == 0 && setup.phase) op = at(op, start);
      e.push(c, op);
    }
  }
  for (int c = 0; c < kCtx; c++) e.retire_cycles[c].clear();
  e.drain();
  e.on_drive = nullptr;
  if (trap && setup.limit_rewrite >= 0 && !rewritten) e.error("TURN_LIMIT was not written again after the flush");
  for (int c = 1; c < kCtx; c++) {
    ctx_cycles[c].clear();
    for (int64_t t : e.retire_cycles[c]) ctx_cycles[c].push_back(t - e.reset_end());
  }
  if (trap && e.flush_cycles[0].size() && e.ack_log[0].size() == 1) {
    int64_t delay = e.ack_log[0].back() - e.flush_cycles[0].back();
    if (delay != setup.ack_delay)
      e.error("context 0 acknowledged its trap %lld cycles after the record, expected %d", (long long)delay,
              setup.ack_delay);
  } else if (trap) {
    e.error("context 0 acknowledged %zu trap records, expected one", e.ack_log[0].size());
  }
  e.final_checks();
}

}  // namespace

IsolationShift tb::isolation_shift(Env& e, const IsolationCase& setup) {
  std::vector<int64_t> clean[kCtx], trapped[kCtx];
  IsolationShift shift;
  std::vector<std::pair<int64_t, int>> writes_clean[kCtx];
  isolation_run(e, setup, false, clean);
  int64_t clean_traps = e.traps[0];
  for (int c = 0; c < kCtx; c++) {
    shift.slots_clean[c] = e.fma_slots_read[c], shift.spilled_clean[c] = e.spilled[c];
    writes_clean[c] = e.cvt_write_log[c];
  }
  isolation_run(e, setup, true, trapped);
  for (int c = 0; c < kCtx; c++) shift.slots_trapped[c] = e.fma_slots_read[c], shift.spilled_trapped[c] = e.spilled[c];

  // convert writes of contexts 1 to 3 in select order, the same results in both runs
  for (int c = 1; c < kCtx; c++) {
    std::vector<std::pair<int64_t, int>> before = writes_clean[c], after = e.cvt_write_log[c];
    std::stable_sort(before.begin(), before.end());
    std::stable_sort(after.begin(), after.end());
    for (const auto& w : before) {
      shift.drained_next_clean[c] += w.second == 1;
      shift.drained_later_clean[c] += w.second > 1;
    }
    for (const auto& w : after) {
      shift.drained_next_trapped[c] += w.second == 1;
      shift.drained_later_trapped[c] += w.second > 1;
    }
    for (size_t i = 0; i < before.size() && i < after.size(); i++)
      shift.drain_changed[c] += before[i].second != after[i].second;
  }
  int64_t record = e.flush_cycles[0].empty() ? 0 : e.flush_cycles[0].back() - e.reset_end();
  if (clean_traps != 0 || e.traps[0] != 1)
    e.error("context 0 took %lld traps without and %lld with the trap enable, expected 0 and 1", (long long)clean_traps,
            (long long)e.traps[0]);
  for (int c = 1; c < kCtx; c++) {
    if (clean[c].size() != trapped[c].size()) {
      e.error("ctx %d retired %zu ops in one run and %zu in the other", c, clean[c].size(), trapped[c].size());
      continue;
    }
    for (size_t i = 0; i < clean[c].size(); i++) {
      int64_t delta = trapped[c][i] - clean[c][i];
      if (delta != 0 && shift.moved[c]++ == 0) {
        shift.first_moved[c] = int(i);
        shift.first_move[c] = delta;
        shift.first_move_at[c] = clean[c][i] - record;
      }
      if ((delta > 4 || delta < -4) && shift.beyond[c]++ == 0) {
        shift.first_beyond[c] = int(i);
        shift.first_beyond_move[c] = delta;
        shift.first_beyond_at[c] = clean[c][i] - record;
      }
      if (delta < shift.ctx_earliest[c]) shift.ctx_earliest[c] = delta, shift.earliest_at[c] = clean[c][i] - record;
      if (delta > shift.ctx_latest[c]) shift.ctx_latest[c] = delta, shift.latest_at[c] = clean[c][i] - record;
      shift.earliest = std::min(shift.earliest, delta);
      shift.latest = std::max(shift.latest, delta);
    }
  }
  return shift;
}

namespace {

void run_isolation(Env& e, const IsolationCase& setup) {
  const unsigned* w = setup.weight;
  IsolationShift shift = isolation_shift(e, setup);
  const char* load = setup.pair_gap        ? "context 1's chain beside context 0's FMA.VV/FMAW.VV pairs"
                     : setup.dependent_gap ? "context 1's chain beside context 0's dependent FMAW chain"
                     : setup.together      ? "context 1's chain started with context 0's FMAW stream"
                     : setup.chain_ops ? "context 1's chain beside context 0"
                     : setup.backlogged ? "all backlogged"
                                        : "contexts 1 to 3 below their share";
  e.measure("%s, weights %u:%u:%u:%u, acknowledge %d cycles after the record, trap at context 0's op %d, phase %d: "
            "commit cycle shift of contexts 1 to 3 from %lld to %+lld",
            load, w[0], w[1], w[2], w[3], setup.ack_delay, setup.trap_op, setup.phase, (long long)shift.earliest,
            (long long)shift.latest);
  for (int c = 1; c < kCtx; c++)
    e.measure("ctx %d: worst earlier %lld cycles (op committing %+lld cycles from the trap record without the trap), "
              "worst later %lld cycles (at %+lld)",
              c, (long long)-shift.ctx_earliest[c], (long long)shift.earliest_at[c], (long long)shift.ctx_latest[c],
              (long long)shift.latest_at[c]);
  for (int c = 1; c < kCtx; c++) {
    if (shift.moved[c])
      e.measure("ctx %d: %d commits moved, the first is commit %d, by %+lld cycles (at %+lld)", c, shift.moved[c],
                shift.first_moved[c], (long long)shift.first_move[c], (long long)shift.first_move_at[c]);
    if (shift.beyond[c])
      e.measure("ctx %d: %d commits moved by more than 4 cycles, the first is commit %d, by %+lld cycles (at %+lld)",
                c, shift.beyond[c], shift.first_beyond[c], (long long)shift.first_beyond_move[c],
                (long long)shift.first_beyond_at[c]);
  }
  for (int c = 0; c < kCtx; c++)
    e.measure("ctx %d: FMA_SLOTS %u without the trap and %u with it; results outside bank r mod 4 %lld and %lld", c,
              shift.slots_clean[c], shift.slots_trapped[c], (long long)shift.spilled_clean[c],
              (long long)shift.spilled_trapped[c]);
  for (int c = 1; c < kCtx && setup.chain_ops; c++)
    e.measure("ctx %d: convert result halves written one cycle after their direct write cycle %d and %d, two or more "
              "cycles after it %d and %d; %d written with another delay in the trap run",
              c, shift.drained_next_clean[c], shift.drained_next_trapped[c], shift.drained_later_clean[c],
              shift.drained_later_trapped[c], shift.drain_changed[c]);
  // the lane time the trap wastes with all four backlogged, the specification's (h + 11) x w0 / W
  if (setup.backlogged)
    e.measure("wasted time (h + 11) x w0 / W = %.1f cycles, %d in whole two-cycle turns",
              (setup.ack_delay + 11) * double(w[0]) / (w[0] + w[1] + w[2] + w[3]),
              2 * (((setup.ack_delay + 11) * int(w[0]) + 2 * int(w[0] + w[1] + w[2] + w[3]) - 1) /
                   (2 * int(w[0] + w[1] + w[2] + w[3]))));
  if (shift.latest > 4 || shift.earliest < -4)
    e.error("the trap in context 0 moved another context's commit by more than 4 cycles");
}

IsolationCase isolation_case(unsigned w0, unsigned w1, unsigned w2, unsigned w3, bool backlogged) {
  IsolationCase setup;
  const unsigned w[4] = {w0, w1, w2, w3};
  std::copy(w, w + kCtx, setup.weight);
  setup.backlogged = backlogged;
  return setup;
}

void test_target_trap_isolation_equal(Env& e) { run_isolation(e, isolation_case(1, 1, 1, 1, false)); }

void test_target_trap_isolation_4211(Env& e) { run_isolation(e, isolation_case(4, 2, 1, 1, false)); }

void test_target_trap_isolation_backlog_equal(Env& e) { run_isolation(e, isolation_case(1, 1, 1, 1, true)); }

void test_target_trap_isolation_backlog_4211(Env& e) { run_isolation(e, isolation_case(4, 2, 1, 1, true)); }

// context 0's load beside context 1's chain: its FMAW stream five cycles ahead of the chain or started with it,
// paced FMA.VV/FMAW.VV pairs, or a paced dependent FMAW chain
enum IsolationChain { kNoChain, kChainStreamAhead, kChainStreamTogether, kChainPairs, kChainDependent };

// the name gives the weights, the load of contexts 1 to 3 and the acknowledge delay; the seed picks the trapping
// op, the phase of contexts 1 to 3 and their data
struct IsolationScenario {
  const char* name;
  bool weighted;
  bool backlogged;
  int ack_delay;
  IsolationChain chain = kNoChain;
};

const IsolationScenario kIsolationScenarios[] = {
    {"trap_isolation_equal_below_ack2", false, false, 2},
    {"trap_isolation_equal_below_ack16", false, false, 16},
    {"trap_isolation_equal_below_ack64", false, false, 64},
    {"trap_isolation_4211_below_ack2", true, false, 2},
    {"trap_isolation_4211_below_ack16", true, false, 16},
    {"trap_isolation_4211_below_ack64", true, false, 64},
    {"trap_isolation_equal_backlog_ack2", false, true, 2},
    {"trap_isolation_equal_backlog_ack16", false, true, 16},
    {"trap_isolation_equal_backlog_ack64", false, true, 64},
    {"trap_isolation_4211_backlog_ack2", true, true, 2},
    {"trap_isolation_4211_backlog_ack16", true, true, 16},
    {"trap_isolation_4211_backlog_ack64", true, true, 64},
    {"trap_isolation_equal_chain_ack0", false, false, 0, kChainStreamAhead},
    {"trap_isolation_equal_chain_ack16", false, false, 16, kChainStreamAhead},
    {"trap_isolation_equal_chain_ack64", false, false, 64, kChainStreamAhead},
    {"trap_isolation_equal_chain_ack140", false, false, 140, kChainStreamAhead},
    {"trap_isolation_4211_chain_ack0", true, false, 0, kChainStreamAhead},
    {"trap_isolation_4211_chain_ack16", true, false, 16, kChainStreamAhead},
    {"trap_isolation_4211_chain_ack64", true, false, 64, kChainStreamAhead},
    {"trap_isolation_4211_chain_ack140", true, false, 140, kChainStreamAhead},
    {"trap_isolation_equal_stream_ack0", false, false, 0, kChainStreamTogether},
    {"trap_isolation_equal_stream_ack16", false, false, 16, kChainStreamTogether},
    {"trap_isolation_equal_stream_ack64", false, false, 64, kChainStreamTogether},
    {"trap_isolation_equal_stream_ack140", false, false, 140, kChainStreamTogether},
    {"trap_isolation_4211_stream_ack0", true, false, 0, kChainStreamTogether},
    {"trap_isolation_4211_stream_ack16", true, false, 16, kChainStreamTogether},
    {"trap_isolation_4211_stream_ack64", true, false, 64, kChainStreamTogether},
    {"trap_isolation_4211_stream_ack140", true, false, 140, kChainStreamTogether},
    {"trap_isolation_equal_pairs_ack200", false, false, 200, kChainPairs},
    {"trap_isolation_equal_pairs_ack240", false, false, 240, kChainPairs},
    {"trap_isolation_4211_pairs_ack200", true, false, 200, kChainPairs},
    {"trap_isolation_4211_pairs_ack240", true, false, 240, kChainPairs},
    {"trap_isolation_equal_dependent_ack16", false, false, 16, kChainDependent},
    {"trap_isolation_4211_dependent_ack16", true, false, 16, kChainDependent},
};

void test_trap_isolation_scenario(Env& e) {
  for (const auto& s : kIsolationScenarios) {
    if (e.name != s.name) continue;
    IsolationCase setup =
        s.weighted ? isolation_case(4, 2, 1, 1, s.backlogged) : isolation_case(1, 1, 1, 1, s.backlogged);
    setup.ack_delay = s.ack_delay;
    if (s.chain != kNoChain) {
      // context 0's op 100, or op 101 of its pairs, overflows on bf16 0x7F00 in va and vb
      setup.stream_ops = 400;
      setup.overflow_bf16 = 0x7f00;
      setup.chain_ops = 120;
      setup.together = s.chain != kChainStreamAhead;
      if (s.chain == kChainPairs) {
        setup.stream_ops = 240;
        setup.trap_op = 101;
        setup.pair_gap = 7;
      }
      if (s.chain == kChainDependent) {
        // a write every 14 cycles keeps pace with the chain, so no bank runs out; at 13 the queue grows and
        // context 0's results spill
        setup.stream_ops = 60;
        setup.trap_op = 30;
        setup.dependent_gap = 14;
      }
    } else {
      setup.trap_op = 60 + int(mix_hash(e.seed, 0x7a9) % 81);
      setup.phase = int(mix_hash(e.seed, 0x9a5e) % 16);
      setup.paced_chain = true;
    }
    run_isolation(e, setup);
    return;
  }
  e.error("no isolation scenario is named %s", e.name.c_str());
}

// TURN_LIMIT of the trapping context with a 64-cycle acknowledge, all four backlogged at 1:1:1:1: the others' commits
// between the flush and the handler's return against a run at the reset limit. Kept turns take a quarter of the slot
// at equal weights, so with the turns ended early the others commit about a quarter of the remaining cycles over two
// cycles per op more; with a limit above h + 3 nothing changes. The scheduler checker asserts the limit itself.
int commits_after_flush(Env& e, const IsolationCase& setup, std::vector<int64_t>* cycles) {
  isolation_run(e, setup, true, cycles);
  if (e.flush_cycles[0].empty()) return 0;
  int64_t from = e.flush_cycles[0].back() - e.reset_end();
  int64_t to = from + setup.ack_delay + 24;
  int count = 0;
  for (int c = 1; c < kCtx; c++)
    for (int64_t t : cycles[c]) count += t > from && t <= to;
  return count;
}

void test_turn_limit(Env& e) {
  IsolationCase reference = isolation_case(1, 1, 1, 1, true);
  reference.ack_delay = 64;
  reference.trap_op = 60 + int(mix_hash(e.seed, 0x7a9) % 81);
  IsolationCase setup = reference;
  int more_min = 0, more_max = 0;
  switch (e.seed % 4) {
    case 1:
      setup.turn_limit = 0;
      more_min = 4, more_max = 16;
      break;
    case 2:
      setup.turn_limit = 1023;
      break;
    case 3:
      setup.turn_limit = 256;
      setup.limit_rewrite = 6;
      setup.limit_rewritten = 4;
      more_min = 3, more_max = 16;
      break;
    default:
      setup.turn_limit = 32;
      more_min = 2, more_max = 12;
      break;
  }
  std::vector<int64_t> base[kCtx], trial[kCtx];
  int reference_count = commits_after_flush(e, reference, base);
  int count = commits_after_flush(e, setup, trial);
  int more = count - reference_count;
  e.measure("TURN_LIMIT %d%s, acknowledge 64 cycles after the record: contexts 1 to 3 commit %d ops in the 88 "
            "cycles after the flush, %+d against the reset limit (expected %+d to %+d)",
            setup.turn_limit, setup.limit_rewrite >= 0 ? " then 4 from 6 cycles after the flush" : "", count, more,
            more_min, more_max);
  if (more < more_min || more > more_max)
    e.error("the others committed %+d ops against the reset limit, expected %+d to %+d", more, more_min, more_max);
}

// 7: trap latency of the trapping context's overflowing FMAW, each time alone in its reorder buffer, while the
// other three are backlogged
void trap_latency_run(Env& e, const unsigned* w, int trapping, bool conflicts, Rng* spacing) {
  e.set_weights(w[0], w[1], w[2], w[3]);
  e.set_ctrl(trapping, w[trapping], true, RM_RNE);
  for (int c = 0; c < kCtx; c++)
    if (c != trapping) init_regs(e, c, PROF_NORMAL);
  for (int r = 0; r < kArchRegs; r++)
    e.push(trapping, load(unsigned(r), rvec(e, r == 2 || r == 4 || r == 5 ? PROF_BIG : PROF_NORMAL)));
  e.drain();
  for (int c = 0; c < kCtx; c++) {
    if (c == trapping) continue;
    for (int i = 0; i < 400; i++) {
      PairOps p = conflicts ? colliding_pair(i) : bank_rule_pair(i);
      e.push(c, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    }
  }
  e.run(100);
  e.trap_latency_worst = -1;
  int worst = -1;
  for (int trial = 0; trial < 8; trial++) {
    size_t before = e.flush_cycles[trapping].size();
    size_t disps = e.disp_log[trapping].size();
    if (e.rob_count(trapping) != 0 || e.trap_valid(trapping))
      e.error("trial %d: ctx %d is not empty before its op", trial, trapping);
    // vb (v2) shares bank 2 with the accumulator v6, so group 0 needs a second read cycle
    e.push(trapping, conflicts ? fmaw_vv(0, 4, 2, 6) : fmaw_vv(0, 2, 5, 6));
    wait_trap(e, trapping, before);
    // the entry is the oldest from the cycle after its rename
    if (e.flush_cycles[trapping].size() > before && e.disp_log[trapping].size() > disps) {
      int latency = int(e.flush_cycles[trapping].back() - (e.disp_log[trapping][disps].first + 1));
      worst = std::max(worst, latency);
      if (latency > 20)
        e.error("trial %d: ctx %d's trap record %d cycles after its entry became oldest, the bound is 20", trial,
                trapping, latency);
    } else {
      e.error("trial %d: no trap of ctx %d", trial, trapping);
    }
    e.run(7 + trial * 3 + (spacing ? int(spacing->below(8)) : 0));
  }
  e.measure("weights %u:%u:%u:%u%s: trap latency worst %d cycles", w[0], w[1], w[2], w[3],
            conflicts ? " with bank conflicts" : "", e.trap_latency_worst);
  if (spacing)
    e.measure("ctx %d (weight %u) trapping%s: oldest to trap record worst %d cycles over 8 traps, bound 20", trapping,
              w[trapping], conflicts ? " with one bank conflict per op, others streaming conflicting pairs" : "",
              worst);
  e.drain();
}

void test_target_trap_latency(Env& e) {
  static const unsigned sets[2][4] = {{4, 2, 1, 1}, {1, 1, 1, 1}};
  for (int run = 0; run < 4; run++) trap_latency_run(e, sets[run % 2], 3, run >= 2, nullptr);
  if (e.trap_latency_count == 0) e.error("no trap latency was measured");
  e.final_checks();
}

// the seed picks the data and the spacing of the traps
struct LatencyScenario {
  const char* name;
  bool weighted;
  int trapping;
  bool conflicts;
};

const LatencyScenario kLatencyScenarios[] = {
    {"trap_latency_equal", false, 3, false},
    {"trap_latency_equal_conflict", false, 3, true},
    {"trap_latency_4211", true, 3, false},
    {"trap_latency_4211_conflict_w4", true, 0, true},
    {"trap_latency_4211_conflict_w2", true, 1, true},
};

void test_trap_latency_scenario(Env& e) {
  static const unsigned equal[4] = {1, 1, 1, 1};
  static const unsigned weighted[4] = {4, 2, 1, 1};
  for (const auto& s : kLatencyScenarios) {
    if (e.name != s.name) continue;
    Rng spacing(mix_hash(e.seed, 0x5ace));
    trap_latency_run(e, s.weighted ? weighted : equal, s.trapping, s.conflicts, &spacing);
    if (e.trap_latency_count == 0) e.error("no trap latency was measured");
    e.set_ctrl(s.trapping, s.weighted ? weighted[s.trapping] : 1, false, RM_RNE);
    e.dump_regs();
    e.final_checks();
    return;
  }
  e.error("no trap-latency scenario is named %s", e.name.c_str());
}

const bool kScenariosRegistered = [] {
  for (const auto& s : kIsolationScenarios)
    registered_tests().push_back({s.name, test_trap_isolation_scenario, nullptr});
  for (const auto& s : kLatencyScenarios) registered_tests().push_back({s.name, test_trap_latency_scenario, nullptr});
  return true;
}();

// 8: reset in mid-traffic, and an access on every port in the first cycle after it
void first_cycle_accesses(Env& e, Rng& r) {
  for (int c = 0; c < kCtx; c++) {
    e.push(c, load(unsigned(1 + c), gen_vec(r, PROF_NORMAL)));
    e.push(c, store(unsigned(1 + c)));
    e.manual_ack(c);
  }
  int64_t first = e.cycle;
  e.run(1);
  for (int c = 0; c < kCtx; c++)
    if (e.core[c].last_write != first) e.error("ctx %d: no op could be written in the first cycle after reset", c);
  e.drain();
}

void traffic(Env& e, Rng& r, int ops) {
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < ops; i++) e.push(c, random_op(r, kMixGeneral, false));
}

void test_reset_mid_traffic(Env& e) {
  Rng r(mix_hash(e.seed, 0x4e5e7));
  e.load_gap_prob = 0.2;
  e.store_ready_prob = 0.5;
  e.apb_start_in_reset = true;
  for (int phase = 0; phase < 3; phase++) {
    for (int c = 0; c < kCtx; c++) init_regs(e, c, PROF_NORMAL);
    traffic(e, r, 60);
    const char* what = phase == 0 ? "a load beat owed" : phase == 1 ? "a store packet cut" : "a trap pending";
    if (phase == 2) {
      e.core[2].cfg.manual_ack = true;
      ScriptOp bad;
      bad.op = make_op(29, 0, 0, 0, 0);
      e.push(2, bad);
    }
    bool hit = e.run_until(
        [&] {
          if (phase == 0) {
            for (int c = 0; c < kCtx; c++)
              if (e.beats_owed(c) % 2 == 1 && e.beats_owed(c) > 2) return true;
            return false;
          }
          if (phase == 1) return e.store_mid_packet();
          return e.trap_valid(2);
        },
        20000, what);
    e.measure("phase %d: reset with %s at cycle %lld", phase, what, (long long)e.cycle);
    if (!hit) return;
    e.apb_read(JV_REG_ID, [&e](uint32_t, bool, int64_t when) {
      if (when != e.reset_end()) e.error("the apb access set up in reset completed %lld cycles late", (long long)(when - e.reset_end()));
    });
    e.reset(3 + phase);
    e.core[2].cfg.manual_ack = false;
    first_cycle_accesses(e, r);
  }
  // a trap after the ignored acknowledges still works
  e.set_ctrl(2, 1, false, RM_RNE);
  ScriptOp bad;
  bad.op = make_op(30, 0, 0, 0, 0);
  e.push(2, bad);
  e.push(2, store(3));
  e.drain();
  if (e.traps[2] != 1) e.error("the illegal op after reset gave %lld traps", (long long)e.traps[2]);
  e.dump_regs();
  e.final_checks();
}


// load faults and TLAST on the wrong beat
void test_load_errors(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  init_regs(e, 1, PROF_NORMAL);
  e.drain();
  static const uint16_t faults[6][2] = {{0x0008, 0x0001}, {0x0000, 0x0020}, {0x8000, 0x0000},
                                        {0x0000, 0x8000}, {0xffff, 0xffff}, {0x0100, 0x0000}};
  for (int i = 0; i < 6; i++) {
    int c = i % 2;
    ScriptOp l = load(unsigned(4 + i), rvec(e, PROF_NORMAL));
    l.fault[0] = faults[i][0];
    l.fault[1] = faults[i][1];
    if (i >= 3) e.push(c, fmaw_vv(12, 14, 15, 12));
    e.push(c, l);
    e.push(c, store(unsigned(4 + i)));
    e.push(c, load(20, rvec(e, PROF_NORMAL)));
    e.drain();
  }
  if (e.traps[0] + e.traps[1] != 6) e.error("six faulting loads gave %lld traps", (long long)(e.traps[0] + e.traps[1]));
  for (int i = 0; i < 4; i++) {
    ScriptOp l = load(unsigned(24 + i), rvec(e, PROF_NORMAL));
    l.wrong_last = true;
    e.push(2, l);
    e.push(2, store(unsigned(24 + i)));
    e.push(3, load(unsigned(24 + i), rvec(e, PROF_NORMAL)));
  }
  e.drain();
  e.run(20);
  uint32_t error2 = e.apb_read_wait(ctx_reg(2, JV_REG_ERROR));
  uint32_t error3 = e.apb_read_wait(ctx_reg(3, JV_REG_ERROR));
  if (error2 != JV_ERROR_LDPROTO || error3 != 0)
    e.error("ERROR after wrong TLAST: ctx 2 %08x ctx 3 %08x, expected %08x and 0", error2, error3, JV_ERROR_LDPROTO);
  e.apb_write_wait(ctx_reg(2, JV_REG_ERROR), JV_ERROR_LDPROTO);
  e.apb_read_wait(ctx_reg(2, JV_REG_ERROR));
  e.dump_regs();
  e.final_checks();
}

// one context's load stalled 300 cycles under equal weights, then every window after release
void test_share_load_stall(Env& e) {
  for (int c = 0; c < kCtx; c++) init_regs(e, c, PROF_NORMAL);
  e.drain();
  e.slot_events.clear();
  int64_t release = e.cycle + 300;
  ScriptOp stalled = load(30, rvec(e, PROF_NORMAL));
  stalled.beat_at = release;
  e.push(0, stalled);
  for (int i = 0; i < 1100; i++) {
    PairOps p = bank_rule_pair(i);
    e.push(0, fmaw_vv(p.acc, 30, p.vb, p.acc));
  }
  for (int c = 1; c < kCtx; c++)
    for (int i = 0; i < 1250; i++) {
      PairOps p = bank_rule_pair(i);
      e.push(c, fmaw_vv(p.acc, p.va, p.vb, p.acc));
    }
  e.hang_cycles = 100000;
  e.drain();
  int64_t first = -1;
  for (auto& s : e.slot_events)
    if (s.second == 0) {
      first = s.first;
      break;
    }
  int64_t end = INT64_MAX;
  for (int c = 0; c < kCtx; c++) end = std::min(end, e.last_fma_in[c] - 16);
  const int window = 1024;
  double low = 100.0, high = 0.0;
  int windows = 0;
  for (int64_t s = first; s + window <= end; s += 8) {
    int counts[kCtx] = {}, sum = 0;
    for (auto& ev : e.slot_events)
      if (ev.first >= s && ev.first < s + window) counts[ev.second]++, sum++;
    if (!sum) continue;
    windows++;
    for (int c = 0; c < kCtx; c++) {
      double share = 100.0 * counts[c] / sum;
      low = std::min(low, share);
      high = std::max(high, share);
    }
  }
  e.measure("load released at %lld, first slot of context 0 at %lld; %d windows after it: shares %.2f%% to %.2f%%",
            (long long)release, (long long)first, windows, low, high);
  if (windows == 0) e.error("no share window after the release");
  if (low < 23.0 || high > 27.0) e.error("a window after the release is outside 25%% plus or minus 2 points");
  e.final_checks();
}

// a stream of moves into one bank must not starve another context's load writes
void test_load_write_starvation(Env& e) {
  init_regs(e, 0, PROF_NORMAL);
  init_regs(e, 1, PROF_NORMAL);
  e.drain();
  for (int i = 0; i < 400; i++) e.push(0, mov(unsigned(4 * (i % 8)), unsigned(4 * ((i + 3) % 8) + 1)));
  e.run(40);
  int64_t loads_done = e.ld_done_count[1];
  for (int i = 0; i < 16; i++) e.push(1, load(unsigned(4 * (i % 8)), rvec(e, PROF_NORMAL)));
  e.run_until([&] { return e.ld_done_count[1] >= loads_done + 32; }, 2000, "the loads under the move stream");
  bool during = !e.core[0].script.empty();
  e.measure("16 loads written %s the move stream ended; load beat to register write worst %d cycles",
            during ? "before" : "after", e.load_latency_worst);
  if (!during) e.error("the loads finished only after the move stream, so their writes were starved");
  e.drain();
  e.dump_regs(3);
  e.final_checks();
}

const TestEntry kTests[] = {
    {"smoke", test_smoke},
    {"fmaw_chain", test_fmaw_chain},
    {"random_mix", test_random_mix},
    {"corner_group1_overflow", test_corner_group1_overflow},
    {"corner_product_overflow", test_corner_product_overflow},
    {"corner_bf16_boundary", test_corner_bf16_boundary},
    {"corner_two_traps", test_corner_two_traps},
    {"corner_rollback_empty", test_corner_rollback_empty},
    {"corner_trap_next_op", test_corner_trap_next_op},
    {"trap_rollback", test_trap_rollback},
    {"corner_ack_after_three", test_corner_ack_after_three},
    {"corner_illegal", test_corner_illegal},
    {"contract_blocked", test_contract_blocked},
    {"contract_break", test_contract_break, "+jv_contract_off=2"},
    {"cfg_ctrl_change", test_cfg_ctrl_change},
    {"cfg_flags_w1c", test_cfg_flags_w1c},
    {"cfg_regs", test_cfg_regs},
    {"target_utilization", test_target_utilization},
    {"target_utilization_collide", test_target_utilization_collide},
    {"target_utilization_trap_enabled", test_target_utilization_trap_enabled},
    {"target_utilization_marked", test_target_utilization_marked},
    {"target_share_equal", test_target_share_equal},
    {"target_share_4211", test_target_share_4211},
    {"target_trap_isolation_equal", test_target_trap_isolation_equal},
    {"target_trap_isolation_4211", test_target_trap_isolation_4211},
    {"target_trap_isolation_backlog_equal", test_target_trap_isolation_backlog_equal},
    {"target_trap_isolation_backlog_4211", test_target_trap_isolation_backlog_4211},
    {"turn_limit", test_turn_limit},
    {"target_trap_latency", test_target_trap_latency},
    {"reset_mid_traffic", test_reset_mid_traffic},
    {"utilization_convert_one_bank", test_utilization_convert_one_bank},
    {"convert_one_bank_two_contexts", test_convert_one_bank_two_contexts},
    {"load_errors", test_load_errors},
    {"share_load_stall", test_share_load_stall},
    {"load_write_starvation", test_load_write_starvation},
};

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strcmp(argv[i], "--list")) {
      for (const auto& t : kTests) printf("%s\n", t.name);
      for (const auto& t : tb::registered_tests()) printf("%s\n", t.name);
      return 0;
    }
  }
  const TestEntry* test = nullptr;
  for (const auto& t : kTests)
    if (name == t.name) test = &t;
  for (const auto& t : tb::registered_tests())
    if (name == t.name) test = &t;
  if (!test) {
    printf("RESULT %s %llu FAIL unknown test\n", name.c_str(), (unsigned long long)seed);
    return 2;
  }

  std::vector<const char*> args(argv, argv + argc);
  if (test->plusarg) args.push_back(test->plusarg);
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(int(seed & 0x7fffffff) | 1);
  context->commandArgs(int(args.size()), args.data());
  context->fatalOnError(false);
  context->errorLimit(1000000);
  auto top = std::make_unique<Vjv_top>(context.get(), "top");
  Env env(context.get(), top.get(), name, seed);
  try {
    env.reset(10);
#if VM_COVERAGE
    // toggle runs count from the end of the first reset, so a random power-up value is not a toggle
    if (*context->commandArgsPlusMatch("jv_cov_from_reset")) context->coveragep()->zero();
#endif
    test->run(env);
  } catch (const Abort&) {
  }
  top->final();
  bool pass = env.errors == 0;
  printf("RESULT %s %llu %s errors %d cycles %lld\n", name.c_str(), (unsigned long long)seed, pass ? "PASS" : "FAIL",
         env.errors, (long long)env.cycle);
  return pass ? 0 : 1;
}
