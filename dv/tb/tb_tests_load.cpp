#include <algorithm>
#include <cstdio>
#include <vector>

#include "jv_regs.h"
#include "tb_env.h"

using namespace tb;

namespace {

ScriptOp planned(ScriptOp s, int64_t cycle, int64_t beats = -1) {
  s.at = cycle;
  s.beat_at = beats;
  return s;
}

enum TrapKind { TRAP_OVERFLOW, TRAP_LOAD_FAULT };

// context 0 traps while its younger loads' beats are in the memory path; context 1 streams loads that an FMAW.VF
// chains on, with a CVT.N now and then
struct LoadTrapCase {
  TrapKind kind;
  int young;  // first beat of context 0's younger loads, from the stream start
  int phase;  // extra cycles before context 1's stream
};

struct LoadTrapRun {
  std::vector<std::pair<int64_t, int64_t>> beats;  // context 1: accepted, written, from the stream start
  int64_t flush = -1;                              // from the stream start
  int queued = 0;                                  // context 0 beats accepted and not yet written at the flush
  int64_t traps = 0;
};

const int kStreamLoads = 40;
const int kYoungLoads = 6;

// load writes go to bank 2 for context 1 and bank 3 for context 0, and nothing else writes those banks while
// the loads run, so no load write waits for a write slot and the two contexts meet only in the memory path.
void load_trap_run(Env& e, const LoadTrapCase& k, bool trap, LoadTrapRun* out) {
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0x10ad7));
  e.load_random_order = false;
  Rng data(mix_hash(e.seed, 0xda7a));
  for (int r = 0; r < kArchRegs; r++) {
    Vec512 v = gen_vec(data, PROF_NORMAL);
    if (r == 7 || r == 11) v = splat_f32(0x7e800000);
    if (r == 15) v = splat_f32(0x3f800000);
    e.push(0, load(unsigned(r), v));
  }
  for (int r = 0; r < kArchRegs; r++) e.push(1, load(unsigned(r), gen_vec(data, PROF_NORMAL)));
  e.drain();
  e.set_ctrl(0, 1, trap && k.kind == TRAP_OVERFLOW, RM_RNE);
  e.run(20);

  int64_t start = e.cycle + 4;
  int64_t late = e.late_writes;
  int64_t first_young = start + k.young;
  // the trapping op waits for a load whose beats come at 40, so the younger loads are renamed long before the trap
  if (k.kind == TRAP_OVERFLOW) {
    e.push(0, planned(load(15, splat_f32(0x3f800000)), start + 20, start + 40));
    // v13 = v7 x v11 + v15 in fp32, 2^252 before rounding
    e.push(0, planned(fma_vv(13, 7, 11, 15), start + 21));
  } else {
    ScriptOp faulting = planned(load(3, gen_vec(data, PROF_NORMAL)), start + 20, start + 40);
    if (trap) faulting.fault[1] = 0x0010;
    e.push(0, faulting);
  }
  for (int i = 0; i < kYoungLoads; i++) {
    unsigned vd = 19u + 4u * unsigned(i % 4);
    e.push(0, planned(load(vd, gen_vec(data, PROF_NORMAL)), start + 22 + i, first_young + 2 * i));
  }

  int64_t base = start + k.phase;
  for (int i = 0; i < kStreamLoads; i++) {
    int64_t t = base + 8 * int64_t(i);
    unsigned va = 18u + 4u * unsigned(i % 4);
    unsigned acc = i % 2 ? 4u : 0u;
    e.push(1, planned(load(va, gen_vec(data, PROF_NORMAL)), t, t + 4));
    e.push(1, planned(fmaw_vf(acc, va, gen_bf16(data, PROF_NORMAL), acc), t + 1));
    if (i % 4 == 3) e.push(1, planned(cvt_n(8u + 4u * unsigned(i % 8 / 4), acc), t + 2));
  }

  size_t flushes = e.flush_cycles[0].size();
  e.drain();
  out->traps = e.traps[0];
  if (e.flush_cycles[0].size() > flushes) {
    out->flush = e.flush_cycles[0].back() - start;
    out->queued = e.beats_queued_at_flush[0];
  }
  out->beats.clear();
  for (const auto& b : e.load_beat_log[1])
    if (b.first >= start) out->beats.push_back({b.first - start, b.second - start});
  if (e.late_writes != late)
    e.error("%lld ops could not be written in their planned cycle", (long long)(e.late_writes - late));
  e.dump_regs(3);
  e.final_checks();
}

void test_trap_load_latency(Env& e) {
  int phase = int(mix_hash(e.seed, 0x9ba5e) % 8);
  int queued_best = 0;
  int differing = 0;
  for (TrapKind kind : {TRAP_OVERFLOW, TRAP_LOAD_FAULT}) {
    const char* what = kind == TRAP_OVERFLOW ? "overflow" : "load fault";

    // the flush cycle with the younger loads' beats out of the way
    LoadTrapRun probe;
    load_trap_run(e, {kind, 120, phase}, true, &probe);
    if (probe.flush < 0) {
      e.error("%s: the probe run took no trap", what);
      continue;
    }
    for (int offset = -10; offset <= 2; offset++) {
      LoadTrapCase k{kind, int(probe.flush) + offset, phase};
      LoadTrapRun clean, trapped;
      load_trap_run(e, k, false, &clean);
      load_trap_run(e, k, true, &trapped);
      if (clean.traps != 0 || trapped.traps != 1) {
        e.error("%s, offset %d: %lld traps without and %lld with the trap, expected 0 and 1", what, offset,
                (long long)clean.traps, (long long)trapped.traps);
        continue;
      }
      queued_best = std::max(queued_best, trapped.queued);
      if (clean.beats.size() != trapped.beats.size() || clean.beats.empty()) {
        e.error("%s, offset %d: context 1 wrote %zu beats without the trap and %zu with it", what, offset,
                clean.beats.size(), trapped.beats.size());
        continue;
      }
      int64_t earlier = 0, later = 0;
      int accept_moved = 0, changed = 0;
      size_t first = clean.beats.size();
      for (size_t i = 0; i < clean.beats.size(); i++) {
        int64_t a = clean.beats[i].second - clean.beats[i].first;
        int64_t b = trapped.beats[i].second - trapped.beats[i].first;
        if (clean.beats[i].first != trapped.beats[i].first) accept_moved++;
        if (a != b) {
          changed++;
          first = std::min(first, i);
          earlier = std::min(earlier, b - a);
          later = std::max(later, b - a);
        }
      }
      e.measure("%s, context 0's younger beats from cycle %d, flush at %lld, %d of its beats in the path at "
                "the flush: context 1 beat to register write differs for %d of %zu beats (from %lld to %+lld), "
                "%d beats accepted in another cycle",
                what, k.young, (long long)trapped.flush, trapped.queued, changed, clean.beats.size(),
                (long long)earlier, (long long)later, accept_moved);
      if (changed || accept_moved) {
        differing++;
        if (changed)
          e.measure("first differing beat %zu: accepted at %lld, written at %lld without the trap and at %lld with it",
                    first, (long long)clean.beats[first].first, (long long)clean.beats[first].second,
                    (long long)trapped.beats[first].second);
      }
    }
  }
  e.measure("most context 0 beats in the memory path at a flush: %d", queued_best);
  if (queued_best < 3) e.error("no flush came with three or more of context 0's beats between acceptance and write");
  if (differing)
    e.error("%d of the runs with a trap in context 0 moved context 1's load beats against the run without it",
            differing);
}

const TestRegistrar kLoadTests[] = {
    {"trap_load_latency", test_trap_load_latency},
};

}  // namespace
