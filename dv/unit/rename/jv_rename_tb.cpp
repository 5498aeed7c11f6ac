#include <algorithm>
#include <array>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjv_rename.h"
#include "Vjv_rename___024root.h"
#include "verilated.h"

namespace {

constexpr int kContexts = 4;
constexpr int kArch = 32;
constexpr int kPregs = 160;
constexpr int kBanks = 4;
constexpr int kRows = 40;
constexpr int kRob = 16;
constexpr int kQueue = 8;
constexpr int kReserve = 2;
constexpr int kShared = 24;
constexpr int kUopBits = 59;
constexpr int kDoneBits = 17;
constexpr int kStallLimit = 3000;
constexpr int kDrainCycles = 6000;
constexpr int kReportLimit = 8;

enum Opcode { kFmawVv, kFmawVf, kFmaVv, kCvtN, kCvtW, kMov, kLd, kSt };
enum Port { kFmaPort, kCvtPort, kLdPort, kStPort, kPorts };
enum Cause { kOverflow = 1, kIllegal = 2, kLoadFault = 3 };

struct Scenario {
  const char* name;
  uint64_t cycles;
  double issue;        // chance per cycle that a core writes an op
  double room;         // chance a unit queue has room
  double overflow;     // chance a group overflows
  double trap_enable;  // chance an op carries the trap enable
  double fault;        // chance a load beat faults
  double illegal;      // chance an op is illegal
  int latency;         // longest wait from dispatch to a group's done event
  std::array<int, kContexts> weights;
  unsigned active;     // contexts that issue at all
  bool bursts;         // contexts go idle and come back
  bool weight_writes;  // weights change under load
  bool resets;         // reset in mid-traffic
  uint32_t seed;
  bool want_corners;   // must reach two traps beside a commit and a rollback from an empty list
};

struct Op {
  int opcode = 0;
  bool illegal = false;
  bool trap_enable = false;
  int rm = 0;
  int vd = 0, va = 0, vb = 0, vc = 0;
  int scalar = 0;
  int tag = 0;
  int ldseq = 0;
};

struct Renamed {
  Op op;
  int need = 0;
  int pd0 = 0, pd1 = 0;
  int rob = 0;
  int groups_left = 0;
  int flags = 0;
  bool exc = false;
  int element = 99;
};

struct Event {
  uint64_t due;
  uint64_t serial;
  int port, ctx, rob, group, flags, lane;
  bool exc;
};

int need_of(const Op& op) {
  if (op.illegal) return 0;
  switch (op.opcode) {
    case kFmawVv: case kFmawVf: case kCvtW: return 2;
    case kSt: return 0;
    default: return 1;
  }
}

int port_of(int opcode) {
  switch (opcode) {
    case kFmawVv: case kFmawVf: case kFmaVv: return kFmaPort;
    case kLd: return kLdPort;
    case kSt: return kStPort;
    default: return kCvtPort;
  }
}

int groups_of(int opcode) {
  return (opcode == kFmaVv || opcode == kMov || opcode == kSt) ? 1 : 2;
}

template <typename W>
uint32_t bits(const W& words, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

class Bench {
 public:
  explicit Bench(const Scenario& s) : s_(s), rng_(s.seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(s.seed));
    dut_ = std::make_unique<Vjv_rename>(context_.get());
    weights_ = s.weights;
  }

  bool run() {
    reset(4);
    for (uint64_t i = 0; i < s_.cycles && !stop_; ++i) {
      if (s_.resets && i > 0 && i % 4000 == 0) {
        reset(3);
        // an op at every head in the first cycle after reset
        for (int c = 0; c < kContexts; ++c) queue_[c].push_back(random_op(c));
      }
      if (s_.weight_writes && chance(0.002)) weights_[pick(kContexts)] = 1 + pick(15);
      step(true);
    }
    uint64_t drain = 0;
    while (!idle() && drain < kDrainCycles && !stop_) {
      step(false);
      ++drain;
    }
    if (!idle()) fail("did not drain: queues, reorder buffers or traps still busy");
    check_final();
    int assertions = context_->errorCount();
    if (assertions) fail(std::to_string(assertions) + " checker assertions failed");
    if (s_.want_corners && (!traps_beside_commit_ || !rollbacks_from_empty_)) {
      fail("corner cases not reached");
    }
    std::printf("%-9s %s: %llu renamed, %llu retired, %llu traps, %llu squashed, %llu double traps "
                "beside a commit, %llu rollbacks with no free register\n",
                s_.name, failures_ ? "FAIL" : "pass", (unsigned long long)renamed_,
                (unsigned long long)retired_, (unsigned long long)traps_,
                (unsigned long long)squashed_, (unsigned long long)traps_beside_commit_,
                (unsigned long long)rollbacks_from_empty_);
    return failures_ == 0;
  }

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int pick(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng_); }

