#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace tb {

// the placement rule that the testbench holds rename to; the model works out both in every test
enum class PlacementRule { kBank, kAllowance };

// lags of 0 to 2 cycles for the occupancy after a commit, the free list after a commit and after a rollback, and the
// active set and weights
constexpr int kPlacementLags = 3;
constexpr int kPlacementCombos = kPlacementLags * kPlacementLags * kPlacementLags * kPlacementLags;

// one register taken by rename and the banks that the rules give for it
struct PlacementTake {
  int64_t cycle = 0;
  int ctx = 0;
  int arch = 0;
  int preg = 0;
  int bank = 0;
  unsigned tag = 0;
  unsigned allowed = 0;    // banks the allowance rule gives under some timing, one bit each
  int expected = -1;       // the bank it gives under every timing, or -1
  bool fallback = false;   // every timing that gives this bank gives it by the fallback
  bool no_room = false;    // no bank had room under any timing
  unsigned bank_rule = 0;  // banks the bank rule gives under some timing
  bool free = true;        // the register is free in the model's own free list
  bool allowance_ok = true;
  bool bank_ok = true;
  std::string allowance_text;  // why, for a register outside a rule's banks
  std::string bank_text;
  uint8_t by_lags[kPlacementCombos] = {};  // banks the allowance rule gives under each combination of lags
};

struct PlacementCounts {
  int64_t takes = 0;
  int64_t allowance_misses = 0;
  int64_t bank_misses = 0;
  int64_t fallbacks = 0;
  int64_t undecided = 0;  // the timings disagree on the bank
  int64_t no_room = 0;
  int64_t not_free = 0;
  int64_t invariant_cycles = 0;
  int64_t invariant_unsettled = 0;  // the active set or a weight changed in the last two cycles
  int64_t invariant_over = 0;       // an active context above an allowance, or a bank whose share is clamped
  int64_t invariant_fails = 0;
};

// Rename's view of a commit, a rollback or a change of the active set may lag the event by a cycle or two, which the
// specification leaves open, so each kind is taken with every lag from 0 to 2 and a bank counts as given when some
// combination of lags gives it.
class PlacementModel {
 public:
  PlacementModel(int contexts, int phys_regs, int arch_regs, int reserve);

  void reset();
  bool keep_log = false;
  std::vector<PlacementTake> log;
  PlacementCounts counts;
  std::vector<std::string> allowance_texts;
  std::vector<std::string> bank_texts;
  std::string invariant_text;

  // rename cycle, commit cycle (the cycle before the retire pulse) and trap cycle (the cycle before the flush)
  void rename(int64_t cycle, int ctx, int count, const int* arch, const int* preg, unsigned tag);
  void commit(int64_t cycle, int ctx);
  void rollback(int64_t cycle, int ctx);
  // active set, contexts that may or may not count as active, and weights in force in a cycle
  void sample(int64_t cycle, unsigned active, unsigned maybe, const unsigned* weight);
  // checks and applies the renames of the cycles before `cycle`
  void advance(int64_t cycle, std::vector<PlacementTake>* done);
  // the lags that explain every take so far under a rule
  std::string timing_text(PlacementRule rule) const;
  bool lags_explain(PlacementRule rule, int combo) const { return timing_[rule == PlacementRule::kBank][combo]; }
  int held_now(int ctx, int bank) const { return held_now_[ctx][bank]; }

 private:
  static constexpr int kBanks = 4;
  static constexpr int kLags = kPlacementLags;
  static constexpr int kCombos = kPlacementCombos;

  struct Reg {
    int owner = -1;
    bool mapped = false;
    bool by_rollback = false;
    int64_t free_from = -1000;
  };
  struct Departure {
    int ctx, bank;
    int64_t cycle;
  };
  struct Op {
    int64_t cycle;
    int ctx, count;
    int arch[2], preg[2];
    unsigned tag;
  };
  struct Sample {
    int64_t cycle = -1;
    unsigned active = 0, maybe = 0;
    unsigned weight[8] = {};
  };
  struct Allowance {
    int bank[kBanks];
    int slack[kBanks];  // S[b] - N before the clamp at zero
    int total, weight;
    // rename's own test, which also holds when no context counts as active (W = 0)
    bool room(int held, int b) const { return (held - base) * total <= std::max(0, slack[b]) * weight; }
    int base;
  };

  int held(int ctx, int bank, int64_t cycle, int lag) const;
  const Sample& sample_at(int64_t cycle) const;
  Allowance allowance(int ctx, unsigned active, const unsigned* weight, int64_t cycle, int lag) const;
  void allowances(int64_t cycle, int ctx, int lag_active, int lag_held, std::vector<Allowance>* out) const;
  void check(const Op& op, std::vector<PlacementTake>* done);
  void invariant(int64_t cycle);
  void release(int preg, int64_t cycle, bool by_rollback);

  int contexts_, phys_regs_, arch_regs_, reserve_;
  int rows_, base_;
  std::vector<Reg> regs_;
  std::vector<std::vector<int>> map_;
  std::vector<std::vector<int>> held_now_;
  std::vector<std::deque<Op>> inflight_;
  std::deque<Op> queue_;
  std::deque<Departure> departures_;
  Sample history_[8];
  bool started_ = false;
  int64_t checked_to_ = 0;
  bool timing_[2][kCombos] = {};
  int64_t timing_broken_[2] = {-1, -1};
};

}  // namespace tb
