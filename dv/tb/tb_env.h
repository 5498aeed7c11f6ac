#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "jv_model.h"
#include "jv_regs.h"
#include "tb_core.h"
#include "tb_placement.h"

// the block's sizes, overridden together with the RTL's for a reduced build
#ifndef JV_PREG_N
#define JV_PREG_N 160
#endif

class Vjv_top;
class VerilatedContext;

namespace tb {

constexpr int kArchRegs = 32;
constexpr int kPhysRegs = JV_PREG_N;
constexpr int kSharedRegs = kPhysRegs - kCtx * kArchRegs - 2 * kCtx;  // free at reset less the reserves
constexpr int kRobEntries = 16;
constexpr int kIndexCredit = 4;
constexpr int kReserve = 2;

// placement rule held to when +placement_rule= names neither; the other rule is still modelled and reported
constexpr PlacementRule kPlacementRuleDefault = PlacementRule::kBank;

struct GroupEvent {
  int unit;  // 0 fma_in, 1 fma_out, 2 cvt_in
  int64_t cycle;
  int ctx;
  unsigned tag;
  int group;
};

// the index packet owed for an indexed op written on the issue port
struct IndexOwed {
  unsigned tag = 0;
  unsigned vb = 0;
  bool pair = false;
  bool taken = false;     // issue_mark said taken, legal
  bool squashed = false;  // flushed before it retired
  bool got = false;       // the whole packet arrived
  bool is_void = false;
  int beats = 0;
  int64_t first_cycle = -1;
  int64_t last_cycle = -1;
  uint32_t data[4][8] = {};
};

struct LoadOwed {
  int ctx;
  jv::Beat beat[2];
  int next;
  int64_t earliest;
  bool wrong_last;
  bool live;  // accepted and not squashed, so its beats are written to the register file
  unsigned tag;
  std::shared_ptr<IndexOwed> index;  // LDX: its beats follow its index packet
};

struct CheckOwed {
  uint32_t mask;
  int64_t earliest;
  unsigned tag;
  std::shared_ptr<IndexOwed> index;  // STX: its check follows its index packet
};

struct StoreExpect {
  jv::Beat beat[2];
  uint16_t known;
  unsigned tag;
};

struct Packet {
  uint32_t word[2][8];
  int64_t cycle;             // beat 1
  int64_t first_cycle = -1;  // beat 0
};

struct ApbTxn {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  unsigned strb = 0xf;
  bool check = true;
  std::function<void(uint32_t, bool, int64_t)> done;
};

// an entry the rename mirror expects in a context's reorder buffer
struct RobEntry {
  bool live = false;
  jv::Op op{};
  int pd[2] = {-1, -1};
  int src[5] = {-1, -1, -1, -1, -1};  // pa0, pa1, pb, pc0, pc1
  int64_t disp_cycle = -1;
  int64_t last_done = -1;
  int64_t last_beat = -1;
  int64_t fma_start = -1;  // group 0 on fma_in
  bool trap_en = false;
  bool dump = false;
  uint64_t seq = 0;
  uint32_t ld_data[2][8] = {};
};

enum PhysState { PHYS_FREE, PHYS_MAPPED, PHYS_PENDING };

struct Abort {};

struct Renamable {
  ScriptOp op;
  unsigned rm = 0;
  unsigned ldseq = 0;
  bool trap_en = false;
  uint32_t ld_data[2][8] = {};
};

struct ApbRecord {
  unsigned cause, tag, element, flags;
};

// one bank half of a convert group's result, from the cycle it left the unit to its register-file write
struct CvtResult {
  int ctx = 0;
  unsigned tag = 0;
  int group = 0;
  int pd = -1;
  int half = 0;
  int64_t left = -1;
  int64_t written = -1;  // direct write or drain
  bool dropped = false;  // its register returned to the free list first
};

struct FmaWriteback {
  int64_t cycle;
  int ctx;
  unsigned tag;
  int group;
  int pd;
};

struct DispRecord {
  int64_t cycle;
  unsigned tag;
  unsigned opcode;
  int pd[2];
  int src[5];  // pa0, pa1, pb, pc0, pc1
};

// a granted store or index read, which drives its read port in the grant cycle
struct MemRead {
  int64_t cycle;
  int pd;
  int half;
};

class Env {
 public:
  Env(VerilatedContext* context, Vjv_top* top, const std::string& name, uint64_t seed);