  void fail(const std::string& what) {
    ++failures_;
    if (failures_ <= kReportLimit) {
      std::printf("  %s cycle %llu: %s\n", s_.name, (unsigned long long)cycle_, what.c_str());
    }
    if (failures_ > 100) stop_ = true;
  }

  // models of the state rename keeps
  void reset_models() {
    for (int c = 0; c < kContexts; ++c) {
      for (int r = 0; r < kArch; ++r) spec_[c][r] = committed_[c][r] = kArch * c + r;
      queue_[c].clear();
      window_[c].clear();
      held_[c] = 0;
      trap_seen_[c] = false;
      ack_at_[c] = 0;
      blocked_[c] = false;
      waiting_[c] = 0;
    }
    free_.reset();
    for (int p = kContexts * kArch; p < kPregs; ++p) free_.set(p);
    events_.clear();
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    drive_idle();
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_n = 1;
    reset_models();
  }

  void drive_idle() {
    dut_->iq_valid = 0;
    dut_->fma_room = dut_->cvt_room = dut_->ld_room = dut_->st_room = 0xf;
    dut_->ix_room = 0xf;
    dut_->fma_done_valid = dut_->cvt_done_valid = dut_->ld_done_valid = dut_->st_done_valid = 0;
    dut_->trap_ack = 0;
    dut_->csr_weight = pack_weights();
  }

  uint32_t pack_weights() const {
    uint32_t value = 0;
    for (int c = 0; c < kContexts; ++c) value |= (weights_[c] & 0xf) << (4 * c);
    return value;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
  }

  bool idle() const {
    for (int c = 0; c < kContexts; ++c) {
      if (!queue_[c].empty() || !window_[c].empty() || trap_seen_[c]) return false;
    }
    return true;
  }

  Op random_op(int c) {
    Op op;
    int roll = pick(100);
    op.opcode = roll < 25 ? kFmawVv : roll < 35 ? kFmawVf : roll < 45 ? kFmaVv : roll < 60 ? kCvtN
              : roll < 70 ? kCvtW : roll < 78 ? kMov : roll < 89 ? kLd : kSt;
    op.rm = pick(5);
    op.vd = pick(kArch);
    op.va = pick(kArch);
    op.vb = pick(kArch);
    op.vc = pick(kArch);
    if (op.opcode == kFmawVv || op.opcode == kFmawVf) {
      op.vd &= ~1;
      op.vc &= ~1;
    }
    if (op.opcode == kCvtN) op.va &= ~1;
    if (op.opcode == kCvtW) op.vd &= ~1;
    op.illegal = chance(s_.illegal);
    if (op.illegal) {
      op.opcode = pick(8);
      op.vd |= 1;
    }
    op.trap_enable = chance(s_.trap_enable);
    op.scalar = pick(1 << 16);
    op.tag = next_tag_[c]++ & 0xff;
    if (op.opcode == kLd) op.ldseq = next_ldseq_[c]++ & 0x1f;
    return op;
  }

  uint64_t pack_uop(const Op& op) const {
    uint64_t word = 0;
    word |= uint64_t(op.opcode & 7);
    word |= uint64_t(op.illegal) << 3;
    word |= uint64_t(op.rm & 7) << 4;
    word |= uint64_t(op.trap_enable) << 7;
    word |= uint64_t(op.vd & 31) << 8;
    word |= uint64_t(op.va & 31) << 13;
    word |= uint64_t(op.vb & 31) << 18;
    word |= uint64_t(op.vc & 31) << 23;
    word |= uint64_t(op.scalar & 0xffff) << 28;
    word |= uint64_t(op.tag & 0xff) << 44;
    word |= uint64_t(op.ldseq & 31) << 52;
    return word;
  }

