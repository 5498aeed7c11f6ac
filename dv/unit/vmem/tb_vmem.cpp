#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjv_vmem.h"
#include "verilated.h"

namespace {

constexpr int kCtxN = 4;
constexpr int kHalfWords = 8;
constexpr int kPregN = 160;
constexpr int kStoreRegs = 16;
constexpr int kLoadPdBase = 64;
constexpr int kRobN = 16;
constexpr int kIqDepth = 8;
constexpr int kIqAfull = 5;
constexpr int kUnitQueueDepth = 8;
constexpr int kSeqN = 32;
constexpr int kMaxOwed = 31;
constexpr int kAgeLimit = 8;
constexpr int kOpcLd = 6;
constexpr int kOpcSt = 7;
constexpr int kDispWords = 4;
constexpr int kDispTopBits = 1;
constexpr int kDrainLimit = 20000;
constexpr int kMaxMessages = 8;
constexpr int kLandSettle = 6;

struct Field {
  int lo;
  int width;
};

// dispatch and done bundle layout from the shared definitions
constexpr Field kDispCtx{0, 2};
constexpr Field kDispRob{2, 4};
constexpr Field kDispOpc{6, 3};
constexpr Field kDispPd0{12, 8};
constexpr Field kDispPa0{28, 8};
constexpr Field kDoneCtx{0, 2};
constexpr Field kDoneRob{2, 4};
constexpr Field kDoneGrp{6, 1};
constexpr Field kDoneFlags{7, 5};
constexpr Field kDoneExc{12, 1};
constexpr Field kDoneLane{13, 4};

using Half = std::array<uint32_t, kHalfWords>;

uint32_t get_field(uint32_t value, Field field) {
  return (value >> field.lo) & ((1u << field.width) - 1);
}

void set_field(uint32_t* words, Field field, uint32_t value) {
  for (int bit = 0; bit < field.width; ++bit) {
    const int pos = field.lo + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      words[pos / 32] |= mask;
    } else {
      words[pos / 32] &= ~mask;
    }
  }
}

enum class Kind { kLoad, kStore, kOther };

struct Load {
  int ctx = 0;
  int seq = 0;
  bool live = false;
  bool squashed = false;
  int64_t written_cycle = 0;
  Half data[2];
  uint16_t user[2] = {0, 0};
  bool last[2] = {false, true};
  int64_t arrive_cycle[2] = {-1, -1};
  int64_t dispatch_cycle = -1;
  bool held[2] = {false, false};
  int delivered = 0;
  int written = 0;
  int pd = -1;
};

struct Op {
  Kind kind = Kind::kOther;
  int64_t written_cycle = 0;
  std::shared_ptr<Load> load;
  int latency = 0;
  bool trap = false;
};

struct RobEntry {
  Kind kind = Kind::kOther;
  int rob = 0;
  std::shared_ptr<Load> load;
  int pa0 = -1;
  bool behind_other = false;
  int store_reads = 0;
  int64_t last_read_cycle = -1;
  int64_t done_cycle = -1;
  bool trap = false;
  Half store_data[2];
};

struct StoreBeat {
  int ctx;
  int half;
  Half data;
};

struct Cfg {
  std::string name;
  uint64_t seed = 1;
  int cycles = 20000;
  bool ctx_on[kCtxN] = {true, true, true, true};
  double p_write = 0.15;
  double ctx_p_write[kCtxN] = {-1, -1, -1, -1};
  double p_load = 0.5;
  double p_store = 0.25;
  int iq_write_limit = 1000;
  double p_drop = 0.03;
  double p_fault = 0.01;
  double p_tlast_error = 0.01;
  double p_other_trap = 0.01;
  int other_latency = 3;
  int other_latency_span = 24;
  // op kinds written in turn: S store, L load, O other, T other that traps
  std::string pattern;
  std::string ctx_pattern[kCtxN];
  // load-write grants withheld for this many cycles up to each flush cycle, none after it
  int flush_grant_hold = 0;
  double p_tvalid = 0.7;
  // the load-store unit serves this context's beats ahead of the others
  int stream_first = -1;
  double p_tready = 0.7;
  double p_ld_gnt = 0.7;
  double p_st_gnt = 0.7;
  double p_rename = 0.8;
  double p_reset = 0.0;
  int load_limit[kCtxN] = {-1, -1, -1, -1};
  int64_t hold_until[kCtxN] = {0, 0, 0, 0};
  int64_t measure_from = -1;
  int64_t measure_to = -1;
};

struct Stats {
  int64_t load_beats = 0;
  int64_t store_beats = 0;
  int64_t window_load_beats = 0;
  int64_t window_store_beats = 0;
  int64_t window_ready_low = 0;
  int64_t traps = 0;
  int64_t squashed_loads = 0;
  int64_t flushes = 0;
  int64_t dead_loads = 0;
  int64_t proto_errors = 0;
  int64_t faults = 0;
  int64_t aged_grants = 0;
  int64_t resets = 0;
  int64_t stores = 0;
  int64_t max_owed = 0;
  int64_t chained_stores = 0;
  int64_t held_stores = 0;
  int64_t wrap_cases = 0;
  int64_t squashed_stores = 0;
  int64_t held_flushes = 0;
  int64_t held_beats = 0;
  int64_t held_first_next = 0;
  int64_t held_first_second = 0;
  int64_t held_cut = 0;
  int64_t trap_beats_queued = 0;
};