  // time
  int64_t cycle = 0;
  void step();
  void run(int64_t cycles);
  bool run_until(const std::function<bool()>& done, int64_t timeout, const char* what);
  void reset(int cycles);
  bool drain(int64_t timeout = 400000);
  bool quiet() const;
  void dump_regs(unsigned ctx_mask = 0xf);
  void final_checks();

  // apb
  void apb_write(uint32_t addr, uint32_t data, unsigned strb = 0xf);
  void apb_read(uint32_t addr, std::function<void(uint32_t, bool, int64_t)> done = nullptr);
  uint32_t apb_read_wait(uint32_t addr, bool* slverr = nullptr);
  void apb_write_wait(uint32_t addr, uint32_t data, unsigned strb = 0xf, bool* slverr = nullptr);
  void set_ctrl(int ctx, unsigned weight, bool trap_en, unsigned rm);
  void set_weights(unsigned w0, unsigned w1, unsigned w2, unsigned w3);
  bool apb_idle() const { return apb_queue_.empty() && apb_phase_ == 0; }
  bool apb_start_in_reset = false;

  // test hooks: after the agents drive the inputs, and after the outputs are sampled, in every cycle reset included
  std::function<void()> on_drive;
  std::function<void()> on_sample;
  Vjv_top* dut() const { return top_; }
  bool apb_setup_in_reset() const { return apb_setup_now_; }

  // reporting
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void measure(const char* format, ...) __attribute__((format(printf, 2, 3)));
  int errors = 0;
  std::string name;
  uint64_t seed;
  Rng rng;

  // agents
  Core core[kCtx];
  bool contract_break_ok[kCtx] = {};  // core_contract assertion expected for this context
  int64_t max_cycles = 3000000;
  int64_t hang_cycles = 30000;
  void push(int ctx, const ScriptOp& op) { core[ctx].script.push_back(op); }
  void manual_ack(int ctx) { manual_ack_[ctx] = true; }

  // load-store unit
  double load_gap_prob = 0.0;
  double store_ready_prob = 1.0;
  bool load_random_order = true;
  bool load_hold[kCtx] = {};
  bool check_hold[kCtx] = {};   // hold the context's store checks
  int check_delay_max = 0;      // extra random cycles before each check may be sent
  bool index_hold[kCtx] = {};   // return no index credit for the context
  int credit_delay_max = 6;     // cycles from an index beat to its credit pulse
  size_t checks_owed(int ctx) const { return check_owed_[ctx].size(); }
  // a check for a context with no store op waiting for one, sent after the checks owed before it
  void inject_check(int ctx, uint32_t mask);
  int index_credit_mirror(int ctx) const { return credit_mirror_[ctx]; }
  Profile load_profile[kCtx] = {};
  size_t loads_owed(int ctx) const { return owed_[ctx].size(); }
  int beats_owed(int ctx) const;
  bool store_mid_packet() const { return store_beat0_valid_ >= 0; }
  bool load_beat_pending() const;

  // observed state
  bool trap_valid(int ctx) const { return (port_trap_valid_ >> ctx) & 1; }
  bool afull(int ctx) const { return (port_afull_ >> ctx) & 1; }
  bool rst_n() const { return rst_n_; }
  unsigned ctrl_weight[kCtx];
  bool ctrl_trap_en[kCtx] = {};
  unsigned ctrl_rm[kCtx] = {};
  uint32_t turn_limit[kCtx];