  void set_uop(int c, uint64_t word) {
    for (int i = 0; i < kUopBits; ++i) {
      int bit = kUopBits * c + i;
      uint32_t& target = dut_->iq_uop[bit / 32];
      target = (target & ~(1u << (bit % 32))) | (uint32_t((word >> i) & 1) << (bit % 32));
    }
  }

  static uint32_t pack_done(const Event& e) {
    return (e.ctx & 3) | ((e.rob & 15) << 2) | ((e.group & 1) << 6) | ((e.flags & 31) << 7) |
           (uint32_t(e.exc) << 12) | ((e.lane & 15) << 13);
  }

  // registered outputs, seen at the start of a cycle
  void observe_registers() {
    int rising = 0;
    for (int c = 0; c < kContexts; ++c) {
      bool trap = (dut_->trap_valid >> c) & 1;
      rising += trap && !trap_seen_[c];
    }
    if (rising >= 2 && dut_->retire_valid) ++traps_beside_commit_;
    if (rising && free_.none()) ++rollbacks_from_empty_;
    for (int c = 0; c < kContexts; ++c) {
      if ((dut_->retire_valid >> c) & 1) retire(c);
      bool trap = (dut_->trap_valid >> c) & 1;
      if (trap && !trap_seen_[c]) take_trap(c);
      if (!trap && trap_seen_[c]) {
        fail("ctx " + std::to_string(c) + ": trap_valid dropped without ack");
      }
    }
    compare_state();
  }

  void retire(int c) {
    ++retired_;
    if (window_[c].empty()) {
      fail("ctx " + std::to_string(c) + ": retire with nothing renamed");
      return;
    }
    Renamed& front = window_[c].front();
    int tag = bits(std::array<uint32_t, 1>{dut_->retire_tag}, 8 * c, 8);
    int flags = bits(std::array<uint32_t, 1>{dut_->retire_flags}, 5 * c, 5);
    if (tag != front.op.tag) {
      fail("ctx " + std::to_string(c) + ": retired tag " + std::to_string(tag) + ", expected " +
           std::to_string(front.op.tag));
    }
    if (front.groups_left) fail("ctx " + std::to_string(c) + ": retired before its groups were done");
    if (trap_cause(front)) fail("ctx " + std::to_string(c) + ": an op that must trap retired");
    if (flags != front.flags) fail("ctx " + std::to_string(c) + ": retire flags differ");
    if (front.need >= 1) {
      free_.set(committed_[c][front.op.vd]);
      committed_[c][front.op.vd] = front.pd0;
    }
    if (front.need == 2) {
      free_.set(committed_[c][front.op.vd | 1]);
      committed_[c][front.op.vd | 1] = front.pd1;
    }
    held_[c] -= front.need;
    window_[c].pop_front();
  }

  static int trap_cause(const Renamed& r) {
    if (r.op.illegal) return kIllegal;
    if (r.groups_left) return 0;
    if ((r.op.opcode == kLd || r.op.opcode == kSt) && r.exc) return kLoadFault;
    if (r.op.opcode != kLd && r.op.opcode != kSt && r.exc && r.op.trap_enable) return kOverflow;
    return 0;
  }

  void take_trap(int c) {
    ++traps_;
    trap_seen_[c] = true;
    blocked_[c] = true;
    ack_at_[c] = cycle_ + pick(7);
    std::string who = "ctx " + std::to_string(c) + ": ";
    if (window_[c].empty()) {
      fail(who + "trap with nothing renamed");
      return;
    }
    const Renamed& front = window_[c].front();
    int cause = trap_cause(front);
    int got_cause = (dut_->trap_cause >> (2 * c)) & 3;
    int got_tag = (dut_->trap_tag >> (8 * c)) & 0xff;
    int got_element = bits(std::array<uint32_t, 1>{dut_->trap_element}, 5 * c, 5);
    int got_flags = bits(std::array<uint32_t, 1>{dut_->trap_flags}, 5 * c, 5);
    int element = cause == kIllegal ? 0 : front.element;
    int flags = cause == kOverflow ? front.flags : 0;
    if (!cause) fail(who + "trap on an op that must not trap");
    if (got_cause != cause || got_tag != front.op.tag || got_element != element ||
        got_flags != flags) {
      fail(who + "trap record cause " + std::to_string(got_cause) + " tag " +
           std::to_string(got_tag) + " element " + std::to_string(got_element) + " flags " +
           std::to_string(got_flags) + ", expected " + std::to_string(cause) + " " +
           std::to_string(front.op.tag) + " " + std::to_string(element) + " " +
           std::to_string(flags));
    }

    // rollback: every younger op is squashed and its registers return
    for (const Renamed& r : window_[c]) {
      if (r.need >= 1) free_.set(r.pd0);
      if (r.need == 2) free_.set(r.pd1);
      ++squashed_;
    }
    window_[c].clear();
    held_[c] = 0;
    spec_[c] = committed_[c];
  }

