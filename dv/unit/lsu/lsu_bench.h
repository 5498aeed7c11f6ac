#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "jv_lsu_model.h"
#include "lsu_env.h"

namespace lsutb {

using jv::lsu::Access;
using jv::lsu::Fate;
using jv::lsu::Kind;
using jv::lsu::MemOp;
using jv::lsu::Mode;

constexpr int kCtx = jv::lsu::kContexts;
constexpr int kBeatWords = jv::env::kBeatWords;
constexpr int kAfullWrites = 3;
constexpr int kLookupPorts = jv::env::kLookupPorts;

// load-store registers, offsets within the unit's APB window
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegStatus = 0x004;
constexpr uint32_t kRegIrqEnable = 0x008;
constexpr uint32_t kRegTlbInval = 0x00C;
constexpr uint32_t kRegTlbInvalVpnLo = 0x010;
constexpr uint32_t kRegTlbInvalVpnHi = 0x014;
constexpr uint32_t kTlbInvalPage = 0x100;
constexpr uint32_t kBlockId = 0x4A4C0100;
constexpr uint32_t kRegError = 0x00;
constexpr uint32_t kRegStoreErrorInfo = 0x04;
constexpr uint32_t kRegStoreErrorAddrLo = 0x08;
constexpr uint32_t kRegStoreErrorAddrHi = 0x0C;
constexpr uint32_t kRegLoadOps = 0x10;
constexpr uint32_t kRegStoreOps = 0x14;
constexpr uint32_t kRegReadBeats = 0x18;
constexpr uint32_t kRegWriteBeats = 0x1C;
constexpr uint32_t kRegTlbMisses = 0x20;
constexpr uint32_t kErrorOverflow = 0x01;
constexpr uint32_t kErrorIndex = 0x02;
constexpr uint32_t kErrorWrite = 0x04;
constexpr uint32_t kErrorWriteLookup = 0x08;
constexpr uint32_t kErrorStoreProtocol = 0x10;
constexpr uint32_t kStoreErrorVirtual = 0x100;
constexpr uint32_t kStoreErrorValid = 0x80000000u;
inline uint32_t context_reg(int ctx, uint32_t reg) { return 0x100 + 0x40 * static_cast<uint32_t>(ctx) + reg; }

using Beat = jv::env::Beat;

// the DUT's inputs, driven once per cycle before evaluation
struct Drive {
  bool rst_n = false;
  bool req_wr_en[kCtx] = {};
  MemOp req_op[kCtx];
  int req_mark[kCtx] = {};
  int req_tag[kCtx] = {};

  bool index_valid = false;
  Beat index_data{};
  int index_id = 0;
  bool index_last = false;
  bool index_void = false;
  bool check_ready = false;
  bool load_ready = false;
  bool store_valid = false;
  Beat store_data{};
  int store_id = 0;
  bool store_last = false;

  bool retire_valid[kCtx] = {};
  bool retire_store[kCtx] = {};
  bool trap_valid[kCtx] = {};
  bool trap_ack[kCtx] = {};

  jv::env::AxiIn axi;
  jv::env::WalkIn walk;
  jv::env::ApbIn apb;
};

// the DUT's outputs, sampled after evaluation
struct Sample {
  bool afull[kCtx] = {};
  bool full[kCtx] = {};
  bool index_ready = false;
  bool index_credit[kCtx] = {};
  bool check_valid = false;
  uint32_t check_mask = 0;
  int check_id = 0;
  bool load_valid = false;
  Beat load_data{};
  int load_id = 0;
  bool load_last = false;
  uint32_t load_user = 0;
  bool store_ready = false;

  jv::env::AxiOut axi;
  jv::env::WalkOut walk;
  jv::env::ApbOut apb;
  bool irq = false;
};

// the Verilated DUT behind Drive and Sample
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

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  int below(int n) { return n > 0 ? static_cast<int>(engine_() % static_cast<uint64_t>(n)) : 0; }
  int range(int lo, int hi) { return lo + below(hi - lo + 1); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && static_cast<double>(engine_() >> 11) * 0x1.0p-53 < p); }

 private:
  std::mt19937_64 engine_;
};

