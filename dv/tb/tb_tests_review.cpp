#include <algorithm>
#include <vector>

#include "tb_env.h"

using namespace tb;

namespace {

void init_regs(Env& e, int c) {
  for (int r = 0; r < kArchRegs; r++) e.push(c, load(unsigned(r), gen_vec(e.rng, PROF_NORMAL)));
}

ScriptOp planned(ScriptOp s, int64_t cycle) {
  s.at = cycle;
  return s;
}

// a move into bank 0 in every cycle needs seven spare registers there, more than remain beside the victim's,
// so context 3's bank-0 registers are moved to bank 1 while context 2's late loads hold bank 0's spares
void widen_bank0(Env& e) {
  int64_t hold = e.cycle + 80;
  for (int i = 0; i < 8; i++) {
    ScriptOp ld = load(unsigned(4 * i), gen_vec(e.rng, PROF_NORMAL));
    ld.beat_at = hold;
    e.push(2, ld);
  }
  for (int i = 0; i < 8; i++) e.push(3, planned(mov(unsigned(4 * i), 3), e.cycle + 30));
  e.drain();
}

// context 1's move and context 2's FMA.VV both write bank 0, and the flood moves bank 3 into bank 0
int64_t victim_latency(Env& e, int offset, bool flood, int64_t* flood_end) {
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0xb0f, uint64_t(offset + 64)));
  for (int c = 0; c < kCtx; c++) init_regs(e, c);
  e.drain();
  widen_bank0(e);

  int64_t start = e.cycle + 40;
  if (flood) {
    for (int i = 0; i < 600; i++) {
      ScriptOp m = mov(unsigned(4 * (i % 8)), unsigned(4 * (i % 8) + 3));
      if (i == 0) m.at = start - 30;
      e.push(0, m);
    }
  }
  e.push(2, planned(fma_vv(8, 17, 18, 21), start));
  e.push(1, planned(mov(4, 3), start + offset));

  size_t before = e.retire_cycles[1].size();
  e.run_until([&] { return e.retire_cycles[1].size() > before; }, 20000, "the victim's move");
  int64_t latency = -1;
  if (e.retire_cycles[1].size() > before && !e.write_log[1].empty())
    latency = e.retire_cycles[1].back() - e.write_log[1].back().first;
  e.drain();
  *flood_end = e.retire_cycles[0].empty() ? -1 : e.retire_cycles[0].back() - e.write_log[1].back().first;
  e.dump_regs(0x7);
  e.final_checks();
  return latency;
}

// a convert result parked behind an FMA writeback, and with it every commit of its context
void test_convert_buffer_flood(Env& e) {
  int64_t worst = 0;
  int worst_offset = 0;
  for (int offset = 0; offset <= 10; offset++) {
    int64_t end_alone = 0, end_flood = 0;
    int64_t alone = victim_latency(e, offset, false, &end_alone);
    int64_t flooded = victim_latency(e, offset, true, &end_flood);
    if (alone < 0 || flooded < 0) {
      e.error("offset %d: the victim's move did not retire (alone %lld, flooded %lld)", offset, (long long)alone,
              (long long)flooded);
      continue;
    }
    e.measure("offset %d: victim move write to retire %lld cycles alone, %lld under the flood; the flood's last "
              "retire %lld cycles after the victim's write",
              offset, (long long)alone, (long long)flooded, (long long)end_flood);
    if (flooded - alone > worst) {
      worst = flooded - alone;
      worst_offset = offset;
    }
  }
  e.measure("worst added latency of the victim's move %lld cycles at offset %d, bound 8", (long long)worst,
            worst_offset);
  if (worst > 8)
    e.error("a move flood of another context delayed context 1's parked convert result by %lld cycles, more than 8",
            (long long)worst);
}

// the chained stream never touches bank 1, where context 1's moves read and write, so they meet only in the
// convert select
int64_t move_latency_worst(Env& e, bool stream, int* retired) {
  static const unsigned acc[8] = {2, 6, 10, 14, 18, 22, 26, 30};
  static const unsigned dst[4] = {0, 4, 8, 12};
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0xb7a5));
  for (int c = 0; c < 2; c++) init_regs(e, c);
  e.drain();

  int64_t start = e.cycle + 20;
  if (stream) {
    for (int i = 0; i < 500; i++) {
      ScriptOp f = fmaw_vf(acc[i % 8], 16 + 4 * unsigned(i % 2), 0x3f80, acc[i % 8]);
      if (i == 0) f.at = start;
      e.push(0, f);
      e.push(0, cvt_n(dst[i % 4], acc[i % 8]));
    }
  }
  const int moves = 6;
  // two bursts of three, so that the later moves of a burst are already queued when the first one goes
  for (int i = 0; i < moves; i++) {
    ScriptOp m = mov(5 + 4 * unsigned(i % 2), 9 + 4 * unsigned(i % 4));
    if (i % 3 == 0) m.at = start + 200 + 100 * (i / 3);
    e.push(1, m);
  }

  size_t before = e.retire_cycles[1].size();
  size_t writes = e.write_log[1].size();
  e.run_until([&] { return e.retire_cycles[1].size() >= before + moves; }, 40000, "the victim's moves");
  int64_t worst = -1;
  *retired = int(e.retire_cycles[1].size() - before);
  for (int i = 0; i < *retired && writes + size_t(i) < e.write_log[1].size(); i++)
    worst = std::max(worst, e.retire_cycles[1][before + size_t(i)] - e.write_log[1][writes + size_t(i)].first);
  e.drain();
  e.dump_regs(0x3);
  e.final_checks();
  return worst;
}

// a chained group in the last cycle of its bypass window goes first, which a full-rate stream one cycle behind
// has in every cycle
void test_convert_bypass_flood(Env& e) {
  int alone_retired = 0, stream_retired = 0;
  int64_t alone = move_latency_worst(e, false, &alone_retired);
  int64_t flooded = move_latency_worst(e, true, &stream_retired);
  e.measure("context 1's moves, write to retire: worst %lld cycles alone, %lld beside the chained stream; %d and "
            "%d of 6 retired",
            (long long)alone, (long long)flooded, alone_retired, stream_retired);
  if (alone < 0 || flooded < 0 || alone_retired != 6 || stream_retired != 6) {
    e.error("context 1's moves did not all retire");
    return;
  }
  if (flooded - alone > 8)
    e.error("a chained stream of another context delayed context 1's move by %lld cycles, more than 8",
            (long long)(flooded - alone));
}

const TestRegistrar kReviewTests[] = {
    {"convert_buffer_flood", test_convert_buffer_flood},
    {"convert_bypass_flood", test_convert_bypass_flood},
};

}  // namespace