  void compare_state() {
    const auto* root = dut_->rootp;
    for (int c = 0; c < kContexts; ++c) {
      for (int r = 0; r < kArch; ++r) {
        int lsb = 256 * c + 8 * r;
        if (int(bits(root->jv_rename__DOT__committed_map_reg, lsb, 8)) != committed_[c][r] ||
            int(bits(root->jv_rename__DOT__spec_map_reg, lsb, 8)) != spec_[c][r]) {
          fail("ctx " + std::to_string(c) + ": map of v" + std::to_string(r) +
               " differs from the model");
          return;
        }
      }
    }
    for (int p = 0; p < kPregs; ++p) {
      int banked = kRows * (p % kBanks) + p / kBanks;
      if (bool(bits(root->jv_rename__DOT__u_free__DOT__free_reg, banked, 1)) != free_[p]) {
        fail("free list differs from the model at p" + std::to_string(p));
        return;
      }
    }
  }

  // the bank rule, written from the text: bank r mod 4 first, then the lowest bank
  int lowest_in(const std::bitset<kPregs>& free, int bank) const {
    for (int row = 0; row < kRows; ++row) {
      if (free[kBanks * row + bank]) return kBanks * row + bank;
    }
    return -1;
  }
  int highest_in(const std::bitset<kPregs>& free, int bank) const {
    for (int row = kRows - 1; row >= 0; --row) {
      if (free[kBanks * row + bank]) return kBanks * row + bank;
    }
    return -1;
  }
  int choose_bank(const std::bitset<kPregs>& free, int preferred) const {
    if (lowest_in(free, preferred) >= 0) return preferred;
    for (int b = 0; b < kBanks; ++b) {
      if (lowest_in(free, b) >= 0) return b;
    }
    return -1;
  }

  bool rule_allows(int c, int need) const {
    if (held_[c] + need <= kReserve) return true;
    int weight_sum = 0;
    for (int j = 0; j < kContexts; ++j) {
      bool active = !queue_[j].empty() || !window_[j].empty() || ((dut_->trap_valid >> j) & 1);
      if (active) weight_sum += weights_[j];
    }
    int reserves = 0;
    for (int j = 0; j < kContexts; ++j) {
      if (j != c) reserves += std::max(0, kReserve - held_[j]);
    }
    return (held_[c] + need - kReserve) * weight_sum <= kShared * weights_[c] &&
           int(free_.count()) - need >= reserves;
  }