// one op of a core's script: a memory op written to the unit, or a vector-unit op that only
// retires or traps in program order
struct ScriptOp {
  bool memory = true;
  MemOp op;
  int64_t at = -1;             // earliest write cycle
  Fate fate = Fate::kTaken;    // taken unless the trap window discards it
  int other_latency = 1;       // vector-unit op: cycles from write to done
  bool other_trap = false;
  bool held = false;           // vector-unit op done only when a hook releases it
  bool after_previous = false; // written only once every older op of the context has retired or trapped
};

struct Cfg {
  std::string name;
  uint64_t seed = 1;
  bool ctx_on[kCtx] = {true, true, true, true};
  double p_write = 0.5;
  int64_t max_cycles = 200000;

  // vector unit
  double p_load_ready = 0.8;
  double p_check_ready = 1.0;   // the vector unit keeps the check stream ready outside reset
  double p_index_start = 0.5;
  double p_index_beat = 0.8;
  double p_store_issue = 0.7;
  double p_store_beat = 0.8;
  int retire_delay_max = 3;
  int trap_window_max = 4;        // cycles from trap_valid rising to trap_ack
  bool pause_in_trap = false;     // the core writes nothing while trap_valid is high

  jv::env::MemoryConfig memory;
  jv::env::WalkerConfig walker;
  int64_t index_hold_until[kCtx] = {};  // no index packet of the context starts before this cycle

  double p_reset = 0.0;
  bool apb_after_reset = false;   // an APB read of the ID register completing in the first cycle after every reset
  bool break_contract = false;    // the cores ignore almost-full and write into full queues
  bool check_registers = true;    // error bits, store-error record, counters and idle bits after the drain

};

struct Stats {
  int64_t ar_count = 0;
  int64_t aw_count = 0;
  int64_t walks = 0;
  int64_t walks_port[kLookupPorts] = {};
  int64_t traps = 0;
  int64_t loads_checked = 0;
  int64_t stores_retired = 0;
  int64_t resets = 0;
  int64_t max_pending_stores = 0;
  int64_t void_packets = 0;
  int64_t squashed_mid_packet = 0;
  int64_t bytes_compared = 0;
  int64_t read_errors = 0;
  int64_t write_errors = 0;
  int64_t reversed_walks = 0;     // answers given while an older walk of the same context was outstanding
  int64_t dead_ops = 0;
  int64_t apb_probes = 0;
};

struct Op;
using OpPtr = std::shared_ptr<Op>;

class Bench : public jv::env::BenchBase {
 public:
  explicit Bench(const Cfg& cfg);
  ~Bench();

  // address space and memory set-up, before run
  jv::lsu::LsuModel& model() { return model_; }
  void poison_read(uint64_t pa);
  void poison_write(uint64_t pa);
  std::deque<ScriptOp>& script(int ctx) { return script_[ctx]; }

  // hooks called every cycle before the inputs are driven
  std::vector<std::function<void(Bench&)>> hooks;

  void run();          // reset, scripts to the end, drain, registers
  void check_registers();
  uint32_t expect_error[kCtx] = {};   // error bits a directed test provokes beyond those the bench tracks
  void inject_index_beat(int ctx, bool last, bool is_void);  // a beat of no packet, next free cycle
  void inject_store_beats(int ctx);                          // two store beats of no store
  void reset(int cycles);
  void step() override;
  void apb_start(bool write, uint32_t addr, uint32_t data, int strobe = 0xF);  // non-blocking

  int errors() const;
  const Stats& stats() const { return stats_; }
  bool first_cycle_after_reset() const { return first_after_reset_; }
  const Sample& out() const { return out_; }
  Rng& rng() { return rng_; }
  Cfg& cfg() { return cfg_; }

  // directed-test probes
  void release_held(int ctx, bool trap);
  int index_beats_sent(int ctx) const;            // beats of the packet in flight of ctx, -1 if none
  bool walk_in_flight(int ctx, uint64_t vpn) const;
  const jv::env::AxiMemory& memory() const { return memory_; }
  std::vector<int64_t> load_beat_cycles;
  std::vector<int> load_beat_ctx;
  std::vector<std::pair<int, uint64_t>> walk_log;  // (context and port, VPN) of each walk request
  std::vector<int> ar_elements;                    // elements served by each matched read
  std::vector<std::pair<int, int64_t>> index_packet_log;  // context and last-beat cycle of each packet
  std::vector<int64_t> store_lifetimes;            // check to last write response of each written store