  // statistics
  int64_t traps[kCtx] = {};
  int64_t retired[kCtx] = {};
  std::vector<int64_t> retire_cycles[kCtx];
  std::vector<int64_t> flush_cycles[kCtx];
  std::vector<ApbRecord> trap_records[kCtx];
  int64_t fma_in_count = 0;
  int64_t fma_in_first = -1;
  int64_t fma_in_last = -1;
  int64_t fma_slots[kCtx] = {};
  uint32_t fma_slots_read[kCtx] = {};  // FMA_SLOTS as final_checks read it
  int64_t spilled[kCtx] = {};          // results that rename placed outside bank r mod 4
  // every register half a convert group writes: its select cycle and its write cycle less the direct write cycle
  std::vector<std::pair<int64_t, int>> cvt_write_log[kCtx];
  int64_t cvt_in_count[kCtx] = {};
  int64_t cvt_selected = 0;      // convert selects on the scheduler's group event
  int64_t cvt_squashed = 0;      // of those, dropped by a flush before or as they reach the unit
  int64_t load_requests = 0;     // cycles with a load-write request
  int64_t mark_groups = 0;       // groups that entered the lanes with fma_mark high in the next cycle
  int64_t mark_expected = 0;     // of the groups checked, those whose sources call for the mark
  int64_t mark_checked = 0;
  int64_t mark_undecided = 0;    // a source word the mirror has not seen, and no known lane marked
  int64_t mark_flushed = 0;      // the group's context flushed in the mark cycle
  int64_t hold_checked = 0;      // FMA grants whose select hold was compared with the register data
  int64_t hold_expected = 0;     // of those, trap-enabled ops predicted to overflow
  int64_t committed_words = 0;   // destination words of committed ops compared with the model
  int64_t buffer_reads = 0;      // register-file reads of a half whose convert result waits in a write buffer
  int64_t buffer_kept = 0;       // halves of committed results waiting in a write buffer at their context's flush
  // convert groups of an urgent CVT.N (oldest entry, trap enabled, O254 in a source word), and of those the ones
  // selected while another context's oldest FMA op, not yet issued, had been oldest for eight cycles and reads the
  // bank of the group's source
  int64_t urgent_cvt_groups = 0;
  int64_t urgent_cvt_meets = 0;
  int64_t urgent_fma_ops = 0;  // FMA ops that had been oldest for eight cycles when group 0 was read
  std::vector<std::pair<int64_t, int>> slot_events;  // cycle, context; one per slot
  int64_t last_fma_in[kCtx];
  int64_t late_writes = 0;
  int load_latency_worst = -1;   // load beat accepted to its register write
  int load_stall_worst = 0;      // consecutive cycles with a load beat valid and not ready
  int64_t ld_done_count[kCtx] = {};  // scripted ops written after their planned cycle
  int cvt_checked = 0;
  int cvt_worst = -1;
  int cvt_late = 0;
  int cvt_excused = 0;
  bool convert_strict = false;  // the bound holds for every chained group, with no allowance
  int trap_latency_worst = -1;
  int trap_latency_count = 0;
  int rob_peak[kCtx] = {};
  int regs_peak[kCtx] = {};
  int free_min = kPhysRegs;
  int64_t free_empty_cycles = 0;
  int contract_hits[kCtx] = {};      // core_contract assertion reports
  int contract_reached[kCtx] = {};   // writes made with afull high
  int64_t dropped[kCtx] = {};
  int64_t accepted[kCtx] = {};
  int64_t ambiguous[kCtx] = {};      // written in a trap cycle: squashed or discarded
  int64_t discarded[kCtx] = {};
  int64_t ldproto_beats[kCtx] = {};
  int64_t last_ldproto_cycle[kCtx];
  int64_t afull_cycles[kCtx] = {};
  int64_t load_beats_accepted = 0;
  int64_t store_beats_sent = 0;
  int64_t checks_sent = 0;
  int64_t index_beats = 0;
  int64_t index_packets = 0;
  int64_t void_packets = 0;
  int64_t index_checked = 0;     // retired indexed ops whose packet data was compared with the model
  int64_t retire_stores = 0;
  int64_t marks_checked = 0;
  int64_t mark_counts[4] = {};   // write-cycle marks seen: taken, dropped, discarded, illegal
  int credit_low = 4;            // lowest credit mirror at a packet's first beat
  std::vector<std::shared_ptr<IndexOwed>> index_log[kCtx];  // every index packet owed, in write order
  std::vector<std::pair<int64_t, uint32_t>> check_log[kCtx];  // every check sent: cycle, mask
  std::vector<unsigned> check_tag_log[kCtx];                   // the tag of its store, beside check_log