  void rename(int c) {
    std::string who = "ctx " + std::to_string(c) + ": ";
    if (queue_[c].empty()) {
      fail(who + "iq_pop with an empty queue");
      return;
    }
    Renamed r;
    r.op = queue_[c].front();
    queue_[c].pop_front();
    waiting_[c] = 0;
    r.need = need_of(r.op);
    ++renamed_;
    if (!rule_allows(c, r.need)) fail(who + "rename breaks the register allocation rule");
    if (int(window_[c].size()) >= kRob + 1) fail(who + "more than 16 ops in flight");

    bool dispatched = dut_->disp_valid;
    if (dispatched == r.op.illegal) fail(who + "dispatch valid does not match the illegal bit");
    if (dispatched) {
      const auto& bus = dut_->disp_bus;
      auto field = [&](int lsb, int width) { return int(bits(bus, lsb, width)); };
      if (field(0, 2) != c || field(6, 3) != r.op.opcode || field(9, 3) != r.op.rm ||
          field(84, 5) != r.op.ldseq || field(89, 8) != r.op.tag) {
        fail(who + "dispatch fields differ from the op");
      }
      if (r.op.opcode == kFmawVf && field(68, 16) != r.op.scalar) fail(who + "scalar differs");
      r.rob = field(2, 4);

      // sources from the speculative map
      const auto& map = spec_[c];
      bool sources = true;
      switch (r.op.opcode) {
        case kFmawVv:
          sources = field(28, 8) == map[r.op.va] && field(44, 8) == map[r.op.vb] &&
                    field(52, 8) == map[r.op.vc] && field(60, 8) == map[r.op.vc | 1];
          break;
        case kFmawVf:
          sources = field(28, 8) == map[r.op.va] && field(52, 8) == map[r.op.vc] &&
                    field(60, 8) == map[r.op.vc | 1];
          break;
        case kFmaVv:
          sources = field(28, 8) == map[r.op.va] && field(44, 8) == map[r.op.vb] &&
                    field(52, 8) == map[r.op.vc];
          break;
        case kCvtN:
          sources = field(28, 8) == map[r.op.va] && field(36, 8) == map[r.op.va | 1];
          break;
        case kLd:
          break;
        default:
          sources = field(28, 8) == map[r.op.va];
      }
      if (!sources) fail(who + "dispatch sources differ from the model's map");

      // destinations by the bank rule
      std::bitset<kPregs> free = free_;
      if (r.need >= 1) {
        int bank0 = choose_bank(free, r.op.vd % kBanks);
        int expect0 = bank0 < 0 ? -1 : lowest_in(free, bank0);
        r.pd0 = field(12, 8);
        if (r.pd0 != expect0) fail(who + "first destination breaks the bank rule");
        if (expect0 >= 0) free.reset(expect0);
        if (r.need == 2) {
          int bank1 = choose_bank(free, (r.op.vd + 1) % kBanks);
          int expect1 = bank1 < 0 ? -1 : bank1 == bank0 ? highest_in(free, bank1)
                                                        : lowest_in(free, bank1);
          r.pd1 = field(20, 8);
          if (r.pd1 != expect1) fail(who + "second destination breaks the bank rule");
        }
      }
      if (r.need >= 1) {
        if (r.pd0 >= kPregs || !free_[r.pd0]) fail(who + "destination is not free");
        free_.reset(std::min(r.pd0, kPregs - 1));
        spec_[c][r.op.vd] = r.pd0;
      }
      if (r.need == 2) {
        if (r.pd1 >= kPregs || !free_[r.pd1]) fail(who + "second destination is not free");
        free_.reset(std::min(r.pd1, kPregs - 1));
        spec_[c][r.op.vd | 1] = r.pd1;
      }
      held_[c] += r.need;
      schedule(c, r);
    }
    window_[c].push_back(r);
  }

  void schedule(int c, Renamed& r) {
    int port = port_of(r.op.opcode);
    int groups = groups_of(r.op.opcode);
    r.groups_left = groups;
    uint64_t due = cycle_ + 1 + pick(s_.latency);
    bool reversed = groups == 2 && chance(0.3);  // write slots can reorder groups
    for (int i = 0; i < groups; ++i) {
      int g = reversed ? 1 - i : i;
      Event e{};
      e.due = due;
      e.serial = serial_++;
      e.port = port;
      e.ctx = c;
      e.rob = r.rob;
      e.group = (r.op.opcode == kSt) ? 1 : g;
      e.lane = pick(16);
      if (port == kLdPort) {
        e.exc = chance(s_.fault);
      } else if (port == kStPort) {
        // a store completes with one event, a faulting check naming its slot in either half
        e.exc = chance(s_.fault);
        if (e.exc) e.group = pick(2);
      } else {
        e.exc = r.op.opcode != kCvtW && r.op.opcode != kMov && chance(s_.overflow);
        e.flags = (chance(0.3) ? 1 : 0) | (chance(0.05) ? 2 : 0) | (chance(0.03) ? 16 : 0);
        if (e.exc) e.flags |= 5;
      }
      events_.push_back(e);
      due += 1 + pick(3);
    }
  }

  void deliver(const Event& e) {
    for (Renamed& r : window_[e.ctx]) {
      if (r.rob != e.rob || r.groups_left == 0 || r.op.illegal) continue;
      --r.groups_left;
      r.flags |= e.flags;
      if (e.exc) {
        r.exc = true;
        r.element = std::min(r.element, 16 * e.group + e.lane);
      }
      return;
    }
    fail("event for an op the model does not hold");
  }