class Bench {
 public:
  explicit Bench(const Cfg& cfg) : cfg_(cfg), rng_(cfg.seed) {
    owned_context_ = std::make_unique<VerilatedContext>();
    context_ = owned_context_.get();
    context_->fatalOnError(false);
    context_->errorLimit(1 << 30);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(cfg.seed));
    top_ = std::make_unique<Vjv_vmem>(context_, "top");
    for (auto& reg : regs_) {
      for (auto& half : reg) half = random_half();
    }
    start_errors_ = context_->errorCount();
  }

  int errors() const {
    return errors_ + static_cast<int>(context_->errorCount() - start_errors_);
  }
  const Stats& stats() const { return stats_; }

  void run() {
    reset_cycles(4 + pick(4));
    for (int n = 0; n < cfg_.cycles; ++n) {
      if (cfg_.p_reset > 0 && chance(cfg_.p_reset)) {
        reset_cycles(1 + pick(4));
      } else {
        step(true);
      }
    }
    drain();
  }

 private:
  std::unique_ptr<VerilatedContext> owned_context_;
  VerilatedContext* context_ = nullptr;
  Cfg cfg_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vjv_vmem> top_;
  int64_t cycle_ = 0;
  int errors_ = 0;
  uint64_t start_errors_ = 0;
  int messages_ = 0;
  Stats stats_;

  std::array<std::array<Half, 2>, kPregN> regs_;
  std::deque<Op> iq_[kCtxN];
  std::deque<RobEntry> rob_[kCtxN];
  std::deque<std::shared_ptr<Load>> owed_[kCtxN];
  // a clean store check is owed for every store op written, whatever became of it
  std::deque<uint64_t> checks_owed_[kCtxN];
  int check_ctx_ = -1;
  int rob_tail_[kCtxN] = {};
  size_t pattern_pos_[kCtxN] = {};
  int last_store_rob_[kCtxN] = {};
  bool last_store_valid_[kCtxN] = {};
  bool last_store_committed_[kCtxN] = {};
  int next_seq_[kCtxN] = {};
  int loads_written_[kCtxN] = {};
  bool trap_pending_[kCtxN] = {};
  int64_t ack_cycle_[kCtxN] = {};
  bool flush_next_[kCtxN] = {};
  int queued_loads_[kCtxN] = {};
  int queued_stores_[kCtxN] = {};
  int64_t proto_expected_[kCtxN] = {};
  int64_t proto_seen_[kCtxN] = {};
  bool first_after_reset_ = false;

  std::shared_ptr<Load> beat_load_;
  int beat_index_ = 0;
  bool st_rsp_valid_ = false;
  int st_rsp_pd_ = 0;
  int st_rsp_half_ = 0;
  int ld_wait_ = 0;
  int st_wait_ = 0;
  std::deque<StoreBeat> store_expect_;
  int held_left_ = 0;
  int64_t held_flush_cycle_ = -1;
  bool held_started_ = false;

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int pick(int n) { return static_cast<int>(rng_() % static_cast<uint64_t>(n)); }
  Half random_half() {
    Half half;
    for (auto& word : half) word = static_cast<uint32_t>(rng_());
    return half;
  }

  void fail(const char* what, int ctx = -1) {
    ++errors_;
    if (messages_++ < kMaxMessages) {
      std::printf("  error at cycle %lld ctx %d: %s\n", static_cast<long long>(cycle_), ctx, what);
    }
  }

  void set_half(VlWide<kHalfWords>& port, const Half& half) {
    for (int word = 0; word < kHalfWords; ++word) port[word] = half[word];
  }
  Half get_half(const VlWide<kHalfWords>& port) {
    Half half;
    for (int word = 0; word < kHalfWords; ++word) half[word] = port[word];
    return half;
  }

  void clock() {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void clear_models() {
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      iq_[ctx].clear();
      rob_[ctx].clear();
      owed_[ctx].clear();
      checks_owed_[ctx].clear();
      next_seq_[ctx] = 0;
      rob_tail_[ctx] = 0;
      pattern_pos_[ctx] = 0;
      last_store_valid_[ctx] = false;
      trap_pending_[ctx] = false;
      flush_next_[ctx] = false;
      queued_loads_[ctx] = 0;
      queued_stores_[ctx] = 0;
      proto_expected_[ctx] = proto_seen_[ctx];
    }
    beat_load_.reset();
    st_rsp_valid_ = false;
    ld_wait_ = 0;
    st_wait_ = 0;
    store_expect_.clear();
    held_left_ = 0;
  }

  // the cores and the load-store unit are reset with the block and owe nothing across it
  void reset_cycles(int count) {
    ++stats_.resets;
    clear_models();
    for (int n = 0; n < count; ++n) {
      top_->rst_n = 0;
      top_->flush = 0;
      top_->ld_note_valid = pick(16);
      top_->ld_note_live = pick(16);
      top_->ld_note_seq = static_cast<uint32_t>(rng_()) & 0xfffff;
      top_->st_note_valid = pick(16);
      top_->st_note_live = pick(16);
      top_->s_axis_check_tvalid = chance(0.5);
      top_->s_axis_check_tid = pick(4);
      top_->m_axis_index_tready = chance(0.5);
      top_->ix_note_valid = pick(16);
      top_->ix_note_live = pick(16);
      top_->index_credit = 0;
      top_->rob_wait = static_cast<uint32_t>(rng_()) & 0xffff;
      top_->rob_wait_valid = pick(16);
      top_->disp_valid = 0;
      top_->rob_head_valid = pick(16);
      top_->rob_head = static_cast<uint32_t>(rng_()) & 0xffff;
      top_->s_axis_load_tvalid = chance(0.5);
      set_half(top_->s_axis_load_tdata, random_half());
      top_->s_axis_load_tid = pick(4);
      top_->s_axis_load_tlast = chance(0.5);
      top_->s_axis_load_tuser = pick(65536);
      top_->m_axis_store_tready = chance(0.5);
      top_->ld_wr_gnt = 0;
      top_->st_rd_gnt = 0;
      top_->eval();
      if (top_->s_axis_load_tready) fail("load tready high in reset");
      if (top_->m_axis_store_tvalid) fail("store tvalid high in reset");
      if (top_->s_axis_check_tready) fail("check tready high in reset");
      clock();
    }
    top_->s_axis_load_tvalid = 0;
    first_after_reset_ = true;
  }

  void generate_op(int ctx, bool flushing) {
    Op op;
    op.written_cycle = cycle_;
    const bool limit_hit = cfg_.load_limit[ctx] >= 0 && loads_written_[ctx] >= cfg_.load_limit[ctx];
    const double roll = std::uniform_real_distribution<double>(0.0, 1.0)(rng_);
    char letter = 0;
    const std::string& pattern = pattern_of(ctx);
    if (!first_after_reset_ && !pattern.empty()) {
      letter = pattern[pattern_pos_[ctx]];
      pattern_pos_[ctx] = (pattern_pos_[ctx] + 1) % pattern.size();
    }
    if (first_after_reset_ || letter == 'L' || (letter == 0 && roll < cfg_.p_load && !limit_hit)) {
      op.kind = Kind::kLoad;
    } else if (letter == 'S' || (letter == 0 && roll < cfg_.p_load + cfg_.p_store)) {
      op.kind = Kind::kStore;
    } else {
      op.kind = Kind::kOther;
      op.latency = cfg_.other_latency + pick(cfg_.other_latency_span + 1);
      op.trap = letter == 'T' || (letter == 0 && chance(cfg_.p_other_trap));
    }

    bool accepted = !trap_pending_[ctx] && !flushing;
    if (accepted && static_cast<int>(iq_[ctx].size()) >= kIqDepth) accepted = false;
    if (accepted && op.kind == Kind::kLoad && !first_after_reset_ && chance(cfg_.p_drop)) accepted = false;

    if (op.kind == Kind::kLoad) {
      auto load = std::make_shared<Load>();
      load->ctx = ctx;
      load->seq = next_seq_[ctx];
      next_seq_[ctx] = (next_seq_[ctx] + 1) % kSeqN;
      load->live = accepted;
      load->written_cycle = cycle_;
      for (int beat = 0; beat < 2; ++beat) {
        load->data[beat] = random_half();
        if (chance(cfg_.p_fault)) {
          load->user[beat] = static_cast<uint16_t>(1u << pick(16));
          if (chance(0.5)) load->user[beat] |= static_cast<uint16_t>(1u << pick(16));
        }
        load->last[beat] = (beat == 1) != chance(cfg_.p_tlast_error);
      }
      owed_[ctx].push_back(load);
      stats_.max_owed = std::max<int64_t>(stats_.max_owed, static_cast<int64_t>(owed_[ctx].size()));
      ++loads_written_[ctx];
      op.load = load;
      top_->ld_note_valid |= 1u << ctx;
      top_->ld_note_seq |= static_cast<uint32_t>(load->seq) << (5 * ctx);
      if (accepted) top_->ld_note_live |= 1u << ctx;
      if (!accepted) ++stats_.dead_loads;
    }
    if (op.kind == Kind::kStore) {
      checks_owed_[ctx].push_back(cycle_);
      top_->st_note_valid |= 1u << ctx;
      if (accepted) top_->st_note_live |= 1u << ctx;
    }
    if (accepted) iq_[ctx].push_back(op);
  }

  // one clean check per cycle, round the contexts from a random start
  void drive_check_stream() {
    check_ctx_ = -1;
    const int first = pick(kCtxN);
    for (int k = 0; k < kCtxN && check_ctx_ < 0; ++k) {
      const int ctx = (first + k) % kCtxN;
      if (!checks_owed_[ctx].empty() && checks_owed_[ctx].front() < cycle_) check_ctx_ = ctx;
    }
    top_->s_axis_check_tvalid = check_ctx_ >= 0;
    top_->s_axis_check_tid = check_ctx_ >= 0 ? check_ctx_ : pick(4);
    top_->s_axis_check_tdata = check_ctx_ >= 0 ? 0 : static_cast<uint32_t>(rng_());
  }

  const std::string& pattern_of(int ctx) const {
    return cfg_.ctx_pattern[ctx].empty() ? cfg_.pattern : cfg_.ctx_pattern[ctx];
  }

  bool may_write(int ctx) {
    if (!cfg_.ctx_on[ctx]) return false;
    // a scripted core waits out its trap, so its pattern restarts at the trap point
    if (!pattern_of(ctx).empty() && (trap_pending_[ctx] || flush_next_[ctx])) return false;
    if (static_cast<int>(owed_[ctx].size()) >= kMaxOwed) return false;
    if (static_cast<int>(iq_[ctx].size()) >= cfg_.iq_write_limit) return false;
    if (cfg_.load_limit[ctx] >= 0 && loads_written_[ctx] >= cfg_.load_limit[ctx] && cfg_.p_load >= 1.0)
      return false;
    return first_after_reset_ || chance(cfg_.ctx_p_write[ctx] >= 0 ? cfg_.ctx_p_write[ctx] : cfg_.p_write);
  }

  void drive_rename(const bool trap_now[kCtxN], bool flush_now[kCtxN]) {
    uint32_t disp[kDispWords];
    for (auto& word : disp) word = static_cast<uint32_t>(rng_());
    disp[kDispWords - 1] &= (1u << kDispTopBits) - 1;
    top_->disp_valid = 0;

    std::vector<int> ready;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (trap_now[ctx] || flush_now[ctx] || trap_pending_[ctx]) continue;
      if (cycle_ < cfg_.hold_until[ctx]) continue;
      if (iq_[ctx].empty() || iq_[ctx].front().written_cycle >= cycle_) continue;
      if (static_cast<int>(rob_[ctx].size()) >= kRobN) continue;
      const Kind kind = iq_[ctx].front().kind;
      if (kind == Kind::kLoad && !((top_->ld_room >> ctx) & 1)) continue;
      if (kind == Kind::kStore && !((top_->st_room >> ctx) & 1)) continue;
      ready.push_back(ctx);
    }
    if (ready.empty() || !chance(cfg_.p_rename)) {
      for (int word = 0; word < kDispWords; ++word) top_->disp_bus[word] = disp[word];
      return;
    }

    const int ctx = ready[pick(static_cast<int>(ready.size()))];
    Op op = iq_[ctx].front();
    iq_[ctx].pop_front();
    RobEntry entry;
    entry.kind = op.kind;
    entry.rob = rob_tail_[ctx];
    rob_tail_[ctx] = (rob_tail_[ctx] + 1) % kRobN;
    set_field(disp, kDispCtx, ctx);
    set_field(disp, kDispRob, entry.rob);
    if (op.kind == Kind::kLoad) {
      op.load->pd = kLoadPdBase + pick(kPregN - kLoadPdBase);
      op.load->dispatch_cycle = cycle_;
      entry.load = op.load;
      set_field(disp, kDispOpc, kOpcLd);
      set_field(disp, kDispPd0, op.load->pd);
      ++queued_loads_[ctx];
    } else if (op.kind == Kind::kStore) {
      // a wrap case: the last issued store has committed and holds the index just below this one
      if (!rob_[ctx].empty() && last_store_valid_[ctx] && last_store_committed_[ctx] &&
          (last_store_rob_[ctx] + 1) % kRobN == entry.rob)
        ++stats_.wrap_cases;
      entry.behind_other = !rob_[ctx].empty() && rob_[ctx].back().kind != Kind::kStore;
      entry.pa0 = kStoreRegs * ctx + pick(kStoreRegs);
      entry.store_data[0] = regs_[entry.pa0][0];
      entry.store_data[1] = regs_[entry.pa0][1];
      set_field(disp, kDispOpc, kOpcSt);
      set_field(disp, kDispPa0, entry.pa0);
      ++queued_stores_[ctx];
    } else {
      set_field(disp, kDispOpc, pick(6));
      entry.done_cycle = cycle_ + op.latency;
      entry.trap = op.trap;
    }
    rob_[ctx].push_back(entry);
    top_->disp_valid = 1;
    for (int word = 0; word < kDispWords; ++word) top_->disp_bus[word] = disp[word];
  }

  void drive_load_stream() {
    if (!beat_load_) {
      std::vector<int> ready;
      for (int ctx = 0; ctx < kCtxN; ++ctx) {
        if (!owed_[ctx].empty() && owed_[ctx].front()->written_cycle < cycle_) ready.push_back(ctx);
      }
      if (!ready.empty() && chance(cfg_.p_tvalid)) {
        int ctx = ready[pick(static_cast<int>(ready.size()))];
        if (std::find(ready.begin(), ready.end(), cfg_.stream_first) != ready.end()) ctx = cfg_.stream_first;
        beat_load_ = owed_[ctx].front();
        beat_index_ = beat_load_->delivered;
      }
    }
    if (beat_load_) {
      top_->s_axis_load_tvalid = 1;
      set_half(top_->s_axis_load_tdata, beat_load_->data[beat_index_]);
      top_->s_axis_load_tid = beat_load_->ctx;
      top_->s_axis_load_tlast = beat_load_->last[beat_index_];
      top_->s_axis_load_tuser = beat_load_->user[beat_index_];
    } else {
      top_->s_axis_load_tvalid = 0;
      set_half(top_->s_axis_load_tdata, random_half());
      top_->s_axis_load_tid = pick(4);
      top_->s_axis_load_tlast = chance(0.5);
      top_->s_axis_load_tuser = pick(65536);
    }
  }

  RobEntry* find_rob(int ctx, int rob) {
    for (auto& entry : rob_[ctx]) {
      if (entry.rob == rob) return &entry;
    }
    return nullptr;
  }

  void check_load_done() {
    const uint32_t done = top_->ld_done;
    const int ctx = get_field(done, kDoneCtx);
    RobEntry* entry = find_rob(ctx, get_field(done, kDoneRob));
    if (entry == nullptr || entry->kind != Kind::kLoad) {
      fail("load write for no live load in the reorder buffer", ctx);
      return;
    }
    Load& load = *entry->load;
    if (load.squashed || !load.live) fail("load write for a dead load", ctx);
    if (load.written >= 2) {
      fail("third beat written for one load", ctx);
      return;
    }
    const int half = load.written;
    if (static_cast<int>(top_->ld_wr_half) != half || static_cast<int>(get_field(done, kDoneGrp)) != half)
      fail("load beat written to the wrong half", ctx);
    if (static_cast<int>(top_->ld_wr_pd) != load.pd) fail("load beat written to the wrong register", ctx);
    if (get_half(top_->ld_wr_data) != load.data[half]) fail("load beat data mismatch", ctx);
    if (get_field(done, kDoneFlags) != 0) fail("load done carries flags", ctx);
    const uint16_t user = load.user[half];
    if (get_field(done, kDoneExc) != (user != 0 ? 1u : 0u)) fail("load fault bit mismatch", ctx);
    if (user != 0 && static_cast<int>(get_field(done, kDoneLane)) != __builtin_ctz(user))
      fail("load fault slot mismatch", ctx);
    regs_[load.pd][half] = load.data[half];
    if (load.held[half]) --held_left_;
    ++load.written;
    ++stats_.load_beats;
    if (cycle_ >= cfg_.measure_from && cycle_ < cfg_.measure_to) ++stats_.window_load_beats;
    if (load.written == 2) {
      entry->done_cycle = cycle_;
      entry->trap = (load.user[0] | load.user[1]) != 0;
      --queued_loads_[ctx];
    }
  }

  void check_store_request(bool granted) {
    const int pd = top_->st_rd_pd;
    const int ctx = pd / kStoreRegs;
    if (pd >= kLoadPdBase) {
      fail("store read of a register no store names");
      return;
    }
    // the store being read is the oldest one not yet read, and every older op is a store already read
    RobEntry* found = nullptr;
    for (auto& older : rob_[ctx]) {
      if (older.kind == Kind::kStore && older.store_reads < 2) {
        found = &older;
        break;
      }
      if (older.kind != Kind::kStore) break;
    }
    if (found == nullptr) {
      fail("store read while an older op is not a store that has read its register", ctx);
      return;
    }
    RobEntry& entry = *found;
    if (entry.pa0 != pd) {
      fail("store read of another store's register", ctx);
      return;
    }
    if (static_cast<int>(top_->st_rd_half) != entry.store_reads) {
      fail("store read of the wrong half", ctx);
      return;
    }
    if (!granted) return;
    if (entry.store_reads == 0) {
      store_expect_.push_back({ctx, 0, entry.store_data[0]});
      store_expect_.push_back({ctx, 1, entry.store_data[1]});
      if (&entry != &rob_[ctx].front()) ++stats_.chained_stores;
      if (entry.behind_other) ++stats_.held_stores;
      last_store_rob_[ctx] = entry.rob;
      last_store_valid_[ctx] = true;
      last_store_committed_[ctx] = false;
    }
    ++entry.store_reads;
    entry.last_read_cycle = cycle_;
    st_rsp_valid_ = true;
    st_rsp_pd_ = pd;
    st_rsp_half_ = top_->st_rd_half;
  }

  void check_store_done() {
    const uint32_t done = top_->st_done;
    const int ctx = get_field(done, kDoneCtx);
    RobEntry* found = nullptr;
    for (auto& older : rob_[ctx]) {
      if (older.kind != Kind::kStore) break;
      if (older.done_cycle < 0) {
        found = &older;
        break;
      }
    }
    if (found == nullptr) {
      fail("store done for no issued store", ctx);
      return;
    }
    RobEntry& entry = *found;
    if (static_cast<int>(get_field(done, kDoneRob)) != entry.rob) fail("store done reorder index", ctx);
    if (get_field(done, kDoneGrp) != 1 || get_field(done, kDoneFlags) != 0 || get_field(done, kDoneExc) != 0)
      fail("store done bundle fields", ctx);
    if (entry.store_reads != 2 || entry.last_read_cycle != cycle_ - 1 || entry.done_cycle >= 0)
      fail("store done not in the cycle after its second read", ctx);
    entry.done_cycle = cycle_;
    --queued_stores_[ctx];
  }

  void check_store_beat() {
    if (store_expect_.empty()) {
      fail("store beat with no store issued");
      return;
    }
    const StoreBeat expect = store_expect_.front();
    store_expect_.pop_front();
    if (static_cast<int>(top_->m_axis_store_tid) != expect.ctx) fail("store beat tid", expect.ctx);
    if (top_->m_axis_store_tlast != (expect.half == 1)) fail("store beat tlast", expect.ctx);
    if (get_half(top_->m_axis_store_tdata) != expect.data) fail("store beat data", expect.ctx);
    ++stats_.store_beats;
    if (expect.half == 1) ++stats_.stores;
    if (cycle_ >= cfg_.measure_from && cycle_ < cfg_.measure_to) ++stats_.window_store_beats;
  }

  // the cycles before a scripted trap's flush, and the flush cycle itself
  bool grant_hold_cycle(uint32_t flush_bits) const {
    if (flush_bits != 0) return true;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (rob_[ctx].empty() || trap_pending_[ctx]) continue;
      const RobEntry& front = rob_[ctx].front();
      if (front.trap && front.done_cycle >= 0 && cycle_ + cfg_.flush_grant_hold >= front.done_cycle + 2) return true;
    }
    return false;
  }

  // beats of other contexts that had landed, with their loads dispatched, when the flush came
  void mark_held_beats(const bool flush_now[kCtxN]) {
    if (held_left_ > 0) fail("held beats not written before the next flush");
    held_left_ = 0;
    held_started_ = false;
    held_flush_cycle_ = cycle_;
    const int64_t settled = cycle_ - kLandSettle;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (flush_now[ctx]) continue;
      for (auto& entry : rob_[ctx]) {
        if (!entry.load || entry.load->dispatch_cycle > settled) continue;
        Load& load = *entry.load;
        for (int beat = load.written; beat < load.delivered; ++beat) {
          load.held[beat] = load.arrive_cycle[beat] <= settled;
          if (load.held[beat]) ++held_left_;
        }
      }
    }
    if (held_left_ > 0) {
      ++stats_.held_flushes;
      stats_.held_beats += held_left_;
    }
  }

  // with the flushed context's entries gone, the held beats are written back to back, from the
  // cycle after the flush, or from the one after that when a landing read must come first
  void check_held_write(bool hold_grants) {
    if (cycle_ <= held_flush_cycle_) return;
    if (hold_grants) {
      ++stats_.held_cut;
      held_left_ = 0;
      return;
    }
    const bool write = top_->ld_done_valid;
    if (!held_started_) {
      if (write) {
        held_started_ = true;
        ++(cycle_ == held_flush_cycle_ + 1 ? stats_.held_first_next : stats_.held_first_second);
      } else if (cycle_ >= held_flush_cycle_ + 2) {
        fail("no load write two cycles after a flush with other beats held");
        held_left_ = 0;
      }
    } else if (!write) {
      fail("load write gap after a flush with other beats held");
      held_left_ = 0;
    }
  }

  void step(bool allow_write) {
    bool trap_now[kCtxN] = {};
    bool flush_now[kCtxN] = {};
    uint32_t flush_bits = 0;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      flush_now[ctx] = flush_next_[ctx];
      if (flush_now[ctx]) flush_bits |= 1u << ctx;
      if (!trap_pending_[ctx] && !flush_now[ctx] && !rob_[ctx].empty()) {
        const RobEntry& front = rob_[ctx].front();
        trap_now[ctx] = front.done_cycle >= 0 && front.done_cycle < cycle_ && front.trap;
      }
    }

    const bool hold_grants = cfg_.flush_grant_hold > 0 && grant_hold_cycle(flush_bits);
    if (cfg_.flush_grant_hold > 0 && flush_bits != 0) mark_held_beats(flush_now);

    top_->rst_n = 1;
    top_->flush = flush_bits;
    top_->ld_wr_gnt = 0;
    top_->st_rd_gnt = 0;
    top_->eval();

    // reorder heads as registered state
    uint32_t head = static_cast<uint32_t>(rng_()) & 0xffff;
    uint32_t head_valid = 0;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (!rob_[ctx].empty()) {
        head_valid |= 1u << ctx;
        head &= ~(0xfu << (4 * ctx));
        head |= static_cast<uint32_t>(rob_[ctx].front().rob) << (4 * ctx);
      }
    }
    top_->rob_head = head;
    top_->rob_head_valid = head_valid;

    // queue room is decoded from registers, so it is checked against the model before rename
    if (first_after_reset_) {
      if (!top_->s_axis_load_tready) fail("load tready low in the first cycle after reset");
      if (top_->ld_room != 0xf || top_->st_room != 0xf) fail("queue room low in the first cycle after reset");
    }
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (queued_loads_[ctx] < kUnitQueueDepth && !((top_->ld_room >> ctx) & 1))
        fail("ld_room low with free load queue entries", ctx);
      if (queued_stores_[ctx] < kUnitQueueDepth && !((top_->st_room >> ctx) & 1))
        fail("st_room low with free store queue entries", ctx);
    }

    // core writes and load notes
    top_->ld_note_valid = 0;
    top_->ld_note_live = 0;
    top_->ld_note_seq = 0;
    top_->st_note_valid = 0;
    top_->st_note_live = 0;
    top_->m_axis_index_tready = 1;
    // the bench writes no indexed op, so no packet is owed and no credit returns
    top_->ix_note_valid = 0;
    top_->ix_note_live = 0;
    top_->index_credit = 0;
    top_->rob_wait = 0;
    top_->rob_wait_valid = 0;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (allow_write && may_write(ctx)) generate_op(ctx, flush_now[ctx]);
    }
    first_after_reset_ = false;

    drive_rename(trap_now, flush_now);
    drive_load_stream();
    drive_check_stream();
    top_->m_axis_store_tready = chance(cfg_.p_tready);
    if (st_rsp_valid_) {
      set_half(top_->st_rd_data, regs_[st_rsp_pd_][st_rsp_half_]);
      st_rsp_valid_ = false;
    } else {
      set_half(top_->st_rd_data, random_half());
    }
    top_->eval();

    // scheduler grants
    const bool ld_req = top_->ld_wr_req;
    const bool st_req = top_->st_rd_req;
    if (top_->ld_wr_aged != (ld_req && ld_wait_ >= kAgeLimit)) fail("ld_wr_aged wrong");
    if (top_->st_rd_aged != (st_req && st_wait_ >= kAgeLimit)) fail("st_rd_aged wrong");
    const bool ld_gnt =
        ld_req && !hold_grants && (chance(cfg_.p_ld_gnt) || (top_->ld_wr_aged && chance(0.5)));
    const bool st_gnt = st_req && (chance(cfg_.p_st_gnt) || (top_->st_rd_aged && chance(0.5)));
    if (ld_gnt && top_->ld_wr_aged) ++stats_.aged_grants;
    if (st_gnt && top_->st_rd_aged) ++stats_.aged_grants;
    top_->ld_wr_gnt = ld_gnt;
    top_->st_rd_gnt = st_gnt;
    top_->eval();
    ld_wait_ = (ld_req && !ld_gnt) ? ld_wait_ + 1 : 0;
    st_wait_ = (st_req && !st_gnt) ? st_wait_ + 1 : 0;

    // observe
    if (top_->ld_done_valid != (ld_req && ld_gnt)) fail("ld_done without a granted write");
    if (held_left_ > 0) check_held_write(hold_grants);
    if (top_->ld_done_valid) check_load_done();
    if (st_req) check_store_request(st_gnt);
    if (top_->st_done_valid) check_store_done();
    if (top_->m_axis_store_tvalid && top_->m_axis_store_tready) check_store_beat();

    const bool load_fire = top_->s_axis_load_tvalid && top_->s_axis_load_tready;
    if (cycle_ >= cfg_.measure_from && cycle_ < cfg_.measure_to && top_->s_axis_load_tvalid &&
        !top_->s_axis_load_tready)
      ++stats_.window_ready_low;
    if (load_fire) {
      Load& load = *beat_load_;
      if (load.last[beat_index_] != (beat_index_ == 1)) {
        ++proto_expected_[load.ctx];
        ++stats_.proto_errors;
      }
      if (load.user[beat_index_] != 0) ++stats_.faults;
      load.arrive_cycle[beat_index_] = cycle_;
      ++load.delivered;
      if (load.delivered == 2) owed_[load.ctx].pop_front();
      beat_load_.reset();
    }
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if ((top_->err_ldproto >> ctx) & 1) ++proto_seen_[ctx];
    }
    if (check_ctx_ >= 0 && top_->s_axis_check_tready) checks_owed_[check_ctx_].pop_front();
    if (top_->m_axis_index_tvalid) fail("index beat with no indexed op");

    clock();

    // commit, trap and rollback at the end of the cycle
    const int64_t now = cycle_ - 1;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (flush_now[ctx]) {
        flush_next_[ctx] = false;
        queued_loads_[ctx] = 0;
        queued_stores_[ctx] = 0;
      }
      if (trap_pending_[ctx] && now >= ack_cycle_[ctx]) trap_pending_[ctx] = false;
      if (trap_now[ctx]) {
        ++stats_.traps;
        for (auto& entry : rob_[ctx]) {
          if (entry.load) {
            entry.load->squashed = true;
            ++stats_.squashed_loads;
            if (entry.load->dispatch_cycle <= now - kLandSettle) {
              for (int beat = entry.load->written; beat < entry.load->delivered; ++beat) {
                if (entry.load->arrive_cycle[beat] <= now - kLandSettle) ++stats_.trap_beats_queued;
              }
            }
          }
          if (entry.kind == Kind::kStore) {
            if (entry.store_reads > 0) fail("issued store squashed", ctx);
            ++stats_.squashed_stores;
          }
        }
        for (auto& op : iq_[ctx]) {
          if (op.load) {
            op.load->squashed = true;
            ++stats_.squashed_loads;
          }
        }
        // rename reuses the reorder indices from the trapping entry on
        rob_tail_[ctx] = rob_[ctx].front().rob;
        pattern_pos_[ctx] = 0;
        rob_[ctx].clear();
        iq_[ctx].clear();
        trap_pending_[ctx] = true;
        ack_cycle_[ctx] = now + 2 + pick(12);
        flush_next_[ctx] = true;
        ++stats_.flushes;
        continue;
      }
      if (!rob_[ctx].empty()) {
        const RobEntry& front = rob_[ctx].front();
        if (front.done_cycle >= 0 && front.done_cycle < now && !front.trap) {
          if (front.kind == Kind::kStore && last_store_valid_[ctx] && last_store_rob_[ctx] == front.rob)
            last_store_committed_[ctx] = true;
          rob_[ctx].pop_front();
        }
      }
    }
  }

  bool idle() const {
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (!iq_[ctx].empty() || !rob_[ctx].empty() || !owed_[ctx].empty() || trap_pending_[ctx] ||
          flush_next_[ctx])
        return false;
    }
    return store_expect_.empty() && !beat_load_;
  }

  void drain() {
    int waited = 0;
    while (!idle() && waited < kDrainLimit) {
      step(false);
      ++waited;
    }
    for (int n = 0; n < 8; ++n) step(false);
    if (!idle()) fail("traffic did not drain");
    if (top_->ld_wr_req || top_->st_rd_req || top_->m_axis_store_tvalid) fail("requests left after drain");
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      if (proto_seen_[ctx] != proto_expected_[ctx]) fail("load-protocol error count mismatch", ctx);
    }
  }
};