  // per-op logs of cycle and tag, cleared at reset
  std::vector<std::pair<int64_t, unsigned>> write_log[kCtx];   // every write on the issue port
  std::vector<std::pair<int64_t, unsigned>> disp_log[kCtx];    // rename cycle of every dispatched op
  std::vector<std::pair<int64_t, unsigned>> retire_log[kCtx];
  std::vector<std::pair<int64_t, int>> trap_latency_log[kCtx];  // trap_valid rise, latency as checked
  std::vector<Packet> store_log[kCtx];                          // every store packet, in stream order
  std::vector<std::pair<int64_t, int64_t>> load_beat_log[kCtx];  // beat accepted, beat written, for live LDs
  std::vector<int64_t> ack_log[kCtx];                           // trap_ack driven with a record pending
  int beats_queued_at_flush[kCtx] = {};  // accepted beats of live LDs not yet written when the last flush came
  // write-buffer logs, kept only while log_buffer is set, and cleared at reset
  bool log_buffer = false;
  std::vector<CvtResult> cvt_results;
  std::vector<FmaWriteback> fma_writebacks;
  std::vector<DispRecord> disp_records[kCtx];
  std::vector<MemRead> mem_reads;
  int64_t late_drains = 0;      // committed convert halves written after their op's commit
  int64_t dropped_results = 0;  // committed convert halves whose register was freed before their drain
  int64_t drain_reads = 0;      // reads of a row on the port that drains it in the same cycle
  bool check_convert_latency = true;
  bool check_trap_latency = true;
  int free_count() const;
  int committed_phys(int ctx, int arch) const { return cmap_[ctx][arch]; }
  int rob_count(int ctx) const;
  int held_count(int ctx) const;

  // monitor entry points, called from the bound checker
  void on_disp(int ctx, int rob, int opcode, int rm, int pd0, int pd1, int pa0, int pa1, int pb,
               int pc0, int pc1, int ldseq, int scalar, int tag);
  void on_xtag(int unit, int ctx, int rob, int group, int pd);
  void on_done(int port, int ctx, int rob, int group, int flags, int exc, int lane);
  void on_vrf_write(int port, int row, const uint32_t* data);
  void on_cvt_out(int pd, int group, int kind, const uint32_t* data);
  void on_vrf_read(int port, int row);
  void on_state(int head, int head_valid, int flush, int accept, int select);
  void on_ld_wr(int pd, int half, int gnt);
  void on_st_rd(int pd, int half);
  void on_mark(int mark);
  void on_fail(const char* what, int ctx);
  int select_hold_expected(int ctx, int rob);

  jv::Model model;

  // register placement, checked against the rule chosen by +placement_rule=bank or +placement_rule=allowance
  PlacementRule placement_rule = kPlacementRuleDefault;
  PlacementModel placement{kCtx, kPhysRegs, kArchRegs, kReserve};

 private:
  struct PendingWrite {
    bool valid = false;
    ScriptOp op;
    unsigned rm_csr = 0;
    bool trap_en = false;
    bool trap_valid = false;
    bool ev_accept = false;
    unsigned ldseq = 0;
    LoadOwed* owed = nullptr;
    jv::Beat beat[2];
    unsigned mark = 0;
    std::shared_ptr<IndexOwed> index;
  };
  struct Xtag {
    int unit, ctx, rob, group, pd;
  };
  struct Done {
    int port, ctx, rob, group, flags, exc, lane;
  };
  struct Disp {
    int ctx, rob, opcode, rm, pd0, pd1, pa0, pa1, pb, pc0, pc1, ldseq, scalar, tag;
  };

  void drive();
  void sample();
  void process();
  void reset_agents();
  void init_mirror();
  void drive_cores();
  void drive_load();
  void drive_check();
  void drive_index();
  void handle_check_beat();
  void handle_index_beat();
  void check_index_retire(int ctx, const jv::Op& op);
  void replay(int ctx);
  void drive_apb();
  void resolve_writes();
  void handle_flush(int ctx);
  void handle_retire(int ctx, unsigned tag, unsigned flags);
  bool convert_half_waiting(int pd, int half) const;
  void release_buffered(int pd);
  void handle_trap(int ctx);
  void handle_disp(const Disp& d);
  void handle_xtag(const Xtag& x);
  int expected_mark(const RobEntry& e, int group) const;
  bool predicted_overflow(const RobEntry& e) const;
  void check_mark();
  void handle_done(const Done& d);
  void handle_store_beat();
  void handle_load_beat();
  void handle_apb();
  void record_writes();
  void apply_apb_write(const ApbTxn& txn);
  bool ctx_quiet(int ctx) const;
  bool trap_moving(int ctx) const;
  void compare_stores(int ctx);
  bool expected_reg(uint32_t addr, uint32_t* value, bool* slverr, std::string* what);
  void make_beats(int ctx, const ScriptOp& op, jv::Beat* beat);