  void drive_events(std::array<bool, kPorts>& used, std::array<Event, kPorts>& chosen) {
    used.fill(false);
    std::sort(events_.begin(), events_.end(), [](const Event& a, const Event& b) {
      return a.due != b.due ? a.due < b.due : a.serial < b.serial;
    });
    for (size_t i = 0; i < events_.size();) {
      const Event& e = events_[i];
      if (e.due > cycle_ || used[e.port]) {
        ++i;
        continue;
      }
      used[e.port] = true;
      chosen[e.port] = e;
      events_.erase(events_.begin() + i);
    }
    uint32_t* targets[kPorts] = {&dut_->fma_done, &dut_->cvt_done, &dut_->ld_done, &dut_->st_done};
    dut_->fma_done_valid = used[kFmaPort];
    dut_->cvt_done_valid = used[kCvtPort];
    dut_->ld_done_valid = used[kLdPort];
    dut_->st_done_valid = used[kStPort];
    // an idle port carries garbage
    for (int p = 0; p < kPorts; ++p) {
      *targets[p] = used[p] ? pack_done(chosen[p]) : pick(1 << kDoneBits);
    }
  }

  void step(bool issue) {
    observe_registers();
    uint32_t flush = dut_->flush;

    // a flushed context drops every group in flight
    for (int c = 0; c < kContexts; ++c) {
      if ((flush >> c) & 1) {
        events_.erase(std::remove_if(events_.begin(), events_.end(),
                                     [c](const Event& e) { return e.ctx == c; }),
                      events_.end());
      }
    }

    // inputs
    uint32_t valid = 0;
    for (int c = 0; c < kContexts; ++c) {
      if (!queue_[c].empty()) {
        valid |= 1u << c;
        set_uop(c, pack_uop(queue_[c].front()));
        if (++waiting_[c] > kStallLimit) {
          fail("ctx " + std::to_string(c) + ": head op never renamed");
          waiting_[c] = 0;
        }
      } else {
        set_uop(c, (uint64_t(rng_()) << 32 | rng_()) & ((1ull << kUopBits) - 1));
      }
    }
    dut_->iq_valid = valid;
    auto rooms = [&]() {
      uint32_t v = 0;
      for (int c = 0; c < kContexts; ++c) v |= uint32_t(chance(s_.room)) << c;
      return v;
    };
    dut_->fma_room = rooms();
    dut_->cvt_room = rooms();
    dut_->ld_room = rooms();
    dut_->st_room = rooms();
    uint32_t ack = 0;
    for (int c = 0; c < kContexts; ++c) {
      bool trap = (dut_->trap_valid >> c) & 1;
      if (trap && cycle_ >= ack_at_[c]) ack |= 1u << c;
      if (!trap && chance(0.01)) ack |= 1u << c;  // ignored while no record is pending
    }
    dut_->trap_ack = ack;
    dut_->csr_weight = pack_weights();
    std::array<bool, kPorts> used;
    std::array<Event, kPorts> chosen;
    drive_events(used, chosen);

    dut_->clk = 0;
    dut_->eval();

    // combinational outputs
    uint32_t pops = dut_->iq_pop;
    if (__builtin_popcount(pops) > 1) fail("more than one op renamed");
    if (dut_->disp_valid && !pops) fail("dispatch without a rename");
    for (int c = 0; c < kContexts; ++c) {
      if ((pops >> c) & 1) rename(c);
    }
    for (int p = 0; p < kPorts; ++p) {
      if (used[p]) deliver(chosen[p]);
    }

    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);