struct Result {
  std::string name;
  bool pass;
};

Cfg random_cfg(const std::string& name, uint64_t seed) {
  Cfg cfg;
  cfg.name = name;
  cfg.seed = seed;
  return cfg;
}

}  // namespace

int main(int argc, char** argv) {
  (void)argc;
  (void)argv;

  std::vector<Result> results;
  auto run = [&](const Cfg& cfg, auto judge) {
    Bench bench(cfg);
    bench.run();
    const Stats& stats = bench.stats();
    std::string note;
    const bool target = judge(stats, note);
    const bool pass = bench.errors() == 0 && target;
    std::printf("%s %-28s loads %lld stores %lld traps %lld squashed %lld dropped %lld proto %lld faults %lld aged %lld resets %lld%s\n",
                pass ? "PASS" : "FAIL", cfg.name.c_str(), static_cast<long long>(stats.load_beats),
                static_cast<long long>(stats.stores), static_cast<long long>(stats.traps), static_cast<long long>(stats.squashed_loads),
                static_cast<long long>(stats.dead_loads), static_cast<long long>(stats.proto_errors),
                static_cast<long long>(stats.faults), static_cast<long long>(stats.aged_grants),
                static_cast<long long>(stats.resets), note.c_str());
    if (bench.errors() != 0) std::printf("  %d errors\n", bench.errors());
    results.push_back({cfg.name, pass});
  };
  auto no_target = [](const Stats&, std::string&) { return true; };

  // mixed random traffic
  for (uint64_t seed = 1; seed <= 4; ++seed) {
    run(random_cfg("random seed " + std::to_string(seed), seed), no_target);
  }

  {
    Cfg cfg = random_cfg("slow grants and aging", 11);
    cfg.p_ld_gnt = 0.08;
    cfg.p_st_gnt = 0.08;
    run(cfg, no_target);
  }
  {
    Cfg cfg = random_cfg("flush storm", 12);
    cfg.p_fault = 0.06;
    cfg.p_other_trap = 0.08;
    cfg.p_drop = 0.1;
    cfg.p_write = 0.25;
    run(cfg, no_target);
  }
  {
    Cfg cfg = random_cfg("full queues and stalls", 13);
    cfg.p_write = 0.9;
    cfg.p_rename = 0.3;
    cfg.p_tready = 0.2;
    cfg.p_tvalid = 0.95;
    run(cfg, no_target);
  }
  {
    Cfg cfg = random_cfg("31 loads owed", 15);
    cfg.p_load = 0.9;
    cfg.p_store = 0.05;
    cfg.p_write = 0.5;
    cfg.p_tvalid = 0.3;
    cfg.p_drop = 0.2;
    run(cfg, [](const Stats& stats, std::string& note) {
      note = "  most owed " + std::to_string(stats.max_owed);
      return stats.max_owed == kMaxOwed;
    });
  }
  {
    Cfg cfg = random_cfg("reset in mid-traffic", 14);
    cfg.p_reset = 1.0 / 700;
    cfg.p_write = 0.25;
    run(cfg, no_target);
  }

  // throughput with every beat live and every grant immediate
  auto throughput = [&](const std::string& name, bool loads, int contexts, double floor) {
    Cfg cfg;
    cfg.name = name;
    cfg.seed = 21 + contexts;
    cfg.cycles = 3000;
    for (int ctx = 0; ctx < kCtxN; ++ctx) cfg.ctx_on[ctx] = ctx < contexts;
    cfg.p_write = 1.0;
    cfg.iq_write_limit = kIqAfull;
    cfg.p_load = loads ? 1.0 : 0.0;
    cfg.p_store = loads ? 0.0 : 1.0;
    cfg.p_drop = 0.0;
    cfg.p_fault = 0.0;
    cfg.p_tlast_error = 0.0;
    cfg.p_other_trap = 0.0;
    cfg.p_tvalid = 1.0;
    cfg.p_tready = 1.0;
    cfg.p_ld_gnt = 1.0;
    cfg.p_st_gnt = 1.0;
    cfg.p_rename = 1.0;
    cfg.measure_from = 500;
    cfg.measure_to = 2500;
    run(cfg, [loads, floor, &cfg](const Stats& stats, std::string& note) {
      const double window = static_cast<double>(cfg.measure_to - cfg.measure_from);
      const double rate = (loads ? stats.window_load_beats : stats.window_store_beats) / window;
      char text[96];
      std::snprintf(text, sizeof(text), "  rate %.3f beats/cycle (floor %.2f), tready low %lld", rate, floor,
                    static_cast<long long>(stats.window_ready_low));
      note = text;
      return rate >= floor && (!loads || stats.window_ready_low == 0);
    });
  };
  throughput("load rate, four contexts", true, 4, 0.98);
  throughput("load rate, one context", true, 1, 0.98);
  throughput("store rate, four contexts", false, 4, 0.98);
  throughput("store rate, one context", false, 1, 0.98);

  // scripted op kinds on every beat and grant at once
  auto scripted = [&](const std::string& name, uint64_t seed, int contexts, const std::string& pattern, int latency,
                      int span, auto judge) {
    Cfg cfg;
    cfg.name = name;
    cfg.seed = seed;
    cfg.cycles = 6000;
    for (int ctx = 0; ctx < kCtxN; ++ctx) cfg.ctx_on[ctx] = ctx < contexts;
    cfg.p_write = 1.0;
    cfg.iq_write_limit = kIqAfull;
    cfg.pattern = pattern;
    cfg.other_latency = latency;
    cfg.other_latency_span = span;
    cfg.p_drop = 0.0;
    cfg.p_fault = 0.0;
    cfg.p_tlast_error = 0.0;
    cfg.p_tvalid = 1.0;
    cfg.p_tready = 1.0;
    cfg.p_ld_gnt = 1.0;
    cfg.p_st_gnt = 1.0;
    cfg.p_rename = 1.0;
    run(cfg, judge);
  };
  auto counts = [](const Stats& stats) {
    return "  chained " + std::to_string(stats.chained_stores) + " held " + std::to_string(stats.held_stores) +
           " wrap " + std::to_string(stats.wrap_cases) + " squashed stores " + std::to_string(stats.squashed_stores);
  };
  scripted("stores behind other ops", 41, 2, "SSOSSLSOOS", 3, 27, [&](const Stats& stats, std::string& note) {
    note = counts(stats);
    return stats.held_stores >= 200 && stats.chained_stores >= 200;
  });
  scripted("store index wrap", 42, 1, "S" + std::string(16, 'O') + "S", 20, 10,
           [&](const Stats& stats, std::string& note) {
             note = counts(stats);
             return stats.wrap_cases >= 50;
           });
  scripted("flush between chained stores", 43, 2, "SSSTSSSOSS", 3, 4, [&](const Stats& stats, std::string& note) {
    note = counts(stats) + " traps " + std::to_string(stats.traps);
    return stats.traps >= 50 && stats.squashed_stores >= 100 && stats.chained_stores >= 100;
  });

  // early beats of a held context stay in its own landing area
  {
    Cfg cfg;
    cfg.name = "landing isolation";
    cfg.seed = 31;
    cfg.cycles = 3000;
    cfg.p_write = 1.0;
    cfg.iq_write_limit = kIqDepth;
    cfg.p_load = 1.0;
    cfg.p_store = 0.0;
    cfg.p_drop = 0.0;
    cfg.p_fault = 0.0;
    cfg.p_tlast_error = 0.0;
    cfg.p_other_trap = 0.0;
    cfg.p_tvalid = 1.0;
    cfg.p_tready = 1.0;
    cfg.p_ld_gnt = 1.0;
    cfg.p_st_gnt = 1.0;
    cfg.p_rename = 1.0;
    cfg.load_limit[3] = 8;
    cfg.hold_until[3] = 2600;
    cfg.measure_from = 500;
    cfg.measure_to = 2500;
    run(cfg, [&cfg](const Stats& stats, std::string& note) {
      const double rate = stats.window_load_beats / static_cast<double>(cfg.measure_to - cfg.measure_from);
      char text[96];
      std::snprintf(text, sizeof(text), "  rate %.3f beats/cycle, tready low %lld", rate,
                    static_cast<long long>(stats.window_ready_low));
      note = text;
      return rate >= 0.98 && stats.window_ready_low == 0;
    });
  }

  // one context traps with its load writes queued while the others stream loads; grants are
  // withheld before each flush so that the write-request buffer is full when it comes
  auto flush_held = [&](const std::string& name, uint64_t seed, int contexts, const std::string& trapping,
                        int hold, double trapping_write) {
    Cfg cfg;
    cfg.name = name;
    cfg.seed = seed;
    cfg.cycles = 6000;
    for (int ctx = 0; ctx < kCtxN; ++ctx) {
      cfg.ctx_on[ctx] = ctx < contexts;
      cfg.ctx_pattern[ctx] = "L";
    }
    cfg.ctx_pattern[0] = trapping;
    cfg.ctx_p_write[0] = trapping_write;
    cfg.stream_first = 0;
    cfg.flush_grant_hold = hold;
    cfg.p_write = 1.0;
    cfg.iq_write_limit = kIqAfull;
    cfg.other_latency = 40;
    cfg.other_latency_span = 8;
    cfg.p_drop = 0.0;
    cfg.p_fault = 0.0;
    cfg.p_tlast_error = 0.0;
    cfg.p_tvalid = 1.0;
    cfg.p_tready = 1.0;
    cfg.p_ld_gnt = 1.0;
    cfg.p_st_gnt = 1.0;
    cfg.p_rename = 1.0;
    run(cfg, [](const Stats& stats, std::string& note) {
      note = "  flushes with beats held " + std::to_string(stats.held_flushes) + ", held beats " +
             std::to_string(stats.held_beats) + ", first write +1 " + std::to_string(stats.held_first_next) +
             " +2 " + std::to_string(stats.held_first_second) + ", cut " + std::to_string(stats.held_cut) +
             ", trapping context's beats queued " + std::to_string(stats.trap_beats_queued);
      return stats.held_flushes >= 80 && stats.trap_beats_queued >= 300;
    });
  };
  flush_held("flush with writes queued, 2", 51, 2, "TLLLLLLLLL", 10, 0.25);
  flush_held("flush with writes queued, 4", 52, 4, "TLLLLLLLLL", 10, 0.25);

  int passed = 0;
  int failed = 0;
  for (const auto& result : results) (result.pass ? passed : failed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
