#include <algorithm>
#include <string>
#include <vector>

#include "jv_regs.h"
#include "tb_env.h"

using namespace tb;

namespace {

const int kChainOps = 80;
const int kStreamOps = 500;
const int kTrapOp = 120;
const int kAckDelay = 16;

struct Placed {
  int arch, bank, expected;
  unsigned tag;
};

struct PlacementRun {
  std::vector<Placed> taken;  // context 0's registers from the start of the streams, in rename order
  int misses = 0;
  int undecided = 0;
  int spills = 0;  // placed outside bank r mod 4 by the model's rule
  int64_t first = -1, last = -1, flush = -1;
  std::string lags;
};

std::string banks(unsigned mask) {
  std::string text;
  for (int b = 0; b < 4; b++)
    if ((mask >> b) & 1) text += (text.empty() ? "" : ",") + std::to_string(b);
  return text.empty() ? "none" : text;
}

ScriptOp when(ScriptOp s, int64_t cycle) {
  s.at = cycle;
  return s;
}

// context 0 runs a dependent FMA.VV chain whose every destination has bank 0 as home, context 1 streams FMAW.VV on
// accumulator pairs by the bank rule and, with the trap enabled, traps on its op kTrapOp
PlacementRun placement_run(Env& e, bool trap) {
  PlacementRun run;
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0x91ace));
  e.load_random_order = false;
  e.placement.keep_log = true;
  e.set_weights(1, 1, 1, 1);

  // one context at a time, so that each finds bank r mod 4 free
  for (int r = 0; r < kArchRegs; r++) {
    uint32_t word = r == 1 || r == 2 ? 0x3f000000u : 0x3f800000u;
    e.push(0, load(unsigned(r), splat_f32(word)));
  }
  e.drain();
  for (int r = 0; r < kArchRegs; r++) e.push(1, load(unsigned(r), splat_bf16(r == 26 || r == 27 ? 0x7f00 : 0x3f90)));
  e.drain();

  e.set_ctrl(1, 1, trap, RM_RNE);
  e.core[1].cfg.replay = true;
  e.core[1].cfg.see_delay = 0;
  e.core[1].cfg.ack_delay_min = e.core[1].cfg.ack_delay_max = kAckDelay;
  e.run(20);

  int64_t start = e.cycle + 5;
  for (int i = 0; i < kChainOps; i++) {
    ScriptOp op = fma_vv(4u * unsigned((i + 1) % 8), 1, 2, 4u * unsigned(i % 8));
    e.push(0, i == 0 ? when(op, start) : op);
  }
  for (int i = 0; i < kStreamOps; i++) {
    unsigned acc = unsigned(2 * (i % 8));
    unsigned va = (acc % 4 == 0 ? 18u : 16u) + 4u * unsigned((i / 2) % 2);
    ScriptOp op = i == kTrapOp ? fmaw_vv(acc, 26, 27, acc) : fmaw_vv(acc, va, va + 1, acc);
    e.push(1, i == 0 ? when(op, start) : op);
  }
  e.drain();

  // the expected bank under the lags that explain every take of the run, where the specification leaves them open
  std::vector<int> lags;
  for (int i = 0; i < kPlacementCombos; i++)
    if (e.placement.lags_explain(PlacementRule::kAllowance, i)) lags.push_back(i);
  if (lags.empty()) e.error("no one combination of lags explains every take of the run");
  for (const PlacementTake& t : e.placement.log) {
    if (t.ctx != 0 || t.cycle < start) continue;
    unsigned given = 0;
    for (int i : lags) given |= t.by_lags[i];
    int expected = given && !(given & (given - 1)) ? __builtin_ctz(given) : -1;
    run.taken.push_back({t.arch, t.bank, expected, t.tag});
    if (run.first < 0) run.first = t.cycle;
    run.last = t.cycle;
    if (!t.allowance_ok || (expected >= 0 && t.bank != expected)) {
      if (run.misses++ < 5)
        e.error("ctx 0: tag %02x v%d placed in bank %d, the allowance rule gives bank %s at cycle %lld", t.tag & 0xff,
                t.arch, t.bank, banks(given ? given : t.allowed).c_str(), (long long)t.cycle);
    }
    if (expected < 0) run.undecided++;
    if (expected >= 0 && expected != t.arch % 4) run.spills++;
  }
  run.lags = e.placement.timing_text(PlacementRule::kAllowance);
  if (!e.flush_cycles[1].empty()) run.flush = e.flush_cycles[1].back();
  if (trap && (e.traps[1] != 1 || e.ack_log[1].size() != 1))
    e.error("context 1 took %lld traps and acknowledged %zu, expected one each", (long long)e.traps[1],
            e.ack_log[1].size());
  if (!trap && e.traps[1] != 0) e.error("context 1 trapped with its trap disabled");
  e.final_checks();
  return run;
}

// context 0's placement follows only its own takes and commits, so context 1's rollback leaves it as it was
void test_placement_own_banks(Env& e) {
  PlacementRun clean = placement_run(e, false);
  PlacementRun trapped = placement_run(e, true);
  for (const PlacementRun* run : {&clean, &trapped}) {
    e.measure("%s: context 0 took %zu registers from cycle %lld to %lld, %d placed outside bank 0 by the allowance "
              "rule, %d where the lags left the bank open, %d outside the rule's banks; lags %s",
              run == &clean ? "without the trap" : "with the trap", run->taken.size(), (long long)run->first,
              (long long)run->last, run->spills, run->undecided, run->misses, run->lags.c_str());
    if (run->taken.size() != size_t(kChainOps))
      e.error("context 0 took %zu registers, expected %d", run->taken.size(), kChainOps);
    if (run->spills == 0) e.error("context 0 never ran out of room in bank 0, so the rule was not exercised");
  }
  if (trapped.flush < trapped.first || trapped.flush > trapped.last)
    e.error("context 1's rollback at cycle %lld is not inside context 0's takes (%lld to %lld)",
            (long long)trapped.flush, (long long)trapped.first, (long long)trapped.last);
  else
    e.measure("context 1's rollback at cycle %lld, after %lld of context 0's %lld cycles of takes",
              (long long)trapped.flush, (long long)(trapped.flush - trapped.first),
              (long long)(trapped.last - trapped.first));

  size_t n = std::min(clean.taken.size(), trapped.taken.size());
  int differ = 0;
  for (size_t i = 0; i < n; i++) {
    const Placed& a = clean.taken[i];
    const Placed& b = trapped.taken[i];
    if (a.arch == b.arch && a.bank == b.bank && a.expected == b.expected) continue;
    if (differ++ < 5)
      e.error("context 0's take %zu (v%d) is in bank %d (rule %d) without context 1's trap and in bank %d (rule %d) "
              "with it",
              i, a.arch, a.bank, a.expected, b.bank, b.expected);
  }
  e.measure("context 0's placement differs between the runs in %d of %zu takes", differ, n);
}

TestRegistrar register_placement_own_banks("placement_own_banks", test_placement_own_banks);

}  // namespace