    // the core side: the issue queue empties after the flush cycle, and an op written in the
    // acknowledge cycle is discarded
    for (int c = 0; c < kContexts; ++c) {
      if ((flush >> c) & 1) queue_[c].clear();
      if (!issue || blocked_[c] || !((s_.active >> c) & 1)) continue;
      if (s_.bursts && ((cycle_ / (300 + 100 * c)) % 3 == 2)) continue;
      if (int(queue_[c].size()) < kQueue && chance(s_.issue)) queue_[c].push_back(random_op(c));
    }
    for (int c = 0; c < kContexts; ++c) {
      if (((ack >> c) & 1) && trap_seen_[c]) {
        trap_seen_[c] = false;
        blocked_[c] = false;
      }
    }
    ++cycle_;
  }

  void check_final() {
    const auto* root = dut_->rootp;
    for (int c = 0; c < kContexts; ++c) {
      for (int r = 0; r < kArch; ++r) {
        int lsb = 256 * c + 8 * r;
        if (int(bits(root->jv_rename__DOT__committed_map_reg, lsb, 8)) != committed_[c][r]) {
          fail("final committed map of ctx " + std::to_string(c) + " differs");
        }
        if (committed_[c][r] != spec_[c][r]) fail("model maps differ after drain");
      }
      if (bits(std::array<uint32_t, 1>{root->jv_rename__DOT__held_reg}, 6 * c, 6) != 0) {
        fail("held count not zero after drain");
      }
    }
    if (free_.count() != kPregs - kContexts * kArch) fail("model free list lost registers");
    if (root->jv_rename__DOT__u_free__DOT__count_reg != kPregs - kContexts * kArch) {
      fail("free count not 32 after drain");
    }
  }

  Scenario s_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vjv_rename> dut_;
  std::array<int, kContexts> weights_{};

  std::array<std::array<int, kArch>, kContexts> spec_{};
  std::array<std::array<int, kArch>, kContexts> committed_{};
  std::array<std::deque<Op>, kContexts> queue_;
  std::array<std::deque<Renamed>, kContexts> window_;
  std::array<int, kContexts> held_{};
  std::array<bool, kContexts> trap_seen_{};
  std::array<bool, kContexts> blocked_{};
  std::array<uint64_t, kContexts> ack_at_{};
  std::array<int, kContexts> waiting_{};
  std::array<int, kContexts> next_tag_{};
  std::array<int, kContexts> next_ldseq_{};
  std::bitset<kPregs> free_;
  std::vector<Event> events_;

  uint64_t cycle_ = 0, serial_ = 0;
  uint64_t renamed_ = 0, retired_ = 0, traps_ = 0, squashed_ = 0;
  uint64_t traps_beside_commit_ = 0, rollbacks_from_empty_ = 0;
  int failures_ = 0;
  bool stop_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // name, cycles, issue, room, overflow, trap enable, fault, illegal, latency, weights,
  // active contexts, bursts, weight writes, resets, seed, corner cases required
  const Scenario scenarios[] = {
      {"mixed", 20000, 0.5, 0.9, 0.02, 0.5, 0.02, 0.01, 12, {1, 1, 1, 1}, 0xf, false, false,
       false, 1},
      {"traps", 20000, 0.6, 0.9, 0.08, 0.8, 0.05, 0.03, 12, {4, 2, 1, 1}, 0xf, false, false,
       false, 2},
      {"pressure", 20000, 0.9, 0.7, 0.01, 0.5, 0.01, 0.005, 60, {4, 2, 1, 1}, 0xf, false, false,
       false, 3},
      {"alone", 15000, 0.9, 0.9, 0.01, 0.5, 0.01, 0.005, 50, {1, 1, 1, 1}, 0x1, false, false,
       false, 4},
      {"bursts", 20000, 0.8, 0.8, 0.02, 0.5, 0.02, 0.01, 40, {2, 5, 1, 3}, 0xf, true, true,
       false, 5},
      {"resets", 20000, 0.7, 0.8, 0.03, 0.5, 0.02, 0.01, 30, {1, 1, 1, 1}, 0xf, false, false,
       true, 6},
      {"corners", 30000, 0.9, 0.9, 0.1, 0.9, 0.05, 0.02, 40, {1, 1, 1, 1}, 0xf, false, false,
       false, 7, true},
  };

  // +seed=N moves every scenario to another fixed seed
  uint32_t offset = 0;
  const char* match = Verilated::commandArgsPlusMatch("seed=");
  if (match && *match) offset = static_cast<uint32_t>(std::strtoul(match + 6, nullptr, 10));
  int passed = 0, failed = 0;
  for (Scenario s : scenarios) {
    s.seed += 1000 * offset;
    Bench bench(s);
    if (bench.run()) {
      ++passed;
    } else {
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