  VerilatedContext* context_;
  Vjv_top* top_;
  bool rst_n_ = false;
  int64_t reset_end_ = 0;
 public:
  int64_t reset_end() const { return reset_end_; }
  std::vector<GroupEvent> group_events;
  std::vector<int> free_at_flush;

 private:
  bool manual_ack_[kCtx] = {};

  // inputs driven this cycle
  bool wr_en_[kCtx] = {};
  ScriptOp wr_op_[kCtx];
  bool ack_[kCtx] = {};

  // outputs sampled this cycle
  unsigned port_afull_ = 0xf;
  unsigned port_trap_valid_ = 0;
  unsigned prev_trap_valid_ = 0;
  int64_t trap_change_[kCtx] = {};
  bool load_ready_ = false;
  bool store_valid_ = false;
  bool store_ready_ = false;
  bool apb_ready_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;
  unsigned retire_valid_ = 0;
  uint32_t retire_tag_ = 0;
  uint32_t retire_flags_ = 0;
  unsigned trap_cause_ = 0;
  uint32_t trap_tag_ = 0;
  uint32_t trap_element_ = 0;
  uint32_t trap_flags_ = 0;
  uint32_t store_word_[8] = {};
  unsigned retire_store_ = 0;
  unsigned issue_mark_ = 0;
  bool check_valid_ = false;
  bool check_ready_ = false;
  int check_ctx_ = 0;
  bool index_valid_ = false;
  bool index_ready_ = false;
  uint32_t index_word_[8] = {};
  int index_tid_ = 0;
  bool index_last_ = false;
  bool index_void_ = false;
  int store_tid_ = 0;
  bool store_last_ = false;

  // monitor events this cycle
  std::vector<Xtag> xtags_;
  std::vector<Done> dones_;
  struct VrfWrite {
    int port, row;
    uint32_t data[8];
  };
  std::vector<VrfWrite> vrf_writes_;
  struct CvtOut {
    int pd, group, kind;
    uint32_t data[16];
  };
  std::vector<CvtOut> cvt_outs_;
  std::vector<Disp> disps_;
  unsigned flush_mask_ = 0;
  unsigned accept_mask_ = 0;
  unsigned head_ = 0;
  unsigned head_valid_ = 0;
  unsigned prev_head_ = 0;
  unsigned prev_head_valid_ = 0;
  int64_t oldest_since_[kCtx] = {};
  int64_t prev_oldest_since_[kCtx] = {};
  struct HeadSeen {
    int64_t cycle = -1;
    bool valid[kCtx] = {};
    int rob[kCtx] = {};
    uint64_t seq[kCtx] = {};
    int64_t since[kCtx] = {};
  };
  HeadSeen head_seen_[64];
  void count_urgent_meet(const RobEntry& e, int ctx, int rob, int group, int64_t select);
  bool state_seen_ = false;

  // writes waiting one cycle for the flush that would squash them
  PendingWrite pending_[kCtx];

  // load-store unit
  std::deque<LoadOwed> owed_[kCtx];
  int64_t load_count_[kCtx] = {};
  bool load_valid_ = false;
  int load_ctx_ = 0;
  int store_beat0_valid_ = -1;
  int64_t store_beat0_cycle_ = -1;
  uint32_t store_beat0_[8] = {};
  std::deque<StoreExpect> store_expect_[kCtx];
  std::deque<Packet> store_got_[kCtx];
  std::deque<CheckOwed> check_owed_[kCtx];
  std::deque<std::shared_ptr<IndexOwed>> index_owed_[kCtx];  // packets not yet complete, in write order
  std::deque<std::shared_ptr<IndexOwed>> index_live_[kCtx];  // taken indexed ops not yet retired
  int index_beat_[kCtx] = {};                                // beats of the current packet so far
  int credit_mirror_[kCtx] = {};
  std::deque<int64_t> credit_due_[kCtx];
  // the check and credit timing draw from their own generator, so the other agents see the same sequence
  Rng lsu_rng_;

