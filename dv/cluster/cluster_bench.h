#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "jv_lsu_model.h"
#include "jv_model.h"
#include "lsu_env.h"
#include "tb_core.h"

namespace cltb {

using jv::env::Beat;
using jv::lsu::Fate;
using jv::lsu::Kind;
using jv::lsu::MemOp;
using jv::lsu::Mode;

constexpr int kCtx = jv::lsu::kContexts;
constexpr uint32_t kLsuWindow = 0x1000;

// the cluster's inputs, driven once per cycle before evaluation
struct Drive {
  bool rst_n = false;
  bool wr_en[kCtx] = {};
  uint64_t op[kCtx] = {};
  uint64_t base[kCtx] = {};
  uint32_t stride[kCtx] = {};
  bool trap_ack[kCtx] = {};
  jv::env::AxiIn axi;
  jv::env::WalkIn walk;
  jv::env::ApbIn apb;
};

// the cluster's outputs, sampled after evaluation
struct Sample {
  bool afull[kCtx] = {};
  bool trap_valid[kCtx] = {};
  unsigned trap_cause[kCtx] = {};
  unsigned trap_tag[kCtx] = {};
  unsigned trap_element[kCtx] = {};
  unsigned trap_flags[kCtx] = {};
  bool retire_valid[kCtx] = {};
  unsigned retire_tag[kCtx] = {};
  unsigned retire_flags[kCtx] = {};
  jv::env::AxiOut axi;
  jv::env::WalkOut walk;
  jv::env::ApbOut apb;
  bool irq = false;
};

// the ports between jv_top and jv_lsu at one clock edge, from the bound monitors
struct Inner {
  bool top_seen = false;
  bool lsu_seen = false;
  unsigned wr_en = 0;
  unsigned mark = 0;
  bool load = false;
  Beat load_data{};
  int load_ctx = 0;
  bool load_last = false;
  uint32_t load_user = 0;
  bool check = false;
  uint32_t check_mask = 0;
  int check_ctx = 0;
  bool store = false;
  int store_ctx = 0;
  bool index = false;
  int index_ctx = 0;
  bool index_last = false;
  bool index_void = false;
  unsigned credit = 0;
  unsigned req_wr_en = 0;
  unsigned req_full = 0;
  unsigned req_afull = 0;
};
Inner& inner_edge();

class Dut {
 public:
  virtual ~Dut() = default;
  virtual void apply(const Drive& drive) = 0;
  virtual void eval() = 0;
  virtual void sample(Sample* sample) = 0;
  virtual void clock() = 0;
  virtual uint64_t assertion_errors() = 0;
};
std::unique_ptr<Dut> make_dut(uint64_t seed);
void command_args(int argc, char** argv);  // plusargs for the bound checkers

// one op of a core's script: the op word with its operands, and what the load-store unit makes of
// it; indices are those the script placed in the index register
struct ClusterOp {
  tb::ScriptOp script;
  MemOp mem;
  bool after_previous = false;  // written only once every older op of the context has retired or trapped
};

ClusterOp op_ld(unsigned vd, uint64_t base);
ClusterOp op_st(unsigned va, uint64_t base);
ClusterOp op_lds(bool word, unsigned vd, uint64_t base, int32_t stride);
ClusterOp op_sts(bool word, unsigned va, uint64_t base, int32_t stride);
ClusterOp op_ldx(bool word, unsigned vd, unsigned vb, uint64_t base, const uint32_t* index);
ClusterOp op_stx(bool word, unsigned va, unsigned vb, uint64_t base, const uint32_t* index);
ClusterOp op_mov(unsigned vd, unsigned va);
ClusterOp op_illegal();
bool is_memory(unsigned opcode);

struct Cfg {
  std::string name;
  uint64_t seed = 1;
  int64_t max_cycles = 400000;
  double p_write = 0.6;
  int ack_delay_max = 6;
  bool break_contract[kCtx] = {};
  jv::env::MemoryConfig memory;
  jv::env::WalkerConfig walker;
  bool check_registers = true;
};

struct Stats {
  int64_t retires = 0;
  int64_t traps = 0;
  int64_t memory_traps = 0;
  int64_t illegal_traps = 0;
  int64_t loads_checked = 0;
  int64_t stores_retired = 0;
  int64_t dead_ops = 0;
  int64_t lost_ops = 0;
  int64_t resets = 0;
  int64_t bytes_compared = 0;
  int64_t first_cycle_writes = 0;
  int64_t apb_first_cycle = 0;
  int64_t squashed_mid_packet = 0;
  int64_t index_packets = 0;
  int64_t void_packets = 0;
  int64_t peak_pending_stores = 0;  // stores with a clean check and no last write response, any context
};

class Bench : public jv::env::BenchBase {
 public:
  explicit Bench(const Cfg& cfg);
  ~Bench();