 private:
  Cfg cfg_;
  Rng rng_;
  std::unique_ptr<Dut> dut_;
  jv::lsu::LsuModel model_;
  jv::env::AxiMemory memory_;
  jv::env::Walker walker_;
  Drive in_;
  Sample out_;
  uint64_t assertion_base_ = 0;
  Stats stats_;

  // cores
  std::deque<ScriptOp> script_[kCtx];
  int afull_writes_[kCtx] = {};
  int64_t trap_ack_at_[kCtx] = {};
  bool trap_active_[kCtx] = {};
  bool first_after_reset_ = false;

  // vector unit
  std::deque<OpPtr> program_[kCtx];     // taken ops and vector-unit ops, oldest first, not yet retired
  std::deque<OpPtr> load_pos_[kCtx];    // loads owed beats, every fate
  std::deque<OpPtr> check_pos_[kCtx];   // stores owed a check, every fate
  std::deque<OpPtr> index_pos_[kCtx];   // LDX and STX owed an index packet, every fate
  std::vector<OpPtr> ar_loads_[kCtx];   // loads of the context in program order, for their reads
  std::set<std::pair<size_t, size_t>> read_states_[kCtx];  // (load, reads made) consistent so far
  std::set<std::pair<size_t, size_t>> read_closure(int ctx) const;
  int index_credit_[kCtx] = {};
  int index_credit_max_ = 0;
  struct IndexPacket {
    OpPtr op;
    std::deque<Beat> beats;
    bool is_void = false;
    int sent = 0;
  };
  IndexPacket index_tx_[kCtx];
  int index_beat_ctx_ = -1;
  std::deque<std::pair<int, Beat>> store_stream_;  // context and beat, two per store
  int store_beat_parity_ = 0;
  bool index_hold_ = false;
  bool store_hold_ = false;
  int load_beat_index_[kCtx] = {};

  // memory
  jv::env::WriteCheck writes_;
  int pending_stores_[kCtx] = {};
  std::map<uint64_t, int64_t> check_cycle_;       // context and tag of a clean live store, and its check cycle

  // register expectations since the last reset
  uint32_t load_ops_[kCtx] = {};
  uint32_t tlb_misses_[kCtx] = {};
  uint32_t error_bits_[kCtx] = {};
  std::deque<std::pair<int, Beat>> stray_index_;
  bool stray_active_ = false;

  // the pages each context and lookup port may walk
  std::set<uint64_t> walk_pages_[kCtx][kLookupPorts];

  bool apb_probe_ = false;

  void drive_cores();
  void drive_vector_unit();
  void observe();
  void observe_load_beat();
  void observe_check();
  void observe_read_request(int ctx, uint64_t block, int beats);
  void observe_write_response(const jv::env::WriteTxn& txn, bool error);
  void observe_walk_request(int ctx, int port, uint64_t vpn);
  void retire_and_trap(int ctx);
  void trap(int ctx);
  void issue_stores(int ctx);
  void check_fault_mask(const Op& op, uint32_t mask, const char* what);
  void clear_after_reset();
  bool idle() const override;
  void trace() const;
  bool trace_ = false;
  bool pending_reported_ = false;
};

struct Op {
  uint64_t serial = 0;
  int ctx = 0;
  bool memory = true;
  MemOp op;
  Fate fate = Fate::kTaken;
  jv::lsu::Plan plan;
  int64_t written = 0;
  bool squashed = false;

  // vector-unit op
  int64_t done_at = 0;
  bool other_trap = false;
  bool held = false;

  // streams
  int beats = 0;
  Beat beat[2]{};
  uint32_t user = 0;
  int64_t beat_cycle = -1;
  bool check_seen = false;
  uint32_t check_mask = 0;
  bool issued = false;
  int64_t retire_at = -1;
  size_t ar_index = 0;

  bool live() const { return fate == Fate::kTaken && !squashed; }
  bool dead() const { return fate != Fate::kTaken; }
  bool indexed() const { return memory && op.mode == Mode::kIndexed; }
  int index_beats() const { return op.word ? 2 : 4; }
};

// physical page of a context's own data page, spread so that neighbours are not adjacent
uint64_t private_ppn(int ctx, uint64_t vpn);
MemOp unit_op(Kind kind, uint64_t base);
MemOp strided_op(Kind kind, bool word, uint64_t base, int32_t stride);
MemOp indexed_op(Kind kind, bool word, uint64_t base, const std::vector<uint32_t>& index);
void random_data(Rng& rng, MemOp* op);

}  // namespace lsutb