  // apb
  std::deque<ApbTxn> apb_queue_;
  int apb_phase_ = 0;
  ApbTxn apb_cur_;

  // rename mirror
  std::deque<Renamable> renamable_[kCtx];
  std::deque<int> rob_order_[kCtx];
  RobEntry rob_[kCtx][kRobEntries];
  int cmap_[kCtx][kArchRegs];
  int smap_[kCtx][kArchRegs];
  PhysState phys_[kPhysRegs];
  int phys_owner_[kPhysRegs];
  int64_t phys_free_since_[kPhysRegs];
  int64_t fma_wb_[kPhysRegs];
  uint32_t phys_data_[kPhysRegs][16];  // contents written since the register was allocated
  uint16_t phys_written_[kPhysRegs];
  bool accrued_unknown_[kCtx] = {};
  bool ctx_quiet_prev_[kCtx] = {};
  int64_t ctx_quiet_change_[kCtx] = {};
  int64_t last_drop_cycle_[kCtx];
  bool drop_seen_[kCtx] = {};
  bool ldproto_seen_[kCtx] = {};
  bool ldproto_unknown_[kCtx] = {};
  bool chkproto_seen_[kCtx] = {};
  int64_t last_chkproto_cycle_[kCtx] = {};
  bool apb_setup_now_ = false;
  int sim_errors_ = 0;
  std::deque<int64_t> beat_times_[kCtx];
  int load_stall_run_ = 0;
  RobEntry committing_[kCtx];
  bool committing_valid_[kCtx] = {};
  int64_t committing_since_[kCtx] = {};
  uint64_t disp_seq_ = 0;
  uint64_t last_fma_key_[kCtx] = {};
  uint64_t last_cvt_key_[kCtx] = {};
  int64_t last_cvt_select_[kCtx] = {};
  int64_t cvt_select_at_[64] = {};
  unsigned select_mask_ = 0;