  jv::lsu::LsuModel& model() { return lsu_; }
  jv::env::AxiMemory& memory() { return memory_; }
  jv::env::Walker& walker() { return walker_; }
  // a mapping of both the model's table and the walker's view
  void map(int ctx, uint64_t vpn, uint64_t ppn, bool read, bool write);
  void unmap(int ctx, uint64_t vpn);
  // memory written before traffic, in both images
  void preload(uint64_t pa, uint8_t value);
  void poison_read(uint64_t pa);
  void poison_write(uint64_t pa);
  void push(int ctx, const ClusterOp& op);
  tb::Core& core(int ctx) { return core_[ctx]; }
  bool script_empty() const;

  std::vector<std::function<void(Bench&)>> hooks;  // every cycle before the inputs are driven
  std::function<bool(Bench&)> reset_now;            // asked before every cycle of run
  std::function<void(Bench&)> after_reset;          // scripts for the traffic after a reset of run

  void run();                  // reset, scripts to the end and drain; final_checks follows
  // W1C of load-store ERROR bits, with the store-error record cleared when bits 3:2 end clear
  void lsu_error_w1c(int ctx, uint32_t bits);
  bool walks_busy() const { return !walker_.idle(); }
  bool memory_busy() const { return !memory_.idle(); }
  int64_t last_store_beat() const { return last_store_beat_; }
  void clear_scripts();
  void reset(int cycles);
  void step() override;
  bool idle() const override;
  void final_checks();
  void apb_start(bool write, uint32_t addr, uint32_t data);
  void manual_ack(int ctx) { manual_ack_[ctx] = true; }

  int errors() const;
  const Stats& stats() const { return stats_; }
  const Sample& out() const { return out_; }
  tb::Rng& rng() { return rng_; }
  Cfg& cfg() { return cfg_; }

  uint32_t expect_lsu_error[kCtx] = {};
  uint32_t expect_top_error[kCtx] = {};
  bool irq_expected_at_end = false;

  // measurements
  std::vector<int64_t> load_beat_cycles[kCtx];
  std::vector<int64_t> retire_cycles[kCtx];
  std::vector<int64_t> trap_cycles[kCtx];
  int index_beats_in_flight(int ctx) const { return index_beat_[ctx]; }
  int index_credit(int ctx) const { return index_credit_[ctx]; }

 private:
  struct Entry {
    ClusterOp op;
    bool memory = false;
    Fate fate = Fate::kTaken;
    uint64_t serial = 0;
    jv::lsu::Plan plan;
    int64_t written = 0;
    bool squashed = false;
    int64_t squashed_at = 0;
    int beats = 0;
    Beat beat[2]{};
    uint32_t user = 0;
    std::vector<bool> read_made;
    bool index_void = false;
    bool check_clean = false;
  };
  using EntryPtr = std::shared_ptr<Entry>;
  struct Written {
    int ctx;
    ClusterOp op;
    bool discard;
    bool broke;
    int64_t cycle;
  };

  Cfg cfg_;
  tb::Rng rng_;
  std::unique_ptr<Dut> dut_;
  jv::Model vector_;
  jv::lsu::LsuModel lsu_;
  jv::env::AxiMemory memory_;
  jv::env::Walker walker_;
  Drive in_;
  Sample out_;
  uint64_t assertion_base_ = 0;
  Stats stats_;
  bool first_after_reset_ = false;
  int64_t last_store_beat_ = -1;

  tb::Core core_[kCtx];
  std::deque<ClusterOp> extra_[kCtx];      // the script's load-store side, in step with the core's script
  bool manual_ack_[kCtx] = {};
  bool prev_trap_valid_[kCtx] = {};
  std::vector<Written> written_;

  std::deque<EntryPtr> program_[kCtx];     // taken and illegal ops, oldest first, until retire or trap
  std::deque<EntryPtr> load_pos_[kCtx];    // load ops in jv_lsu owed beats
  std::deque<EntryPtr> check_pos_[kCtx];   // store ops in jv_lsu owed a check
  std::deque<EntryPtr> index_pos_[kCtx];   // indexed ops owed a packet
  std::deque<EntryPtr> reads_open_[kCtx];  // live loads whose reads may still come
  int index_beat_[kCtx] = {};
  int index_credit_[kCtx] = {};
  int64_t pending_stores_[kCtx] = {};
  jv::env::WriteCheck writes_;
  std::set<uint64_t> unknown_bytes_;       // written from register words the model does not know

  // register expectations since the last reset
  uint32_t load_ops_[kCtx] = {};
  uint32_t tlb_misses_[kCtx] = {};
  uint32_t lsu_error_[kCtx] = {};
  uint32_t top_error_[kCtx] = {};
  uint32_t trap_count_[kCtx] = {};

  bool apb_probe_ = false;

  void clear_after_reset();
  void drive_cores();
  void observe_ports();
  void observe_edge(const Inner& edge);
  void record_write(const Written& write, const Inner& edge);
  void retire(int ctx);
  void trap(int ctx);
  jv::Outcome step_model(int ctx, const Entry& entry, bool* load_known);
  void observe_read(int ctx, uint64_t block, int beats);
};

// pages and helpers shared by the tests
uint64_t data_ppn(int ctx, uint64_t vpn);
void fill_page(Bench& bench, uint64_t ppn, uint64_t seed);

}  // namespace cltb
