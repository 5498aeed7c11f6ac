#include "tb_placement.h"

#include <algorithm>
#include <cstdio>

namespace tb {

PlacementModel::PlacementModel(int contexts, int phys_regs, int arch_regs, int reserve)
    : contexts_(contexts),
      phys_regs_(phys_regs),
      arch_regs_(arch_regs),
      reserve_(reserve),
      rows_(phys_regs / kBanks),
      base_(arch_regs / kBanks) {
  reset();
}

void PlacementModel::reset() {
  regs_.assign(phys_regs_, Reg());
  map_.assign(contexts_, std::vector<int>(arch_regs_));
  held_now_.assign(contexts_, std::vector<int>(kBanks, 0));
  inflight_.assign(contexts_, std::deque<Op>());
  for (int c = 0; c < contexts_; c++) {
    for (int r = 0; r < arch_regs_; r++) {
      int p = c * arch_regs_ + r;
      map_[c][r] = p;
      regs_[p].owner = c;
      regs_[p].mapped = true;
      held_now_[c][p % kBanks]++;
    }
  }
  queue_.clear();
  departures_.clear();
  for (auto& s : history_) s = Sample();
  started_ = false;
  checked_to_ = 0;
  std::fill(&timing_[0][0], &timing_[0][0] + 2 * kCombos, true);
  timing_broken_[0] = timing_broken_[1] = -1;
  log.clear();
  counts = PlacementCounts();
  allowance_texts.clear();
  bank_texts.clear();
  invariant_text.clear();
}

// events

void PlacementModel::rename(int64_t cycle, int ctx, int count, const int* arch, const int* preg, unsigned tag) {
  Op op{};
  op.cycle = cycle;
  op.ctx = ctx;
  op.count = count;
  op.tag = tag;
  for (int k = 0; k < count; k++) {
    op.arch[k] = arch[k];
    op.preg[k] = preg[k];
  }
  queue_.push_back(op);
  inflight_[ctx].push_back(op);
}

void PlacementModel::release(int preg, int64_t cycle, bool by_rollback) {
  Reg& r = regs_[preg];
  if (r.owner >= 0) {
    held_now_[r.owner][preg % kBanks]--;
    departures_.push_back({r.owner, preg % kBanks, cycle});
  }
  r.owner = -1;
  r.mapped = false;
  r.by_rollback = by_rollback;
  r.free_from = cycle + 1;
}

void PlacementModel::commit(int64_t cycle, int ctx) {
  if (inflight_[ctx].empty()) return;
  Op op = inflight_[ctx].front();
  inflight_[ctx].pop_front();
  for (int k = 0; k < op.count; k++) {
    int arch = op.arch[k] & (arch_regs_ - 1);
    release(map_[ctx][arch], cycle, false);
    map_[ctx][arch] = op.preg[k];
    regs_[op.preg[k]].mapped = true;
  }
}

void PlacementModel::rollback(int64_t cycle, int ctx) {
  for (int p = 0; p < phys_regs_; p++)
    if (regs_[p].owner == ctx && !regs_[p].mapped) release(p, cycle, true);
  inflight_[ctx].clear();
  queue_.erase(std::remove_if(queue_.begin(), queue_.end(), [&](const Op& op) { return op.ctx == ctx; }),
               queue_.end());
}

void PlacementModel::sample(int64_t cycle, unsigned active, unsigned maybe, const unsigned* weight) {
  Sample& s = history_[cycle & 7];
  s.cycle = cycle;
  s.active = active;
  s.maybe = maybe & ~active;
  for (int c = 0; c < contexts_; c++) s.weight[c] = weight[c] ? weight[c] : 1;
}

const PlacementModel::Sample& PlacementModel::sample_at(int64_t cycle) const {
  // the first sample after a reset stands for the cycles before it
  const Sample* before = nullptr;
  const Sample* after = nullptr;
  for (const auto& s : history_) {
    if (s.cycle < 0) continue;
    if (s.cycle == cycle) return s;
    if (s.cycle < cycle && (!before || s.cycle > before->cycle)) before = &s;
    if (s.cycle > cycle && (!after || s.cycle < after->cycle)) after = &s;
  }
  static const Sample none;
  return before ? *before : after ? *after : none;
}

// occupancy of a bank as rename sees it in `cycle` when it takes in a commit or rollback `lag` cycles after it
int PlacementModel::held(int ctx, int bank, int64_t cycle, int lag) const {
  int n = held_now_[ctx][bank];
  for (const auto& d : departures_)
    if (d.ctx == ctx && d.bank == bank && d.cycle + lag > cycle) n++;
  return n;
}

PlacementModel::Allowance PlacementModel::allowance(int ctx, unsigned active, const unsigned* weight, int64_t cycle,
                                                    int lag) const {
  Allowance a{};
  int n = 0, total = 0, idle_n = 0;
  int idle_held[kBanks] = {};
  for (int j = 0; j < contexts_; j++) {
    if ((active >> j) & 1) {
      n++;
      total += int(weight[j]);
    } else {
      idle_n++;
      for (int b = 0; b < kBanks; b++) idle_held[b] += held(j, b, cycle, lag);
    }
  }
  // every active context gets one register of room per bank before the weighted split, so none is left without room
  int idle_reserve = (idle_n * reserve_ + kBanks - 1) / kBanks;
  for (int b = 0; b < kBanks; b++) {
    a.slack[b] = rows_ - base_ * n - idle_held[b] - idle_reserve - n;
    int split = std::max(0, a.slack[b]);
    a.bank[b] = base_ + 1 + split * int(weight[ctx]) / std::max(1, total);
  }
  a.total = total;
  a.weight = int(weight[ctx]);
  a.base = base_;
  return a;
}

// every allowance that context ctx may have in `cycle`, over the contexts whose activity is open
void PlacementModel::allowances(int64_t cycle, int ctx, int lag_active, int lag_held,
                                std::vector<Allowance>* out) const {
  out->clear();
  // with a lag, the context that renames may still be idle in the active set that rename sees
  const Sample& s = sample_at(cycle - lag_active);
  unsigned active = s.active;
  unsigned maybe = s.maybe & ~active;
  for (unsigned subset = maybe;; subset = (subset - 1) & maybe) {
    out->push_back(allowance(ctx, active | subset, s.weight, cycle, lag_held));
    if (subset == 0) break;
  }
}

// checking

static std::string bank_list(unsigned mask) {
  std::string text;
  for (int b = 0; b < 4; b++)
    if ((mask >> b) & 1) text += (text.empty() ? "" : ",") + std::to_string(b);
  return text.empty() ? "none" : text;
}

void PlacementModel::check(const Op& op, std::vector<PlacementTake>* done) {
  int64_t cycle = op.cycle;
  int c = op.ctx;
  while (!departures_.empty() && departures_.front().cycle < cycle - kLags) departures_.pop_front();

  // free registers by bank, by the cycles since they were returned (0, 1, 2 or more), and by commit or rollback
  int free_age[2][kBanks][kLags] = {};
  for (int p = 0; p < phys_regs_; p++) {
    const Reg& r = regs_[p];
    if (r.owner >= 0 || r.free_from > cycle) continue;
    free_age[r.by_rollback][p % kBanks][std::min<int64_t>(cycle - r.free_from, kLags - 1)]++;
  }

  // a pair's register spills to its partner bank first, a single register to the banks of the other pair
  static const int kPairOrder[kBanks] = {0, 1, 2, 3};
  static const int kSingleOrder[kBanks] = {0, 2, 3, 1};
  const int* order = op.count == 2 ? kPairOrder : kSingleOrder;
  bool accepted[2][kCombos];
  std::fill(&accepted[0][0], &accepted[0][0] + 2 * kCombos, true);
  std::vector<Allowance> options;
  for (int k = 0; k < op.count; k++) {
    int preg = op.preg[k];
    int bank = preg % kBanks;
    int home = op.arch[k] % kBanks;
    const Reg& taken = regs_[preg];
    bool is_free = taken.owner < 0 && taken.free_from <= cycle;
    int age = is_free ? int(std::min<int64_t>(cycle - taken.free_from, kLags - 1)) : -1;
    int earlier = k ? op.preg[0] % kBanks : -1;
    const Reg* earlier_reg = k ? &regs_[op.preg[0]] : nullptr;

    PlacementTake t;
    t.cycle = cycle;
    t.ctx = c;
    t.arch = op.arch[k];
    t.preg = preg;
    t.bank = bank;
    t.tag = op.tag;
    t.free = is_free;
    unsigned picks = 0;
    bool any_fallback_accept = false, any_rule_accept = false;
    bool all_no_room = true;
    bool bank_ok = false;
    int nominal_held[kBanks] = {}, nominal_free[kBanks] = {};
    Allowance nominal{};

    for (int lag_held = 0; lag_held < kLags; lag_held++) {
      int own[kBanks];
      for (int b = 0; b < kBanks; b++) own[b] = held(c, b, cycle, lag_held) + (b == earlier);
      for (int lag_active = 0; lag_active < kLags; lag_active++) {
        allowances(cycle, c, lag_active, lag_held, &options);
        for (int lag_free = 0; lag_free < kLags; lag_free++) {
          for (int lag_back = 0; lag_back < kLags; lag_back++) {
            int combo = ((lag_held * kLags + lag_free) * kLags + lag_back) * kLags + lag_active;
            int free[kBanks] = {};
            for (int b = 0; b < kBanks; b++) {
              for (int a = lag_free; a < kLags; a++) free[b] += free_age[0][b][a];
              for (int a = lag_back; a < kLags; a++) free[b] += free_age[1][b][a];
            }
            int taken_lag = taken.by_rollback ? lag_back : lag_free;
            bool visible = is_free && age >= taken_lag;
            if (earlier_reg && earlier_reg->owner < 0) {
              int64_t earlier_age = cycle - earlier_reg->free_from;
              int earlier_lag = earlier_reg->by_rollback ? lag_back : lag_free;
              if (earlier_age >= earlier_lag) free[earlier]--;
            }
            if (lag_held == 1 && lag_active == 0 && lag_free == 0 && lag_back == 0) {
              std::copy(own, own + kBanks, nominal_held);
              std::copy(free, free + kBanks, nominal_free);
              nominal = options.front();
            }

            // bank rule
            int old_pick = free[home] > 0 ? home : -1;
            for (int b = 0; b < kBanks && old_pick < 0; b++)
              if (free[b] > 0) old_pick = b;
            if (old_pick >= 0) t.bank_rule |= 1u << old_pick;
            bool bank_accepts = old_pick == bank && visible;
            bank_ok = bank_ok || bank_accepts;
            accepted[1][combo] = accepted[1][combo] && bank_accepts;

            // allowance rule: first bank in the order with room and a free register, else the first with a free
            // register when some bank has room
            bool combo_accepts = false;
            for (const Allowance& a : options) {
              int pick = -1;
              bool room_somewhere = false;
              for (int step = 0; step < kBanks; step++) {
                int b = home ^ order[step];
                bool room = a.room(own[b], b);
                room_somewhere = room_somewhere || room;
                if (room && free[b] > 0 && pick < 0) pick = b;
              }
              bool fallback = false;
              if (pick < 0 && room_somewhere) {
                for (int step = 0; step < kBanks && pick < 0; step++)
                  if (free[home ^ order[step]] > 0) pick = home ^ order[step];
                fallback = pick >= 0;
              }
              if (room_somewhere) all_no_room = false;
              if (pick < 0) continue;
              picks |= 1u << pick;
              t.by_lags[combo] |= uint8_t(1u << pick);
              if (pick == bank && visible) {
                combo_accepts = true;
                if (fallback)
                  any_fallback_accept = true;
                else
                  any_rule_accept = true;
              }
            }
            accepted[0][combo] = accepted[0][combo] && combo_accepts;
          }
        }
      }
    }

    t.allowed = picks;
    t.no_room = all_no_room;
    t.fallback = any_fallback_accept && !any_rule_accept;
    if (picks && !(picks & (picks - 1)) && !all_no_room) t.expected = __builtin_ctz(picks);
    bool allowance_ok = any_fallback_accept || any_rule_accept;

    counts.takes++;
    if (!is_free) counts.not_free++;
    if (all_no_room) counts.no_room++;
    if (t.fallback) counts.fallbacks++;
    if (t.expected < 0) counts.undecided++;
    t.allowance_ok = allowance_ok;
    t.bank_ok = bank_ok;
    char text[400];
    if (!allowance_ok) {
      counts.allowance_misses++;
      snprintf(text, sizeof text,
               "ctx %d tag %02x: v%d placed in p%d (bank %d), the allowance rule gives bank %s%s%s (occupancy %d %d %d "
               "%d, allowance %d %d %d %d, free %d %d %d %d)",
               c, op.tag & 0xff, op.arch[k], preg, bank, bank_list(picks).c_str(),
               all_no_room ? ", no bank with room" : "", is_free ? "" : ", and the register is not free",
               nominal_held[0], nominal_held[1], nominal_held[2], nominal_held[3], nominal.bank[0], nominal.bank[1],
               nominal.bank[2], nominal.bank[3], nominal_free[0], nominal_free[1], nominal_free[2], nominal_free[3]);
      t.allowance_text = text;
      if (allowance_texts.size() < 8) allowance_texts.push_back("cycle " + std::to_string(cycle) + " " + text);
    }
    if (!bank_ok) {
      counts.bank_misses++;
      snprintf(text, sizeof text,
               "ctx %d tag %02x: v%d placed in p%d (bank %d), the bank rule gives bank %s%s (free %d %d %d %d)", c,
               op.tag & 0xff, op.arch[k], preg, bank, bank_list(t.bank_rule).c_str(),
               is_free ? "" : ", and the register is not free", nominal_free[0], nominal_free[1], nominal_free[2],
               nominal_free[3]);
      t.bank_text = text;
      if (bank_texts.size() < 8) bank_texts.push_back("cycle " + std::to_string(cycle) + " " + text);
    }
    if (keep_log) log.push_back(t);
    if (done) done->push_back(t);
  }

  // lags that explain every take so far
  for (int rule = 0; rule < 2; rule++) {
    bool any = false, some = false;
    for (int i = 0; i < kCombos; i++) {
      any = any || (timing_[rule][i] && accepted[rule][i]);
      some = some || accepted[rule][i];
    }
    if (any) {
      for (int i = 0; i < kCombos; i++) timing_[rule][i] = timing_[rule][i] && accepted[rule][i];
    } else if (some && timing_broken_[rule] < 0) {
      timing_broken_[rule] = cycle;
    }
  }

  // apply
  for (int k = 0; k < op.count; k++) {
    Reg& r = regs_[op.preg[k]];
    if (r.owner >= 0) held_now_[r.owner][op.preg[k] % kBanks]--;
    r.owner = c;
    r.mapped = false;
    held_now_[c][op.preg[k] % kBanks]++;
  }
}

// while every active context is within its allowances, a context with room in a bank finds a free register there
void PlacementModel::invariant(int64_t cycle) {
  const Sample& now = sample_at(cycle);
  for (int back = 1; back <= 2; back++) {
    const Sample& before = sample_at(cycle - back);
    bool same = before.active == now.active && before.maybe == 0;
    for (int c = 0; c < contexts_; c++) same = same && before.weight[c] == now.weight[c];
    if (!same || now.maybe) {
      counts.invariant_unsettled++;
      return;
    }
  }
  if (!now.active) return;
  int free[kBanks] = {};
  for (int p = 0; p < phys_regs_; p++)
    if (regs_[p].owner < 0 && regs_[p].free_from <= cycle) free[p % kBanks]++;
  Allowance a[8];
  for (int c = 0; c < contexts_; c++) {
    if (!((now.active >> c) & 1)) continue;
    a[c] = allowance(c, now.active, now.weight, cycle, 1);
    for (int b = 0; b < kBanks; b++) {
      if (a[c].slack[b] < 0 || held(c, b, cycle, 1) > a[c].bank[b]) {
        counts.invariant_over++;
        return;
      }
    }
  }
  counts.invariant_cycles++;
  for (int c = 0; c < contexts_; c++) {
    if (!((now.active >> c) & 1)) continue;
    for (int b = 0; b < kBanks; b++) {
      int own = held(c, b, cycle, 1);
      if (own < a[c].bank[b] && free[b] == 0) {
        counts.invariant_fails++;
        if (invariant_text.empty()) {
          char text[200];
          snprintf(text, sizeof text,
                   "cycle %lld: ctx %d holds %d of bank %d against an allowance of %d, every active context is within "
                   "its allowances, and bank %d has no free register",
                   (long long)cycle, c, own, b, a[c].bank[b], b);
          invariant_text = text;
        }
        return;
      }
    }
  }
}

void PlacementModel::advance(int64_t cycle, std::vector<PlacementTake>* done) {
  if (!started_) {
    started_ = true;
    checked_to_ = cycle - 1;
  }
  for (int64_t t = checked_to_ + 1; t < cycle; t++) {
    invariant(t);
    while (!queue_.empty() && queue_.front().cycle <= t) {
      Op op = queue_.front();
      queue_.pop_front();
      check(op, done);
    }
    checked_to_ = t;
  }
}

std::string PlacementModel::timing_text(PlacementRule rule) const {
  int index = rule == PlacementRule::kAllowance ? 0 : 1;
  static const char* const names[4] = {"occupancy after a commit", "free after a commit", "free after a rollback",
                                       "active set and weights"};
  unsigned seen[4] = {};
  for (int i = 0; i < kCombos; i++) {
    if (!timing_[index][i]) continue;
    seen[0] |= 1u << (i / 27);
    seen[1] |= 1u << (i / 9 % 3);
    seen[2] |= 1u << (i / 3 % 3);
    seen[3] |= 1u << (i % 3);
  }
  std::string text;
  for (int n = 0; n < 4; n++) {
    text += (n ? ", " : "") + std::string(names[n]) + " ";
    std::string lags;
    for (int lag = 0; lag < kLags; lag++)
      if ((seen[n] >> lag) & 1) lags += (lags.empty() ? "" : "/") + std::to_string(lag);
    text += lags.empty() ? "none" : lags;
  }
  if (timing_broken_[index] >= 0)
    text += "; no one combination explains the takes from cycle " + std::to_string(timing_broken_[index]);
  return text;
}

}  // namespace tb