  // early overflow mark of the group that entered the lanes in the cycle before
  bool mark_ = false;
  bool mark_entered_ = false;
  int mark_ctx_ = 0;
  int mark_want_ = 0;  // 1 marked, 0 not, -1 undecided
  int mark_tag_ = 0;
  int mark_group_ = 0;
  struct LoadWrite {
    int pd, half, gnt;
  };
  std::vector<LoadWrite> ld_wr_;
  void handle_load_requests();
  std::deque<int64_t> cvt_selects_[kCtx];  // selected, not yet entered or squashed
  void handle_cvt_selects();
  void handle_cvt_outs();
  void retire_cvt_selects();
  struct CvtWrite {
    int ctx;
    int row;
    int64_t select;
    int64_t written;
    uint64_t seq;
    int result;  // index in cvt_results, or -1
    // the convert unit's output for a half that missed its direct write, which the register's readers get from
    // the write buffer until the drain
    bool buffered = false;
    uint32_t data[8] = {};
  };
  bool read_word(int pd, int word, uint32_t* value) const;
  // a committed convert half not yet written, with the model's words for it
  struct OwedHalf {
    int pd, half, ctx;
    unsigned tag;
    int arch;
    uint16_t known;
    uint32_t word[8];
  };
  std::vector<OwedHalf> owed_halves_;
  uint64_t retired_seq_[kCtx] = {};
  std::vector<std::pair<int, int>> vrf_reads_;  // port, row
  std::deque<CvtWrite> cvt_writes_[8];
  bool buffer_could_be_full(int port, int64_t t) const;
  int64_t read_busy_cycle_[64] = {};
  unsigned read_busy_[64] = {};
  int64_t trapped_since_[kCtx] = {};  // flush cycle of a trap with no op of the handler queued since, or -1
  uint32_t limit_seen_[kCtx] = {};
  int64_t limit_change_[kCtx] = {};
  std::vector<PlacementTake> placement_done_;
  int64_t invariant_fails_seen_ = 0;
  void check_placement();
  bool ctrl_write_pending_ = false;
  ApbTxn ctrl_write_;
  void apply_ctrl(const ApbTxn& txn);
  bool trace_ = false;
  bool ports_only_ = false;  // no bound checkers, as in the gate-level build
  void trace_cycle();
  int64_t disp_count_ = 0;
  int64_t done_count_ = 0;
  int64_t vrf_write_count_ = 0;
  int64_t store_packets_ = 0;
  int64_t progress_ = 0;
  int64_t weight_change_ = -100;
};

extern Env* g_env;

// trap-isolation stimulus: context 0 streams FMAW ops and one of them overflows, contexts 1 to 3 run below their
// share or backlogged
struct IsolationCase {
  unsigned weight[4] = {1, 1, 1, 1};  // the first kCtx are used
  bool backlogged = false;
  int ack_delay = 0;  // cycles from the trap record to the core's acknowledge
  int trap_op = 100;  // index of the overflowing op in context 0's stream
  int phase = 0;      // extra cycles before contexts 1 to 3 start
  bool paced_chain = false;  // below share: context 3's chain written at 5/4 of its share period, not at once
  int turn_limit = -1;      // TURN_LIMIT of context 0 written before the run, -1 to keep the reset value
  int limit_rewrite = -1;   // TURN_LIMIT written again this many cycles after context 0's flush, -1 for none
  int limit_rewritten = 0;  // the value written then
  int stream_ops = 300;     // FMAW ops of context 0
  uint16_t overflow_bf16 = 0x7e40;  // every element of va and vb of the trapping op
  // context 1 alone beside context 0 runs a dependent FMAW/CVT.N chain of this many ops, written as fast as the
  // contract allows, and the registers are loaded one context at a time
  int chain_ops = 0;
  bool together = false;  // context 0's first op written with context 1's first, not five cycles ahead
  // context 0 writes FMA.VV/FMAW.VV pairs instead of the FMAW stream, each FMA.VV this many cycles after the
  // previous write, 0 for the stream
  int pair_gap = 0;
  // context 0 writes a dependent FMAW chain on v0:v1 instead, with all sources of group 0 in bank 0, each op this
  // many cycles after the previous write, 0 for the stream
  int dependent_gap = 0;
};

// commit-cycle shift of contexts 1 to 3 between the runs without and with the trap in context 0
struct IsolationShift {
  int64_t earliest = 0;
  int64_t latest = 0;
  int64_t ctx_earliest[kCtx] = {};
  int64_t ctx_latest[kCtx] = {};
  int64_t earliest_at[kCtx] = {};  // trap-free commit cycle of those ops, counted from the trap record
  int64_t latest_at[kCtx] = {};
  int moved[kCtx] = {};        // commits of the context that moved
  int first_moved[kCtx] = {};  // the first of them, its move and its trap-free cycle from the trap record
  int64_t first_move[kCtx] = {};
  int64_t first_move_at[kCtx] = {};
  int beyond[kCtx] = {};  // commits that moved by more than 4 cycles, and the first of them as above
  int first_beyond[kCtx] = {};
  int64_t first_beyond_move[kCtx] = {};
  int64_t first_beyond_at[kCtx] = {};
  uint32_t slots_clean[kCtx] = {};  // FMA_SLOTS at the end of each run
  uint32_t slots_trapped[kCtx] = {};
  int64_t spilled_clean[kCtx] = {};  // results placed outside bank r mod 4 in each run
  int64_t spilled_trapped[kCtx] = {};
  // convert result halves written one cycle after their direct write cycle and later, in each run, and those
  // written with another delay in the trap run
  int drained_next_clean[kCtx] = {};
  int drained_later_clean[kCtx] = {};
  int drained_next_trapped[kCtx] = {};
  int drained_later_trapped[kCtx] = {};
  int drain_changed[kCtx] = {};
};
IsolationShift isolation_shift(Env& e, const IsolationCase& setup);

// tests kept in other files register themselves here
struct TestEntry {
  const char* name;
  void (*run)(Env&);
  const char* plusarg;  // for the unit checkers, for example to expect a broken core contract
};
std::vector<TestEntry>& registered_tests();
struct TestRegistrar {
  TestRegistrar(const char* name, void (*run)(Env&), const char* plusarg = nullptr) {
    registered_tests().push_back(TestEntry{name, run, plusarg});
  }
};

}  // namespace tb
