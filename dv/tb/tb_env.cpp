#include "tb_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vjv_top.h"
// the gate-level build has no checkers and so no dpi header
#if __has_include("Vjv_top__Dpi.h")
#include "Vjv_top__Dpi.h"
#else
#include "svdpi.h"
#endif
#include "jv_regs.h"
#include "verilated.h"

namespace tb {

Env* g_env = nullptr;

std::vector<TestEntry>& registered_tests() {
  static std::vector<TestEntry> tests;
  return tests;
}

static int dest_count(unsigned opcode) {
  switch (base_opcode(opcode)) {
    case OPC_FMAW_VV:
    case OPC_FMAW_VF:
    case OPC_CVT_W:
      return 2;
    case OPC_ST:
      return 0;
    default:
      return 1;
  }
}

static const char* op_name(unsigned opcode) {
  static const char* const names[16] = {"FMAW.VV", "FMAW.VF", "FMA.VV", "CVT.N", "CVT.W", "MOV",   "LD",    "ST",
                                        "LDS.H",   "LDS.W",   "STS.H",  "STS.W", "LDX.H", "LDX.W", "STX.H", "STX.W"};
  return opcode < 16 ? names[opcode] : "illegal";
}

// the op's name and the sources it reads
static std::string op_text(const jv::Op& op) {
  char text[64];
  unsigned opcode = base_opcode(op.opcode);
  if (opcode <= OPC_FMA_VV)
    snprintf(text, sizeof text, "%s va v%u vb v%u vc v%u", op_name(op.opcode), op.va, op.vb, op.vc);
  else if (opcode <= OPC_MOV || opcode == OPC_ST)
    snprintf(text, sizeof text, "%s va v%u", op_name(op.opcode), op.va);
  else
    snprintf(text, sizeof text, "%s", op_name(op.opcode));
  return text;
}

static bool is_fma(unsigned opcode) { return opcode <= OPC_FMA_VV; }
static bool is_cvt(unsigned opcode) { return opcode >= OPC_CVT_N && opcode <= OPC_MOV; }

static uint32_t wide_bits(const uint32_t* words, int lo, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return uint32_t(value);
}

static void set_wide_bits(uint32_t* words, int lo, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

Env::Env(VerilatedContext* context, Vjv_top* top, const std::string& test_name, uint64_t test_seed)
    : name(test_name),
      seed(test_seed),
      rng(mix_hash(test_seed, 0x7e57)),
      context_(context),
      top_(top),
      lsu_rng_(mix_hash(test_seed, 0x15c)) {
  g_env = this;
  trace_ = std::getenv("JV_TB_TRACE") != nullptr;
  ports_only_ = context->commandArgsPlusMatch("jv_ports_only")[0] != 0;
  for (int c = 0; c < kCtx; c++) {
    core[c].ctx = c;
    ctrl_weight[c] = 1;
    turn_limit[c] = JV_TURN_LIMIT_RESET;
    last_fma_in[c] = last_ldproto_cycle[c] = -1;
    last_drop_cycle_[c] = -100;
  }
  init_mirror();
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

void Env::error(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  errors++;
  if (errors <= 25) printf("ERROR [%s cycle %lld] %s\n", name.c_str(), (long long)cycle, text);
  if (errors == 25) {
    printf("ERROR [%s] too many errors, stopping\n", name.c_str());
    throw Abort();
  }
}

void Env::measure(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("measure [%s] %s\n", name.c_str(), text);
}

void Env::init_mirror() {
  for (int c = 0; c < kCtx; c++) {
    for (int r = 0; r < kArchRegs; r++) cmap_[c][r] = smap_[c][r] = kArchRegs * c + r;
    for (auto& e : rob_[c]) e = RobEntry();
    rob_order_[c].clear();
    renamable_[c].clear();
  }
  for (int p = 0; p < kPhysRegs; p++) {
    phys_[p] = p < kCtx * kArchRegs ? PHYS_MAPPED : PHYS_FREE;
    phys_owner_[p] = p < kCtx * kArchRegs ? p / kArchRegs : -1;
    phys_free_since_[p] = -100;
    fma_wb_[p] = -1;
    phys_written_[p] = 0;
    drain_owed_[p][0] = drain_owed_[p][1] = false;
  }
  for (int c = 0; c < kCtx; c++) {
    committing_valid_[c] = false;
    last_fma_key_[c] = last_cvt_key_[c] = 0;
    last_cvt_select_[c] = -1;
    cvt_selects_[c].clear();
  }
  for (auto& pending : cvt_writes_) pending.clear();
}

int Env::free_count() const {
  int n = 0;
  for (int p = 0; p < kPhysRegs; p++) n += phys_[p] == PHYS_FREE;
  return n;
}

int Env::rob_count(int ctx) const { return int(rob_order_[ctx].size()) + committing_valid_[ctx]; }

int Env::held_count(int ctx) const {
  int n = committing_valid_[ctx] ? dest_count(committing_[ctx].op.opcode) : 0;
  for (int index : rob_order_[ctx]) n += dest_count(rob_[ctx][index].op.opcode);
  return n;
}

int Env::beats_owed(int ctx) const {
  int n = 0;
  for (const auto& l : owed_[ctx]) n += 2 - l.next;
  return n;
}

bool Env::load_beat_pending() const {
  for (int c = 0; c < kCtx; c++)
    if (!owed_[c].empty()) return true;
  return false;
}

void Env::reset_agents() {
  for (int c = 0; c < kCtx; c++) {
    Core& k = core[c];
    k.script.clear();
    k.afull_writes = 0;
    k.trap_rise = -1;
    k.ack_at = -1;
    pending_[c].valid = false;
    owed_[c].clear();
    beat_times_[c].clear();
    load_count_[c] = 0;
    store_expect_[c].clear();
    store_got_[c].clear();
    check_owed_[c].clear();
    index_owed_[c].clear();
    index_live_[c].clear();
    index_log[c].clear();
    check_log[c].clear();
    check_tag_log[c].clear();
    index_beat_[c] = 0;
    credit_mirror_[c] = kIndexCredit;
    credit_due_[c].clear();
    ctrl_weight[c] = 1;
    turn_limit[c] = JV_TURN_LIMIT_RESET;
    ctrl_trap_en[c] = false;
    ctrl_rm[c] = 0;
    traps[c] = 0;
    accepted[c] = discarded[c] = ambiguous[c] = dropped[c] = 0;
    afull_cycles[c] = 0;
    cvt_in_count[c] = 0;
    fma_slots[c] = 0;
    fma_slots_read[c] = 0;
    spilled[c] = 0;
    cvt_write_log[c].clear();
    trap_records[c].clear();
    accrued_unknown_[c] = false;
    ldproto_beats[c] = 0;
    last_ldproto_cycle[c] = -1;
    trap_change_[c] = cycle;
    manual_ack_[c] = false;
    last_drop_cycle_[c] = -100;
    drop_seen_[c] = false;
    ldproto_seen_[c] = false;
    ldproto_unknown_[c] = false;
    chkproto_seen_[c] = false;
    last_chkproto_cycle_[c] = -100;
    ctx_quiet_prev_[c] = true;
    ctx_quiet_change_[c] = cycle;
    write_log[c].clear();
    disp_log[c].clear();
    retire_log[c].clear();
    trap_latency_log[c].clear();
    store_log[c].clear();
    load_beat_log[c].clear();
    ack_log[c].clear();
  }
  cvt_selected = cvt_squashed = load_requests = committed_words = 0;
  buffer_reads = buffer_kept = 0;
  load_valid_ = false;
  check_valid_ = false;
  store_beat0_valid_ = -1;
  apb_phase_ = 0;
  prev_trap_valid_ = 0;
  state_seen_ = true;
  init_mirror();
  model.reset();
}

void Env::reset(int cycles) {
  rst_n_ = false;
  reset_agents();
  for (int i = 0; i < cycles; i++) {
    apb_setup_now_ = apb_start_in_reset && i == cycles - 1;
    step();
  }
  apb_setup_now_ = false;
  rst_n_ = true;
  reset_end_ = cycle;
  progress_ = cycle;
  weight_change_ = cycle;
}

// one clock cycle: drive, settle, sample, clock edge, check
void Env::step() {
  top_->clk = 0;
  top_->eval();
  drive();
  if (on_drive) on_drive();
  top_->eval();
  sample();
  if (on_sample) on_sample();
  state_seen_ = false;
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->errorCount() != sim_errors_) {
    sim_errors_ = context_->errorCount();
    error("an assertion or $error of the design's checkers fired (see the message above)");
  }
  if (context_->gotFinish()) error("$finish called by the design or a checker");
  process();
  cycle++;
  if (cycle > max_cycles) {
    error("watchdog: test ran past %lld cycles", (long long)max_cycles);
    throw Abort();
  }
}

void Env::run(int64_t cycles) {
  for (int64_t i = 0; i < cycles; i++) step();
}

bool Env::run_until(const std::function<bool()>& done, int64_t timeout, const char* what) {
  int64_t stop = cycle + timeout;
  while (!done()) {
    if (cycle >= stop) {
      error("timeout after %lld cycles waiting for %s", (long long)timeout, what);
      return false;
    }
    step();
  }
  return true;
}

void Env::drive() {
  port_afull_ = top_->issue_afull;
  port_trap_valid_ = top_->trap_valid;
  top_->rst_n = rst_n_;
  drive_cores();
  drive_load();
  drive_check();
  drive_index();
  store_ready_ = rst_n_ && rng.chance(store_ready_prob);
  top_->m_axis_store_tready = store_ready_;
  drive_apb();
}

void Env::drive_cores() {
  uint32_t words[(kOpBits * kCtx + 31) / 32] = {};
  unsigned wr_mask = 0;
  unsigned ack_mask = 0;
  for (int c = 0; c < kCtx; c++) {
    wr_en_[c] = false;
    ack_[c] = false;
    Core& k = core[c];
    bool af = afull(c);
    if (rst_n_) {
      bool automatic = false;
      ack_[c] = core_ack(k, cycle, trap_valid(c), &manual_ack_[c], rng, &automatic);
      if (automatic && k.cfg.replay) replay(c);
      if (core_write(k, cycle, af, trap_valid(c), loads_owed(c), rng, &wr_op_[c])) {
        wr_en_[c] = true;
        if (wr_op_[c].at >= 0 && cycle > wr_op_[c].at) late_writes++;
        if (af) contract_reached[c]++;
      }
    }
    uint64_t word = wr_en_[c] ? encode_op(wr_op_[c].op) : (mix_hash(cycle, c) & ((1ull << kOpBits) - 1));
    if (wr_en_[c]) {
      uint64_t reference = jv::op_encode(wr_op_[c].op);
      if (reference != word)
        error("op word encodings differ: testbench %013llx, model %013llx", (unsigned long long)word,
              (unsigned long long)reference);
    }
    set_wide_bits(words, kOpBits * c, kOpBits, word);
    if (wr_en_[c]) wr_mask |= 1u << c;
    if (ack_[c]) ack_mask |= 1u << c;
    if (ack_[c] && rst_n_ && trap_valid(c)) ack_log[c].push_back(cycle);
  }
  top_->issue_wr_en = wr_mask;
  for (int i = 0; i < (kOpBits * kCtx + 31) / 32; i++) top_->issue_op[i] = words[i];
  top_->trap_ack = ack_mask;
}

// a trap handler that skips the trapping op and writes the rest again
void Env::replay(int c) {
  Core& k = core[c];
  unsigned tag = (uint32_t(top_->trap_tag) >> (8 * c)) & 0xff;
  size_t i = k.history.size();
  while (i > 0 && (k.history[i - 1].op.tag & 0xff) != tag) i--;
  if (i == 0) {
    error("ctx %d: trapping tag %02x is not among the ops the core wrote", c, tag);
    return;
  }
  for (size_t j = k.history.size(); j > i; j--) {
    ScriptOp s = k.history[j - 1];
    s.at = -1;
    s.force = false;
    k.script.push_front(s);
  }
  k.history.clear();
}

void Env::drive_load() {
  if (rst_n_ && !load_valid_ && !rng.chance(load_gap_prob)) {
    int pick = -1;
    int candidates[kCtx];
    int n = 0;
    for (int c = 0; c < kCtx; c++) {
      if (owed_[c].empty() || load_hold[c]) continue;
      if (owed_[c].front().next == 0 && owed_[c].front().earliest > cycle) continue;
      if (owed_[c].front().index && !owed_[c].front().index->got) continue;
      candidates[n++] = c;
    }
    if (n) {
      if (load_random_order) {
        pick = candidates[rng.below(unsigned(n))];
      } else {
        pick = candidates[0];
        for (int i = 1; i < n; i++) {
          const LoadOwed& a = owed_[candidates[i]].front();
          const LoadOwed& b = owed_[pick].front();
          if (a.earliest < b.earliest) pick = candidates[i];
        }
      }
      load_valid_ = true;
      load_ctx_ = pick;
    }
  }
  if (!rst_n_) load_valid_ = false;
  top_->s_axis_load_tvalid = load_valid_;
  if (load_valid_) {
    const LoadOwed& l = owed_[load_ctx_].front();
    const jv::Beat& b = l.beat[l.next];
    for (int i = 0; i < 8; i++) top_->s_axis_load_tdata[i] = b.word[i];
    top_->s_axis_load_tid = load_ctx_;
    top_->s_axis_load_tlast = b.last;
    top_->s_axis_load_tuser = b.fault;
  } else {
    for (int i = 0; i < 8; i++) top_->s_axis_load_tdata[i] = uint32_t(mix_hash(cycle, i, 3));
    top_->s_axis_load_tid = cycle & (kCtx - 1);
    top_->s_axis_load_tlast = cycle & 1;
    top_->s_axis_load_tuser = 0;
  }
}

// store checks: one per store op written, in write order per context, contexts in random order
void Env::drive_check() {
  if (!rst_n_) check_valid_ = false;
  if (rst_n_ && !check_valid_) {
    int candidates[kCtx];
    int n = 0;
    for (int c = 0; c < kCtx; c++) {
      if (check_owed_[c].empty() || check_hold[c]) continue;
      const CheckOwed& k = check_owed_[c].front();
      if (k.earliest > cycle || (k.index && !k.index->got)) continue;
      candidates[n++] = c;
    }
    if (n) {
      check_valid_ = true;
      check_ctx_ = candidates[lsu_rng_.below(unsigned(n))];
    }
  }
  top_->s_axis_check_tvalid = check_valid_;
  if (check_valid_) {
    top_->s_axis_check_tdata = check_owed_[check_ctx_].front().mask;
    top_->s_axis_check_tid = check_ctx_;
  } else {
    top_->s_axis_check_tdata = uint32_t(mix_hash(cycle, 7));
    top_->s_axis_check_tid = (cycle >> 1) & (kCtx - 1);
  }
}

// index packets are always accepted; each beat returns its credit after a random delay
void Env::drive_index() {
  top_->m_axis_index_tready = rst_n_;
  unsigned pulses = 0;
  for (int c = 0; c < kCtx && rst_n_; c++) {
    if (index_hold[c] || credit_due_[c].empty() || credit_due_[c].front() > cycle) continue;
    credit_due_[c].pop_front();
    credit_mirror_[c]++;
    pulses |= 1u << c;
  }
  top_->index_credit = pulses;
}

void Env::inject_check(int ctx, uint32_t mask) {
  CheckOwed k;
  k.mask = mask;
  k.earliest = cycle + 1;
  k.tag = 0x100;
  check_owed_[ctx].push_back(k);
}

void Env::handle_check_beat() {
  if (!(check_valid_ && check_ready_)) return;
  progress_ = cycle;
  CheckOwed k = check_owed_[check_ctx_].front();
  check_owed_[check_ctx_].pop_front();
  if (k.tag == 0x100) {
    // a check with no store op waiting for it sets the check-protocol error bit and is dropped
    chkproto_seen_[check_ctx_] = true;
    last_chkproto_cycle_[check_ctx_] = cycle;
    check_valid_ = false;
    return;
  }
  check_log[check_ctx_].push_back({cycle, k.mask});
  check_tag_log[check_ctx_].push_back(k.tag);
  checks_sent++;
  check_valid_ = false;
}

void Env::handle_index_beat() {
  if (!(index_valid_ && rst_n_)) return;
  progress_ = cycle;
  index_beats++;
  int c = index_tid_;
  if (index_owed_[c].empty()) {
    error("ctx %d: index beat with no indexed op owed a packet", c);
    return;
  }
  IndexOwed& x = *index_owed_[c].front();
  int k = index_beat_[c];
  if (k == 0) {
    x.first_cycle = cycle;
    x.is_void = index_void_;
    int len = x.is_void ? 1 : x.pair ? 4 : 2;
    credit_low = std::min(credit_low, credit_mirror_[c]);
    if (credit_mirror_[c] < len)
      error("ctx %d: index packet of tag %02x (%d beats) started with %d credits", c, x.tag, len, credit_mirror_[c]);
    if (!x.is_void && !x.taken)
      error("ctx %d: index packet of tag %02x is not void, but the op was not taken", c, x.tag);
    index_packets++;
    if (x.is_void) void_packets++;
  } else if (index_void_) {
    error("ctx %d: index beat %d of tag %02x has TUSER (void) set", c, k, x.tag);
  }
  credit_mirror_[c]--;
  if (credit_mirror_[c] < 0) error("ctx %d: index beat sent with no credit", c);
  credit_due_[c].push_back(cycle + 1 + lsu_rng_.range(0, credit_delay_max));
  if (x.is_void) {
    for (int i = 0; i < 8; i++)
      if (index_word_[i] != 0) error("ctx %d: void index packet of tag %02x carries data", c, x.tag);
  } else if (k < 4) {
    std::memcpy(x.data[k], index_word_, sizeof x.data[k]);
  }
  int len = x.is_void ? 1 : x.pair ? 4 : 2;
  bool last = k == len - 1;
  if (index_last_ != last)
    error("ctx %d: index beat %d of %d of tag %02x has TLAST %d", c, k, len, x.tag, int(index_last_));
  index_beat_[c]++;
  if (last) {
    x.got = true;
    x.beats = len;
    x.last_cycle = cycle;
    index_owed_[c].pop_front();
    index_beat_[c] = 0;
  }
}

// a retiring indexed op sent its index register as it stood before the op in program order
void Env::check_index_retire(int c, const jv::Op& op) {
  if (index_live_[c].empty()) {
    error("ctx %d: indexed op tag %02x retired with no index packet recorded", c, op.tag & 0xff);
    return;
  }
  std::shared_ptr<IndexOwed> x = index_live_[c].front();
  index_live_[c].pop_front();
  if (x->tag != (op.tag & 0xff)) error("ctx %d: indexed op tag %02x retired, packet of tag %02x", c, op.tag & 0xff, x->tag);
  if (!x->got || x->is_void) {
    error("ctx %d: indexed op tag %02x retired without its index packet", c, x->tag);
    return;
  }
  for (int k = 0; k < x->beats; k++) {
    const jv::Reg& r = model.reg(c, int((x->vb + unsigned(k / 2)) & 31));
    for (int i = 0; i < 8; i++) {
      int word = 8 * (k % 2) + i;
      if (!((r.known >> word) & 1)) continue;
      if (r.word[word] != x->data[k][i]) {
        error("ctx %d: index packet of tag %02x beat %d word %d = %08x, model %08x", c, x->tag, k, i,
              x->data[k][i], r.word[word]);
        return;
      }
    }
  }
  index_checked++;
}

void Env::drive_apb() {
  bool may_start = rst_n_ || apb_setup_now_;
  if (apb_phase_ == 0 && !apb_queue_.empty() && may_start) {
    apb_cur_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 1;
  }
  top_->s_apb_psel = apb_phase_ != 0;
  top_->s_apb_penable = apb_phase_ == 2;
  top_->s_apb_pwrite = apb_phase_ ? apb_cur_.write : 0;
  top_->s_apb_paddr = apb_phase_ ? apb_cur_.addr : 0;
  top_->s_apb_pwdata = apb_phase_ ? apb_cur_.wdata : 0;
  top_->s_apb_pstrb = apb_phase_ && apb_cur_.write ? apb_cur_.strb : 0;
  top_->s_apb_pprot = cycle & 7;
}

void Env::sample() {
  port_afull_ = top_->issue_afull;
  port_trap_valid_ = top_->trap_valid;
  load_ready_ = top_->s_axis_load_tready;
  store_valid_ = top_->m_axis_store_tvalid;
  for (int i = 0; i < 8; i++) store_word_[i] = top_->m_axis_store_tdata[i];
  store_tid_ = top_->m_axis_store_tid;
  store_last_ = top_->m_axis_store_tlast;
  retire_store_ = top_->retire_store;
  issue_mark_ = top_->issue_mark;
  check_ready_ = top_->s_axis_check_tready;
  index_valid_ = top_->m_axis_index_tvalid;
  for (int i = 0; i < 8; i++) index_word_[i] = top_->m_axis_index_tdata[i];
  index_tid_ = top_->m_axis_index_tid;
  index_last_ = top_->m_axis_index_tlast;
  index_void_ = top_->m_axis_index_tuser;
  apb_ready_ = top_->s_apb_pready;
  apb_rdata_ = top_->s_apb_prdata;
  apb_slverr_ = top_->s_apb_pslverr;
  retire_valid_ = top_->retire_valid;
  retire_tag_ = top_->retire_tag;
  retire_flags_ = top_->retire_flags;
  trap_cause_ = top_->trap_cause;
  trap_tag_ = top_->trap_tag;
  trap_element_ = top_->trap_element;
  trap_flags_ = top_->trap_flags;
}

bool Env::quiet() const {
  for (int c = 0; c < kCtx; c++) {
    if (!core[c].script.empty() || pending_[c].valid || model.pending(c) || trap_valid(c)) return false;
    if (!owed_[c].empty() || !store_expect_[c].empty() || !rob_order_[c].empty()) return false;
    if (!check_owed_[c].empty() || !index_owed_[c].empty() || !credit_due_[c].empty()) return false;
  }
  return apb_idle() && store_beat0_valid_ < 0 && !load_valid_ && !check_valid_;
}

// trap_valid changes in this cycle or did so within the last two
bool Env::trap_moving(int c) const {
  return trap_valid(c) != bool((prev_trap_valid_ >> c) & 1) || cycle - trap_change_[c] < 3;
}

bool Env::ctx_quiet(int c) const {
  return !pending_[c].valid && !model.pending(c) && !trap_valid(c) && renamable_[c].empty() &&
         rob_order_[c].empty();
}

void Env::process() {
  if (!rst_n_) {
    xtags_.clear();
    dones_.clear();
    vrf_writes_.clear();
    cvt_outs_.clear();
    disps_.clear();
    ld_wr_.clear();
    prev_trap_valid_ = 0;
    mark_entered_ = false;
    if (apb_phase_ == 1) apb_phase_ = 2;
    return;
  }
  if (!state_seen_ && !ports_only_) {
    error("the bound checker reported no state this cycle: jv_top_mon is not bound");
    throw Abort();
  }

  for (int c = 0; c < kCtx; c++)
    if (afull(c)) afull_cycles[c]++;
  resolve_writes();
  if (trace_) trace_cycle();

  handle_apb();

  for (int c = 0; c < kCtx; c++) {
    bool rise = trap_valid(c) && !((prev_trap_valid_ >> c) & 1);
    if (trap_valid(c) != bool((prev_trap_valid_ >> c) & 1)) trap_change_[c] = cycle;
    if (rise) handle_trap(c);
  }
  for (int c = 0; c < kCtx; c++)
    if ((flush_mask_ >> c) & 1) handle_flush(c);
  for (int c = 0; c < kCtx; c++)
    if ((retire_valid_ >> c) & 1)
      handle_retire(c, (retire_tag_ >> (8 * c)) & 0xff, (retire_flags_ >> (5 * c)) & 0x1f);
  for (int c = 0; c < kCtx; c++) {
    if (committing_valid_[c] && committing_since_[c] < cycle) {
      error("ctx %d: reorder entry of tag %02x reused by rename without a retire in the next cycle", c,
            committing_[c].op.tag & 0xff);
      committing_valid_[c] = false;
    }
  }

  // register-file writes land only in registers that are pending, except the drain of a convert
  // result that its op may have committed since it entered its write buffer
  for (auto& w : vrf_writes_) {
    vrf_write_count_++;
    auto& pending = cvt_writes_[w.port];
    for (auto& p : pending)
      if (p.written < 0 && p.row == w.row && p.select + 4 <= cycle) {
        p.written = cycle;
        cvt_write_log[p.ctx].push_back({p.select, int(cycle - p.select - 4)});
        break;
      }
    while (!pending.empty() && pending.front().written >= 0 && pending.front().written < cycle - 80)
      pending.pop_front();
    int pd = w.row * 4 + w.port / 2;
    bool drain = pd < kPhysRegs && drain_owed_[pd][w.port % 2];
    if (drain) {
      drain_owed_[pd][w.port % 2] = false;
      if (std::memcmp(w.data, drain_data_[pd][w.port % 2], sizeof w.data) != 0)
        error("drain to p%d half %d (port %d row %d) with data other than the convert result it holds", pd,
              w.port % 2, w.port, w.row);
    } else if (pd >= kPhysRegs || phys_[pd] != PHYS_PENDING) {
      error("register-file write to p%d (port %d row %d) which is %s", pd, w.port, w.row,
            pd >= kPhysRegs ? "out of range" : phys_[pd] == PHYS_FREE ? "free" : "mapped");
    }
    // only a drain meets a read of its row, which then takes the buffered result
    if (!drain && read_cycle_[w.port] == cycle && read_row_[w.port] == w.row)
      error("register-file port %d read and written at row %d in one cycle by a write other than a drain", w.port,
            w.row);
    if (pd < kPhysRegs) {
      int half = w.port % 2;
      std::memcpy(&phys_data_[pd][8 * half], w.data, sizeof w.data);
      phys_written_[pd] |= uint16_t(0xffu << (8 * half));
    }
  }

  handle_cvt_outs();
  for (auto& d : disps_) handle_disp(d);
  disps_.clear();
  handle_load_requests();
  handle_cvt_selects();
  check_mark();
  for (auto& x : xtags_) handle_xtag(x);
  xtags_.clear();
  retire_cvt_selects();
  for (auto& d : dones_) handle_done(d);
  dones_.clear();
  vrf_writes_.clear();

  int free_now = free_count();
  free_min = std::min(free_min, free_now);
  if (free_now == 0) free_empty_cycles++;
  for (int c = 0; c < kCtx; c++) {
    rob_peak[c] = std::max(rob_peak[c], rob_count(c));
    regs_peak[c] = std::max(regs_peak[c], held_count(c));
  }

  // oldest entry tracking for the trap latency
  for (int c = 0; c < kCtx; c++) {
    bool valid = (head_valid_ >> c) & 1;
    unsigned head = (head_ >> (4 * c)) & 0xf;
    bool was_valid = (prev_head_valid_ >> c) & 1;
    unsigned was_head = (prev_head_ >> (4 * c)) & 0xf;
    if (valid != was_valid || head != was_head) oldest_since_[c] = cycle;
  }
  HeadSeen& seen = head_seen_[cycle & 63];
  seen.cycle = cycle;
  for (int c = 0; c < kCtx; c++) {
    seen.rob[c] = int((head_ >> (4 * c)) & 0xf);
    seen.valid[c] = ((head_valid_ >> c) & 1) && rob_[c][seen.rob[c]].live;
    seen.seq[c] = rob_[c][seen.rob[c]].seq;
    seen.since[c] = oldest_since_[c];
  }
  prev_head_ = head_;
  prev_head_valid_ = head_valid_;

  handle_store_beat();
  handle_load_beat();
  handle_check_beat();
  handle_index_beat();
  record_writes();
  if (ctrl_write_pending_) {
    apply_ctrl(ctrl_write_);
    ctrl_write_pending_ = false;
  }

  prev_trap_valid_ = port_trap_valid_;
  for (int c = 0; c < kCtx; c++) {
    bool now = ctx_quiet(c);
    if (now != ctx_quiet_prev_[c]) ctx_quiet_change_[c] = cycle;
    ctx_quiet_prev_[c] = now;
  }

  if (!quiet() && cycle - progress_ > hang_cycles) {
    error("hang: no retire, trap, beat or write for %lld cycles", (long long)hang_cycles);
    for (int c = 0; c < kCtx; c++)
      printf("  ctx %d: script %zu, model pending %d, renamable %zu, rob %zu, loads owed %zu, stores expected %zu, "
             "checks owed %zu, index packets owed %zu, credit %d, trap %d, afull %d\n",
             c, core[c].script.size(), int(model.pending(c)), renamable_[c].size(), rob_order_[c].size(),
             owed_[c].size(), store_expect_[c].size(), check_owed_[c].size(), index_owed_[c].size(),
             credit_mirror_[c], int(trap_valid(c)), int(afull(c)));
    throw Abort();
  }
}

// one line per cycle with JV_TB_TRACE set, for reducing a failure by hand
void Env::trace_cycle() {
  printf("trace %lld:", (long long)cycle);
  for (int c = 0; c < kCtx; c++) {
    if (wr_en_[c]) printf(" w%d=%u/%02x", c, wr_op_[c].op.opcode, wr_op_[c].op.tag & 0xff);
    if ((retire_valid_ >> c) & 1) printf(" r%d=%02x", c, (retire_tag_ >> (8 * c)) & 0xff);
    if (trap_valid(c))
      printf(" t%d=%u/%02x/%u/%02x", c, (trap_cause_ >> (2 * c)) & 3, (trap_tag_ >> (8 * c)) & 0xff,
             (trap_element_ >> (5 * c)) & 0x1f, (trap_flags_ >> (5 * c)) & 0x1f);
    if (ack_[c]) printf(" a%d", c);
    if ((flush_mask_ >> c) & 1) printf(" f%d", c);
    if (afull(c)) printf(" af%d", c);
  }
  for (auto& d : disps_) printf(" d%d=%d/%02x", d.ctx, d.rob, d.tag);
  static const char* unit_name[3] = {"fi", "fo", "ci"};
  for (auto& x : xtags_) printf(" %s%d=%d.%d", unit_name[x.unit], x.ctx, x.rob, x.group);
  for (auto& d : dones_)
    if (d.port == 2) printf(" ld%d=%d.%d", d.ctx, d.rob, d.group);
  for (auto& w : vrf_writes_) printf(" vw%d.%d", w.port, w.row);
  if (load_valid_ && load_ready_)
    printf(" lb%d=%02x.%d%s", load_ctx_, owed_[load_ctx_].front().tag, owed_[load_ctx_].front().next,
           owed_[load_ctx_].front().live ? "" : "x");
  printf("\n");
}

void Env::resolve_writes() {
  for (int c = 0; c < kCtx; c++) {
    PendingWrite& p = pending_[c];
    if (!p.valid) continue;
    p.valid = false;
    bool flushed = (flush_mask_ >> c) & 1;
    bool take;
    if (p.trap_valid) {
      take = false;
      discarded[c]++;
      if (p.ev_accept) error("ctx %d: op tag %02x written while trap_valid was high was accepted", c, p.op.op.tag);
    } else if (flushed && core[c].cfg.break_contract && !p.ev_accept) {
      // a write of the trap cycle that finds the queue full is dropped, not accepted and squashed
      take = false;
      dropped[c]++;
      last_drop_cycle_[c] = cycle;
      drop_seen_[c] = true;
    } else if (flushed) {
      take = false;
      ambiguous[c]++;
    } else if (core[c].cfg.break_contract) {
      take = p.ev_accept;
      if (!take) {
        dropped[c]++;
        last_drop_cycle_[c] = cycle;
        drop_seen_[c] = true;
      }
    } else {
      take = true;
      if (!p.ev_accept && !ports_only_)
        error("ctx %d: op tag %02x from a core that keeps the contract was not accepted", c, p.op.op.tag);
    }

    // the write-cycle mark that the load-store unit keeps with the request
    if (!ports_only_ || p.trap_valid) {
      unsigned want = p.trap_valid ? 2u : !p.ev_accept ? 1u : op_illegal(p.op.op) ? 3u : 0u;
      marks_checked++;
      mark_counts[p.mark & 3]++;
      if (p.mark != want)
        error("ctx %d: issue_mark %u for tag %02x, expected %u", c, p.mark, p.op.op.tag & 0xff, want);
    }
    if (!take) continue;
    if (p.owed && !op_illegal(p.op.op)) p.owed->live = true;
    accepted[c]++;
    model.accept(c, p.op.op, p.rm_csr, p.trap_en, is_load_op(p.op.op.opcode) ? p.beat : nullptr,
                 is_store_op(p.op.op.opcode) ? p.op.check : 0);
    if (p.index && !op_illegal(p.op.op)) index_live_[c].push_back(p.index);
    if (!op_illegal(p.op.op) && !ports_only_) {
      Renamable r;
      r.op = p.op;
      r.rm = p.op.op.rm == RM_DYN ? p.rm_csr : p.op.op.rm;
      r.ldseq = p.ldseq;
      r.trap_en = p.trap_en;
      if (is_load_op(p.op.op.opcode))
        for (int b = 0; b < 2; b++) std::memcpy(r.ld_data[b], p.beat[b].word, sizeof r.ld_data[b]);
      renamable_[c].push_back(r);
    }
  }
}

void Env::handle_trap(int c) {
  progress_ = cycle;
  traps[c]++;
  ApbRecord rec;
  rec.cause = (trap_cause_ >> (2 * c)) & 3;
  rec.tag = (trap_tag_ >> (8 * c)) & 0xff;
  rec.element = (trap_element_ >> (5 * c)) & 0x1f;
  rec.flags = (trap_flags_ >> (5 * c)) & 0x1f;
  trap_records[c].push_back(rec);
  if (!model.pending(c)) {
    error("ctx %d: trap (cause %u tag %02x) with no accepted op pending", c, rec.cause, rec.tag);
  } else {
    jv::Outcome o = model.step(c);
    if (!o.trap) {
      error("ctx %d: block trapped (cause %u tag %02x element %u flags %02x) but the model retires tag %02x", c,
            rec.cause, rec.tag, rec.element, rec.flags, o.tag);
    } else {
      if (o.cause != rec.cause || o.tag != rec.tag || o.element != rec.element ||
          (o.flags_known && o.flags != rec.flags))
        error("ctx %d: trap record cause %u tag %02x element %u flags %02x, model cause %u tag %02x element %u flags %02x%s",
              c, rec.cause, rec.tag, rec.element, rec.flags, o.cause, o.tag, o.element, o.flags,
              o.flags_known ? "" : " (unknown)");
    }
  }

  // latency from the cycle the trapping entry became oldest
  if (ports_only_) return;
  bool head_valid = (prev_head_valid_ >> c) & 1;
  unsigned head = (prev_head_ >> (4 * c)) & 0xf;
  if (!head_valid) {
    error("ctx %d: trap while rob_head_valid was low in the trap cycle", c);
    return;
  }
  const RobEntry& e = rob_[c][head];
  int64_t from = oldest_since_[c];
  bool equal = true;
  for (int j = 1; j < kCtx; j++) equal = equal && ctrl_weight[j] == ctrl_weight[0];
  bool weighted = kCtx == 4 && ctrl_weight[0] == 4 && ctrl_weight[1] == 2 && ctrl_weight[2] == 1 && ctrl_weight[3] == 1;
  const char* base = "oldest";
  if (rec.cause == 3) {
    if (e.live && e.last_beat > from) from = e.last_beat;
    if (e.live && is_store_op(e.op.opcode) && e.last_done > from) from = e.last_done;
    base = "last beat or store check";
  } else if (!(equal || weighted) && e.live && e.last_done > from) {
    from = e.last_done;
    base = "last writeback";
  }
  int latency = int(cycle - from);
  trap_latency_log[c].push_back({cycle, latency});
  trap_latency_count++;
  trap_latency_worst = std::max(trap_latency_worst, latency);
  if (check_trap_latency && latency > 20)
    error("ctx %d: trap latency %d cycles from %s (cause %u tag %02x), the bound is 20", c, latency, base,
          rec.cause, rec.tag);
}

void Env::handle_flush(int c) {
  if (committing_valid_[c]) error("ctx %d: rollback while an entry reused by rename is still committing", c);
  flush_cycles[c].push_back(cycle);
  free_at_flush.push_back(free_count());
  for (int p = 0; p < kPhysRegs; p++)
    if (phys_[p] == PHYS_MAPPED && phys_owner_[p] == c) buffer_kept += drain_owed_[p][0] + drain_owed_[p][1];
  for (int index : rob_order_[c]) {
    RobEntry& e = rob_[c][index];
    for (int k = 0; k < 2; k++) {
      if (e.pd[k] < 0) continue;
      phys_[e.pd[k]] = PHYS_FREE;
      phys_owner_[e.pd[k]] = -1;
      phys_free_since_[e.pd[k]] = cycle;
      drain_owed_[e.pd[k]][0] = drain_owed_[e.pd[k]][1] = false;
    }
    e.live = false;
  }
  rob_order_[c].clear();
  renamable_[c].clear();
  for (int r = 0; r < kArchRegs; r++) smap_[c][r] = cmap_[c][r];
  for (auto& l : owed_[c]) l.live = false;
  for (auto& x : index_live_[c]) x->squashed = true;
  index_live_[c].clear();
  beats_queued_at_flush[c] = int(beat_times_[c].size());
  beat_times_[c].clear();
  // a squashed group held its place in the write buffer's count until the flush, so it counts as
  // written in the flush cycle rather than never
  for (auto& pending : cvt_writes_)
    for (auto& w : pending)
      if (w.ctx == c && w.written < 0) w.written = cycle;
}

static int dest_arch(const jv::Op& op, int k) {
  if (k >= dest_count(op.opcode)) return -1;
  return int(op.vd) + k;
}

void Env::handle_retire(int c, unsigned tag, unsigned flags) {
  progress_ = cycle;
  retired[c]++;
  retire_cycles[c].push_back(cycle);
  retire_log[c].push_back({cycle, tag});
  jv::Outcome o{};
  bool have = model.pending(c);
  if (!ports_only_) {
    const RobEntry* next = committing_valid_[c] ? &committing_[c]
                           : !rob_order_[c].empty() ? &rob_[c][rob_order_[c].front()] : nullptr;
    if (next && is_indexed_op(next->op.opcode)) check_index_retire(c, next->op);
  }
  bool retire_store = (retire_store_ >> c) & 1;
  if (retire_store) retire_stores++;
  if (!have) {
    error("ctx %d: retire of tag %02x with no accepted op pending", c, tag);
  } else {
    o = model.step(c);
    if (!o.trap && retire_store != o.is_store)
      error("ctx %d: retire of tag %02x with retire_store %d, model store %d", c, tag, int(retire_store),
            int(o.is_store));
    if (o.trap) {
      error("ctx %d: block retired tag %02x flags %02x but the model traps tag %02x (cause %u element %u)", c, tag,
            flags, o.tag, o.cause, o.element);
      have = false;
    } else {
      if (o.tag != tag) error("ctx %d: retire tag %02x, model %02x", c, tag, o.tag);
      if (o.flags_known && o.flags != flags)
        error("ctx %d: retire tag %02x flags %02x, model %02x", c, tag, flags, o.flags);
      if (!o.flags_known) accrued_unknown_[c] = true;
    }
  }

  bool dump = false;
  unsigned store_reg = 0;
  RobEntry entry;
  bool found = true;
  if (committing_valid_[c]) {
    entry = committing_[c];
    committing_valid_[c] = false;
  } else if (!rob_order_[c].empty()) {
    int index = rob_order_[c].front();
    rob_order_[c].pop_front();
    entry = rob_[c][index];
    rob_[c][index].live = false;
  } else {
    found = false;
    if (!ports_only_) error("ctx %d: retire of tag %02x with no dispatched op in the reorder mirror", c, tag);
  }
  if (found) {
    const RobEntry& e = entry;
    if ((e.op.tag & 0xff) != tag)
      error("ctx %d: retire tag %02x but the oldest dispatched op has tag %02x", c, tag, e.op.tag & 0xff);
    for (int k = 0; k < 2; k++) {
      int arch = dest_arch(e.op, k);
      if (arch < 0 || arch >= kArchRegs || e.pd[k] < 0) continue;
      int old = cmap_[c][arch];
      if (phys_[old] != PHYS_MAPPED || phys_owner_[old] != c)
        error("ctx %d: committed mapping v%d -> p%d is not mapped", c, arch, old);
      phys_[old] = PHYS_FREE;
      phys_owner_[old] = -1;
      phys_free_since_[old] = cycle;
      drain_owed_[old][0] = drain_owed_[old][1] = false;
      cmap_[c][arch] = e.pd[k];
      phys_[e.pd[k]] = PHYS_MAPPED;

      // the committed register holds what the model's in-order execution gives
      if (!have) continue;
      const jv::Reg& want = model.reg(c, arch);
      int p = e.pd[k];
      for (int i = 0; i < 16; i++) {
        if (!((want.known >> i) & 1)) continue;
        committed_words++;
        if (!((phys_written_[p] >> i) & 1)) {
          error("ctx %d: tag %02x committed v%d (p%d) with word %d never written", c, tag, arch, p, i);
          break;
        }
        if (phys_data_[p][i] != want.word[i]) {
          error("ctx %d: tag %02x (%s) committed v%d (p%d) word %d = %08x, model %08x", c, tag,
                op_text(e.op).c_str(), arch, p, i, phys_data_[p][i], want.word[i]);
          break;
        }
      }
    }
    dump = e.dump;
    store_reg = e.op.va;
  }

  if (have && o.is_store) {
    StoreExpect s;
    s.beat[0] = o.store_beats[0];
    s.beat[1] = o.store_beats[1];
    s.known = o.store_known;
    s.tag = tag;
    store_expect_[c].push_back(s);
    if (dump) {
      const jv::Reg& r = model.reg(c, int(store_reg & 31));
      for (int i = 0; i < 16; i++) {
        bool k1 = (r.known >> i) & 1;
        bool k2 = (o.store_known >> i) & 1;
        if (k1 != k2 || (k1 && r.word[i] != o.store_beats[i / 8].word[i % 8]))
          error("ctx %d: model store of v%u word %d differs from Model::reg", c, store_reg, i);
      }
    }
    compare_stores(c);
  }
}

void Env::handle_disp(const Disp& d) {
  int c = d.ctx;
  disp_count_++;
  disp_log[c].push_back({cycle, unsigned(d.tag)});
  if (renamable_[c].empty()) {
    error("ctx %d: dispatch of rob %d tag %02x with no accepted op waiting", c, d.rob, d.tag);
    return;
  }
  Renamable r = renamable_[c].front();
  renamable_[c].pop_front();
  const jv::Op& op = r.op.op;
  if (unsigned(d.tag) != (op.tag & 0xff) || unsigned(d.opcode) != base_opcode(op.opcode))
    error("ctx %d: dispatch tag %02x opcode %d, expected tag %02x opcode %u", c, d.tag, d.opcode, op.tag & 0xff,
          op.opcode);
  if (is_fma(op.opcode) || is_cvt(op.opcode)) {
    if (unsigned(d.rm) != r.rm) error("ctx %d: dispatch tag %02x rm %d, expected %u", c, d.tag, d.rm, r.rm);
  }
  if (op.opcode == OPC_FMAW_VF && unsigned(d.scalar) != op.scalar)
    error("ctx %d: dispatch FMAW.VF tag %02x scalar %04x, expected %04x", c, d.tag, d.scalar, op.scalar);
  if (is_load_op(op.opcode) && unsigned(d.ldseq) != r.ldseq)
    error("ctx %d: dispatch LD tag %02x load number %d, expected %u", c, d.tag, d.ldseq, r.ldseq);
  RobEntry& e = rob_[c][d.rob];
  bool reuse = false;
  if (e.live) {
    // an entry is reusable in its commit cycle, which shows as a retire pulse in the next cycle
    if (!committing_valid_[c] && !rob_order_[c].empty() && rob_order_[c].front() == d.rob)
      reuse = true;
    else
      error("ctx %d: dispatch into reorder entry %d which holds tag %02x", c, d.rob, e.op.tag & 0xff);
  }

  // sources from the speculative map before this op
  auto check_src = [&](const char* field, int got, unsigned arch) {
    int want = smap_[c][arch & 31];
    if (got != want) error("ctx %d: dispatch tag %02x %s = p%d, v%u maps to p%d", c, d.tag, field, got, arch, want);
  };
  if (is_indexed_op(op.opcode)) {
    check_src("pc0", d.pc0, op.vb);
    if (is_pair_op(op.opcode)) check_src("pc1", d.pc1, op.vb + 1);
  }
  switch (base_opcode(op.opcode)) {
    case OPC_FMAW_VV:
      check_src("pa0", d.pa0, op.va);
      check_src("pb", d.pb, op.vb);
      check_src("pc0", d.pc0, op.vc);
      check_src("pc1", d.pc1, op.vc + 1);
      break;
    case OPC_FMAW_VF:
      check_src("pa0", d.pa0, op.va);
      check_src("pc0", d.pc0, op.vc);
      check_src("pc1", d.pc1, op.vc + 1);
      break;
    case OPC_FMA_VV:
      check_src("pa0", d.pa0, op.va);
      check_src("pb", d.pb, op.vb);
      check_src("pc0", d.pc0, op.vc);
      break;
    case OPC_CVT_N:
      check_src("pa0", d.pa0, op.va);
      check_src("pa1", d.pa1, op.va + 1);
      break;
    case OPC_CVT_W:
    case OPC_MOV:
    case OPC_ST:
      check_src("pa0", d.pa0, op.va);
      break;
    default:
      break;
  }

  // allocation rule
  int n = dest_count(op.opcode);
  if (n && cycle - weight_change_ > 4) {
    int held = held_count(c);
    int total_weight = 0;
    int reserve = 0;
    for (int j = 0; j < kCtx; j++) {
      bool active = j == c || !renamable_[j].empty() || !rob_order_[j].empty() || trap_valid(j);
      if (active) total_weight += int(ctrl_weight[j]);
      if (j != c) reserve += std::max(0, 2 - held_count(j));
    }
    int free_now = free_count();
    bool within_reserve = held + n <= 2;
    bool shared = (held + n - 2) * total_weight <= kSharedRegs * int(ctrl_weight[c]) && free_now - n >= reserve;
    if (!within_reserve && !shared)
      error("ctx %d: tag %02x renamed against the allocation rule (held %d, n %d, W %d, w %u, free %d, reserve %d)",
            c, d.tag, held, n, total_weight, ctrl_weight[c], free_now, reserve);
  }

  if (reuse) {
    committing_[c] = e;
    committing_valid_[c] = true;
    committing_since_[c] = cycle;
    rob_order_[c].pop_front();
  }

  // destinations are fresh registers placed by the bank rule
  int pd[2] = {d.pd0, d.pd1};
  for (int k = 0; k < n; k++) {
    int p = pd[k];
    int arch = dest_arch(op, k);
    if (p < 0 || p >= kPhysRegs) {
      error("ctx %d: dispatch tag %02x destination p%d out of range", c, d.tag, p);
      continue;
    }
    if (phys_[p] != PHYS_FREE) {
      error("ctx %d: dispatch tag %02x allocates p%d which is %s", c, d.tag, p,
            phys_[p] == PHYS_MAPPED ? "mapped" : "pending");
      continue;
    }
    int want = arch & 3;
    int lowest = -1;
    bool want_free = false;
    for (int q = 0; q < kPhysRegs; q++) {
      if (phys_[q] != PHYS_FREE || phys_free_since_[q] > cycle - 2 || q == p) continue;
      if ((q & 3) == want) want_free = true;
      if (lowest < 0 || (q & 3) < lowest) lowest = q & 3;
    }
    if ((p & 3) != want && want_free)
      error("ctx %d: v%d placed in p%d (bank %d) while bank %d had a free register", c, arch, p, p & 3, want);
    else if ((p & 3) != want && lowest >= 0 && (p & 3) > lowest)
      error("ctx %d: v%d placed in bank %d but bank %d is the lowest with a free register", c, arch, p & 3, lowest);
    if ((p & 3) != want) spilled[c]++;
    phys_[p] = PHYS_PENDING;
    phys_owner_[p] = c;
    fma_wb_[p] = -1;
    phys_written_[p] = 0;
  }
  for (int k = 0; k < n; k++) {
    int arch = dest_arch(op, k);
    if (arch >= 0 && arch < kArchRegs) smap_[c][arch] = pd[k];
  }

  e = RobEntry();
  e.live = true;
  e.op = op;
  e.pd[0] = n > 0 ? d.pd0 : -1;
  e.pd[1] = n > 1 ? d.pd1 : -1;
  e.src[0] = d.pa0;
  e.src[1] = d.pa1;
  e.src[2] = d.pb;
  e.src[3] = d.pc0;
  e.src[4] = d.pc1;
  e.disp_cycle = cycle;
  e.dump = r.op.dump;
  e.trap_en = r.trap_en;
  e.seq = ++disp_seq_;
  std::memcpy(e.ld_data, r.ld_data, sizeof e.ld_data);
  rob_order_[c].push_back(d.rob);
}

// a load-write request belongs to a renamed LD that is still live; a flush may leave one only in its own cycle
void Env::handle_load_requests() {
  for (const auto& w : ld_wr_) {
    load_requests++;
    int p = w.pd;
    bool flushed_now = p >= 0 && p < kPhysRegs && phys_free_since_[p] == cycle && phys_[p] == PHYS_FREE;
    if (flushed_now) continue;
    const RobEntry* owner = nullptr;
    if (p >= 0 && p < kPhysRegs && phys_[p] == PHYS_PENDING) {
      int c = phys_owner_[p];
      for (int index : rob_order_[c])
        if (rob_[c][index].live && is_load_op(rob_[c][index].op.opcode) && rob_[c][index].pd[0] == p)
          owner = &rob_[c][index];
    }
    if (!owner)
      error("load-write request for p%d half %d%s, which no live LD holds", p, w.half, w.gnt ? " granted" : "");
  }
  ld_wr_.clear();
}

// the scheduler's group count event follows each convert select by one cycle, and the group enters the unit
// one cycle after that unless a flush of its context comes first. A select in the flush cycle is dropped too.
// a convert result is the register's value from the cycle it leaves the convert unit: it is written
// in that cycle, or it waits in a write buffer, where every read finds it, until its drain
void Env::handle_cvt_outs() {
  const int kind_narrow = 0;
  for (const auto& out : cvt_outs_) {
    int p = out.pd;
    if (p < 0 || p >= kPhysRegs || phys_[p] != PHYS_PENDING) {
      error("convert result for p%d, which is not pending", p);
      continue;
    }
    for (int half = 0; half < 2; half++) {
      if (out.kind == kind_narrow && half != out.group) continue;
      const uint32_t* data = out.kind == kind_narrow ? out.data : out.data + 8 * half;
      int port = 2 * (p & 3) + half, row = p / 4;
      const VrfWrite* write = nullptr;
      for (const auto& w : vrf_writes_)
        if (w.port == port && w.row == row) write = &w;
      if (write) {
        if (std::memcmp(write->data, data, sizeof write->data) != 0)
          error("convert write to p%d half %d with data other than the convert result", p, half);
        continue;
      }
      if (drain_owed_[p][half]) error("second convert result for p%d half %d before the first drained", p, half);
      drain_owed_[p][half] = true;
      std::memcpy(drain_data_[p][half], data, sizeof drain_data_[p][half]);
      std::memcpy(&phys_data_[p][8 * half], data, sizeof drain_data_[p][half]);
      phys_written_[p] |= uint16_t(0xffu << (8 * half));
    }
  }
  cvt_outs_.clear();
}

void Env::handle_cvt_selects() {
  if (!select_mask_) return;
  int64_t select = cycle - 1;
  cvt_select_at_[select & 63] = select;
  for (int c = 0; c < kCtx; c++) {
    if (!((select_mask_ >> c) & 1)) continue;
    cvt_selected++;
    if (!flush_cycles[c].empty() && flush_cycles[c].back() == select)
      cvt_squashed++;
    else
      cvt_selects_[c].push_back(select);
  }
}

void Env::retire_cvt_selects() {
  for (int c = 0; c < kCtx; c++) {
    auto& pending = cvt_selects_[c];
    if ((flush_mask_ >> c) & 1) {
      cvt_squashed += int64_t(pending.size());
      pending.clear();
      continue;
    }
    while (!pending.empty() && pending.front() + 2 <= cycle) {
      error("ctx %d: convert group selected at cycle %lld never entered the convert unit", c,
            (long long)pending.front());
      pending.pop_front();
    }
  }
}

void Env::handle_xtag(const Xtag& x) {
  static const char* unit_name[3] = {"fma_in", "fma_out", "cvt_in"};
  if (x.unit == 2) {
    auto& pending = cvt_selects_[x.ctx];
    if (pending.empty() || pending.front() != cycle - 2) {
      error("ctx %d: convert group (reorder entry %d group %d) entered the unit without a select two cycles earlier",
            x.ctx, x.rob, x.group);
    } else {
      pending.pop_front();
    }
    // the unit drops a group that reaches it in its context's flush cycle
    if ((flush_mask_ >> x.ctx) & 1) {
      cvt_squashed++;
      return;
    }
  }
  // a group presented in its context's flush cycle does not enter, so it is never marked
  if (x.unit == 0 && !((flush_mask_ >> x.ctx) & 1)) {
    mark_entered_ = true;
    mark_ctx_ = x.ctx;
    mark_want_ = -1;
    mark_tag_ = -1;
    mark_group_ = x.group;
  }

  RobEntry& e = rob_[x.ctx][x.rob];
  if (!e.live) {
    error("ctx %d: %s for reorder entry %d group %d, which holds no live op", x.ctx, unit_name[x.unit], x.rob,
          x.group);
    return;
  }
  unsigned opc = e.op.opcode;
  bool fma = is_fma(opc);
  if ((x.unit < 2 && !fma) || (x.unit == 2 && !is_cvt(opc))) {
    error("ctx %d: %s for reorder entry %d holding opcode %u", x.ctx, unit_name[x.unit], x.rob, opc);
    return;
  }
  int groups = (opc == OPC_FMA_VV || opc == OPC_MOV) ? 1 : 2;
  if (x.group >= groups) {
    error("ctx %d: %s group %d of a one-group op", x.ctx, unit_name[x.unit], x.group);
    return;
  }
  int want_pd = (opc == OPC_FMA_VV || opc == OPC_CVT_N || opc == OPC_MOV) ? e.pd[0] : e.pd[x.group];
  if (x.pd != want_pd)
    error("ctx %d: %s tag %02x group %d destination p%d, expected p%d", x.ctx, unit_name[x.unit], e.op.tag & 0xff,
          x.group, x.pd, want_pd);

  group_events.push_back({x.unit, cycle, x.ctx, e.op.tag & 0xff, x.group});

  // each context issues its fma groups in order and its convert groups in order
  if (x.unit != 1) {
    uint64_t key = e.seq * 2 + uint64_t(x.group);
    uint64_t& last = x.unit == 0 ? last_fma_key_[x.ctx] : last_cvt_key_[x.ctx];
    if (key <= last)
      error("ctx %d: %s tag %02x group %d issued out of program order", x.ctx, unit_name[x.unit], e.op.tag & 0xff,
            x.group);
    last = key;
  }

  if (x.unit == 0) {
    int slots = opc == OPC_FMA_VV ? 2 : 1;
    fma_in_count++;
    if (mark_entered_) {
      mark_want_ = expected_mark(e, x.group);
      mark_tag_ = int(e.op.tag & 0xff);
    }
    if (x.group == 0 && e.fma_start < 0) {
      e.fma_start = cycle;
      const HeadSeen& seen = head_seen_[(cycle - 2) & 63];
      if (seen.cycle == cycle - 2 && seen.valid[x.ctx] && seen.rob[x.ctx] == x.rob && seen.seq[x.ctx] == e.seq &&
          cycle - 2 - seen.since[x.ctx] >= 8)
        urgent_fma_ops++;
    }
    if (fma_in_first < 0) fma_in_first = cycle;
    fma_in_last = cycle;
    fma_slots[x.ctx] += slots;
    last_fma_in[x.ctx] = cycle;
    for (int s = 0; s < slots; s++) slot_events.push_back({cycle, x.ctx});
  } else if (x.unit == 1) {
    if (want_pd >= 0) fma_wb_[want_pd] = cycle;
  } else {
    cvt_in_count[x.ctx]++;
    int64_t select = cycle - 2;
    if (opc == OPC_CVT_N) count_urgent_meet(e, x.ctx, x.rob, x.group, select);
    int64_t previous = last_cvt_select_[x.ctx];
    last_cvt_select_[x.ctx] = select;

    // destination bank halves, for the write-buffer occupancy
    int ports[2], rows[2], n = 0;
    if (opc == OPC_CVT_N) {
      ports[n] = 2 * (e.pd[0] & 3) + x.group, rows[n++] = e.pd[0] / 4;
    } else {
      int pd = opc == OPC_CVT_W ? e.pd[x.group] : e.pd[0];
      for (int h = 0; h < 2; h++) ports[n] = 2 * (pd & 3) + h, rows[n++] = pd / 4;
    }
    for (int i = 0; i < n; i++) cvt_writes_[ports[i]].push_back({x.ctx, rows[i], select, -1});

    int src = opc == OPC_CVT_N ? e.src[x.group] : e.src[0];
    if (src >= 0 && src < kPhysRegs && fma_wb_[src] >= 0 && fma_wb_[src] >= e.disp_cycle) {
      int64_t writeback = fma_wb_[src];
      int latency = int(select - writeback);
      cvt_checked++;
      cvt_worst = std::max(cvt_worst, latency);
      if (latency > 2) {
        cvt_late++;
        // outside the strict runs a group may wait for an older convert of its context, for a unit busy with
        // another group, or while a write buffer it needs could be full
        bool missed = convert_strict;
        int64_t ready = std::max(writeback, previous);
        // past the two-cycle bypass the source is read from the file, one cycle after the select
        unsigned source_ports = 0;
        if (opc == OPC_CVT_W)
          source_ports = 1u << (2 * (src & 3) + x.group);
        else
          source_ports = 3u << (2 * (src & 3));
        for (int64_t t = ready + 1; !convert_strict && t < select && select - ready > 2; t++) {
          if (cvt_select_at_[t & 63] == t) continue;
          bool full = false;
          for (int i = 0; i < n; i++) full = full || buffer_could_be_full(ports[i], t);
          bool port_busy = t - writeback > 2 && read_busy_cycle_[(t + 1) & 63] == t + 1 &&
                           (read_busy_[(t + 1) & 63] & source_ports);
          if (!full && !port_busy) missed = true;
        }
        if (select - ready > 60) missed = true;
        if (missed && check_convert_latency)
          error("ctx %d: convert tag %02x group %d selected %d cycles after its source's writeback, the bound is 2",
                x.ctx, e.op.tag & 0xff, x.group, latency);
        if (!missed) cvt_excused++;
      }
    }
  }
}

void Env::count_urgent_meet(const RobEntry& e, int c, int rob, int group, int64_t select) {
  const HeadSeen& seen = head_seen_[select & 63];
  if (seen.cycle != select || !seen.valid[c] || seen.rob[c] != rob || seen.seq[c] != e.seq) return;
  if (!e.trap_en || seen.since[c] >= select) return;

  // O254 from the words written since allocation, an unwritten word counting as set like the reset summary
  bool predicted = false;
  for (int k = 0; k < 2 && !predicted; k++) {
    int p = e.src[k];
    if (p < 0 || p >= kPhysRegs) continue;
    for (int i = 0; i < 16 && !predicted; i++)
      predicted = !((phys_written_[p] >> i) & 1) || ((phys_data_[p][i] >> 23) & 0xff) >= 254;
  }
  if (!predicted) return;
  urgent_cvt_groups++;

  int bank = e.src[group] & 3;
  for (int a = 0; a < kCtx; a++) {
    if (a == c || !seen.valid[a] || select - seen.since[a] < 8) continue;
    const RobEntry& f = rob_[a][seen.rob[a]];
    if (!f.live || f.seq != seen.seq[a] || !is_fma(f.op.opcode)) continue;
    if (f.fma_start >= 0 && f.fma_start < select + 2) continue;
    unsigned fields = f.op.opcode == OPC_FMAW_VV ? 0x1du : f.op.opcode == OPC_FMAW_VF ? 0x19u : 0x0du;
    bool meets = false;
    for (int k = 0; k < 5; k++)
      meets = meets || (((fields >> k) & 1) && f.src[k] >= 0 && f.src[k] < kPhysRegs && (f.src[k] & 3) == bank);
    if (meets) {
      urgent_cvt_meets++;
      return;
    }
  }
}

// early overflow mark from the source registers as the op reads them: 1 marked, 0 not marked, -1 when no known
// lane is marked and some source word was never written since its register was allocated
int Env::expected_mark(const RobEntry& e, int group) const {
  unsigned opc = e.op.opcode;
  bool widening = opc == OPC_FMAW_VV || opc == OPC_FMAW_VF;
  int pa = e.src[0], pb = e.src[2], pc = widening ? e.src[3 + group] : e.src[3];
  auto valid = [](int p) { return p >= 0 && p < kPhysRegs; };
  bool undecided = false;
  for (int l = 0; l < 16; l++) {
    // exponent fields as the lane receives them, a widened bf16 keeping its own
    int exp_a = -1, exp_b = -1, exp_c = -1;
    int word = widening ? 8 * group + l / 2 : l;
    int shift = widening ? 16 * (l % 2) : 0;
    if (valid(pa) && ((phys_written_[pa] >> word) & 1)) {
      uint32_t v = phys_data_[pa][word];
      exp_a = widening ? int((v >> (shift + 7)) & 0xff) : int((v >> 23) & 0xff);
    }
    if (opc == OPC_FMAW_VF) {
      exp_b = int((e.op.scalar >> 7) & 0xff);
    } else if (valid(pb) && ((phys_written_[pb] >> word) & 1)) {
      uint32_t v = phys_data_[pb][word];
      exp_b = widening ? int((v >> (shift + 7)) & 0xff) : int((v >> 23) & 0xff);
    }
    if (valid(pc) && ((phys_written_[pc] >> l) & 1)) exp_c = int((phys_data_[pc][l] >> 23) & 0xff);

    // a field of zero counts as one
    if (exp_a == 0) exp_a = 1;
    if (exp_b == 0) exp_b = 1;
    if (exp_c == 0) exp_c = 1;
    if (exp_c >= 254 || (exp_a >= 0 && exp_b >= 0 && exp_a + exp_b >= 380)) return 1;
    if (exp_a < 0 || exp_b < 0 || exp_c < 0) undecided = true;
  }
  return undecided ? -1 : 0;
}

// exponent summaries of the halves that an FMA op reads, from the words written since allocation, with a half not
// yet written counted as set like the reset summary
bool Env::predicted_overflow(const RobEntry& e) const {
  unsigned opc = base_opcode(e.op.opcode);
  bool widening = opc == OPC_FMAW_VV || opc == OPC_FMAW_VF;

  // a field of at least limit in an odd slot (bits 30 to 23 of a word), or in an even one (bits 14 to 7)
  auto reaches = [&](int p, unsigned limit, bool even_slots) {
    if (p < 0 || p >= kPhysRegs) return false;
    for (int word = 0; word < 16; word++) {
      if (!((phys_written_[p] >> word) & 1)) return true;
      uint32_t v = phys_data_[p][word];
      if (((v >> 23) & 0xff) >= limit || (even_slots && ((v >> 7) & 0xff) >= limit)) return true;
    }
    return false;
  };

  if (widening) {
    bool scalar = opc == OPC_FMAW_VF && ((e.op.scalar >> 7) & 0xff) >= 190;
    bool product = reaches(e.src[0], 190, true) || scalar || (opc == OPC_FMAW_VV && reaches(e.src[2], 190, true));
    return product || reaches(e.src[3], 254, false) || reaches(e.src[4], 254, false);
  }
  return reaches(e.src[0], 190, false) || reaches(e.src[2], 190, false) || reaches(e.src[3], 254, false);
}

// the select hold that an FMA op granted in this cycle must start, from its captured trap enable and its sources
int Env::select_hold_expected(int ctx, int rob) {
  const RobEntry& e = rob_[ctx][rob];
  if (!e.live || !is_fma(base_opcode(e.op.opcode))) {
    error("ctx %d: FMA grant of reorder entry %d, which holds no live FMA op", ctx, rob);
    return -1;
  }
  bool hold = e.trap_en && predicted_overflow(e);
  hold_checked++;
  hold_expected += hold;
  return hold;
}

// fma_mark in cycle t+1 against the group that entered in t; a flush of its context in t+1 may leave it high
void Env::check_mark() {
  if (!mark_entered_) {
    if (mark_) error("fma_mark high with no FMA group entered in the cycle before");
  } else if ((flush_mask_ >> mark_ctx_) & 1) {
    mark_flushed++;
  } else {
    mark_groups += mark_;
    if (mark_want_ < 0) {
      mark_undecided++;
    } else {
      mark_checked++;
      mark_expected += mark_want_;
      if (int(mark_) != mark_want_)
        error("ctx %d: fma_mark %d for tag %02x group %d, its source exponent fields give %d", mark_ctx_, int(mark_),
              mark_tag_, mark_group_, mark_want_);
    }
  }
  mark_entered_ = false;
}

// results selected before cycle t and not yet written hold or will hold a buffer entry
bool Env::buffer_could_be_full(int port, int64_t t) const {
  int held = 0;
  for (const auto& w : cvt_writes_[port])
    if (w.select < t && (w.written < 0 || w.written >= t - 1)) held++;
  return held >= 2;
}

void Env::handle_done(const Done& d) {
  done_count_++;
  static const char* port_name[4] = {"fma_done", "cvt_done", "ld_done", "st_done"};
  RobEntry& e = rob_[d.ctx][d.rob];
  if (!e.live) {
    error("ctx %d: %s for reorder entry %d, which holds no live op", d.ctx, port_name[d.port], d.rob);
    return;
  }
  unsigned opc = base_opcode(e.op.opcode);
  bool ok = (d.port == 0 && is_fma(opc)) || (d.port == 1 && is_cvt(opc)) || (d.port == 2 && opc == OPC_LD) ||
            (d.port == 3 && opc == OPC_ST);
  if (!ok) error("ctx %d: %s for reorder entry %d holding opcode %u", d.ctx, port_name[d.port], d.rob, opc);
  e.last_done = cycle;
  if (d.port == 2) {
    // the beat is written in the cycle of its done report, with the data its own LD was sent
    int port = 2 * (e.pd[0] & 3) + d.group, row = e.pd[0] / 4;
    const VrfWrite* write = nullptr;
    for (const auto& w : vrf_writes_)
      if (w.port == port && w.row == row) write = &w;
    if (!write)
      error("ctx %d: ld_done of tag %02x beat %d without a register-file write to p%d half %d", d.ctx,
            e.op.tag & 0xff, d.group, e.pd[0], d.group);
    else if (std::memcmp(write->data, e.ld_data[d.group], sizeof write->data) != 0)
      error("ctx %d: LD tag %02x beat %d wrote data other than its own beat (word 0 %08x, beat %08x)", d.ctx,
            e.op.tag & 0xff, d.group, write->data[0], e.ld_data[d.group][0]);
    e.last_beat = cycle;
    ld_done_count[d.ctx]++;
    if (beat_times_[d.ctx].empty()) {
      error("ctx %d: load beat written with no accepted beat waiting", d.ctx);
    } else {
      load_latency_worst = std::max(load_latency_worst, int(cycle - beat_times_[d.ctx].front()));
      load_beat_log[d.ctx].push_back({beat_times_[d.ctx].front(), cycle});
      beat_times_[d.ctx].pop_front();
    }
  }
}

void Env::compare_stores(int c) {
  while (!store_expect_[c].empty() && !store_got_[c].empty()) {
    const StoreExpect& want = store_expect_[c].front();
    const Packet& got = store_got_[c].front();
    int bad = 0;
    for (int i = 0; i < 16; i++) {
      if (!((want.known >> i) & 1)) continue;
      uint32_t w = want.beat[i / 8].word[i % 8];
      uint32_t g = got.word[i / 8][i % 8];
      if (w != g) {
        if (bad < 3)
          error("ctx %d: store tag %02x word %d = %08x, model %08x", c, want.tag, i, g, w);
        bad++;
      }
    }
    store_expect_[c].pop_front();
    store_got_[c].pop_front();
  }
}

void Env::handle_store_beat() {
  if (!(store_valid_ && store_ready_)) return;
  progress_ = cycle;
  store_beats_sent++;
  if (store_beat0_valid_ < 0) {
    if (store_last_) error("store beat 0 of ctx %d has TLAST", store_tid_);
    std::memcpy(store_beat0_, store_word_, sizeof store_beat0_);
    store_beat0_valid_ = store_tid_;
    store_beat0_cycle_ = cycle;
    return;
  }
  if (store_tid_ != store_beat0_valid_)
    error("store beat 1 of ctx %d follows beat 0 of ctx %d", store_tid_, store_beat0_valid_);
  if (!store_last_) error("store beat 1 of ctx %d has no TLAST", store_tid_);
  Packet p;
  std::memcpy(p.word[0], store_beat0_, sizeof store_beat0_);
  std::memcpy(p.word[1], store_word_, sizeof store_word_);
  p.cycle = cycle;
  p.first_cycle = store_beat0_cycle_;
  store_got_[store_tid_].push_back(p);
  store_log[store_tid_].push_back(p);
  store_packets_++;
  store_beat0_valid_ = -1;
  compare_stores(store_tid_);
}

void Env::handle_load_beat() {
  if (load_valid_ && !load_ready_) {
    load_stall_run_++;
    load_stall_worst = std::max(load_stall_worst, load_stall_run_);
  } else {
    load_stall_run_ = 0;
  }
  if (!(load_valid_ && load_ready_)) return;
  progress_ = cycle;
  load_beats_accepted++;
  LoadOwed& l = owed_[load_ctx_].front();
  if (l.wrong_last) {
    ldproto_beats[load_ctx_]++;
    last_ldproto_cycle[load_ctx_] = cycle;
    ldproto_seen_[load_ctx_] = true;
  }
  if (l.live) beat_times_[load_ctx_].push_back(cycle);
  l.next++;
  if (l.next == 2) owed_[load_ctx_].pop_front();
  load_valid_ = false;
}

void Env::make_beats(int c, const ScriptOp& s, jv::Beat* beat) {
  Vec512 data = s.data;
  if (!s.has_data) {
    Rng gen(mix_hash(seed, c, uint64_t(load_count_[c]), 0x10ad));
    data = gen_vec(gen, load_profile[c]);
  }
  for (int b = 0; b < 2; b++) {
    for (int i = 0; i < 8; i++) beat[b].word[i] = data.w[8 * b + i];
    beat[b].fault = s.fault[b];
    beat[b].last = s.wrong_last ? b == 0 : b == 1;
  }
}

void Env::record_writes() {
  for (int c = 0; c < kCtx; c++) {
    if (!wr_en_[c]) continue;
    progress_ = cycle;
    Core& k = core[c];
    k.writes++;
    write_log[c].push_back({cycle, wr_op_[c].op.tag & 0xffu});
    if (trap_valid(c)) k.trap_writes++;
    PendingWrite& p = pending_[c];
    p.valid = true;
    p.owed = nullptr;
    p.op = wr_op_[c];
    p.rm_csr = ctrl_rm[c];
    p.trap_en = ctrl_trap_en[c];
    p.trap_valid = trap_valid(c);
    p.ev_accept = (accept_mask_ >> c) & 1;
    p.ldseq = unsigned(load_count_[c] & 31);
    p.mark = (issue_mark_ >> (2 * c)) & 3;
    p.index = nullptr;
    bool taken = p.mark == 0;
    if (is_indexed_op(p.op.op.opcode)) {
      auto owed = std::make_shared<IndexOwed>();
      owed->tag = p.op.op.tag & 0xff;
      owed->vb = p.op.op.vb;
      owed->pair = is_pair_op(p.op.op.opcode);
      owed->taken = taken;
      index_owed_[c].push_back(owed);
      index_log[c].push_back(owed);
      p.index = owed;
    }
    if (is_store_op(p.op.op.opcode)) {
      // a store that was not taken is answered with a clean check
      CheckOwed k;
      k.mask = taken ? p.op.check : 0;
      k.earliest = std::max(cycle + 1 + lsu_rng_.range(0, check_delay_max), p.op.check_at);
      k.tag = p.op.op.tag & 0xff;
      k.index = p.index;
      check_owed_[c].push_back(k);
    }
    if (is_load_op(p.op.op.opcode)) {
      make_beats(c, p.op, p.beat);
      LoadOwed l;
      l.ctx = c;
      l.beat[0] = p.beat[0];
      l.beat[1] = p.beat[1];
      l.next = 0;
      l.earliest = std::max(cycle + 1, p.op.beat_at);
      l.wrong_last = p.op.wrong_last;
      l.live = false;
      l.tag = p.op.op.tag & 0xff;
      l.index = p.index;
      owed_[c].push_back(l);
      p.owed = &owed_[c].back();
      load_count_[c]++;
    }
  }
}

// apb

void Env::apb_write(uint32_t addr, uint32_t data, unsigned strb) {
  ApbTxn t;
  t.write = true;
  t.addr = addr;
  t.wdata = data;
  t.strb = strb;
  apb_queue_.push_back(t);
}

void Env::apb_read(uint32_t addr, std::function<void(uint32_t, bool, int64_t)> done) {
  ApbTxn t;
  t.addr = addr;
  t.done = std::move(done);
  apb_queue_.push_back(t);
}

uint32_t Env::apb_read_wait(uint32_t addr, bool* slverr) {
  bool finished = false;
  uint32_t value = 0;
  bool err = false;
  apb_read(addr, [&](uint32_t v, bool e, int64_t) {
    value = v;
    err = e;
    finished = true;
  });
  run_until([&] { return finished; }, 1000, "an apb read");
  if (slverr) *slverr = err;
  return value;
}

void Env::apb_write_wait(uint32_t addr, uint32_t data, unsigned strb, bool* slverr) {
  bool finished = false;
  bool err = false;
  ApbTxn t;
  t.write = true;
  t.addr = addr;
  t.wdata = data;
  t.strb = strb;
  t.done = [&](uint32_t, bool e, int64_t) {
    err = e;
    finished = true;
  };
  apb_queue_.push_back(t);
  run_until([&] { return finished; }, 1000, "an apb write");
  if (slverr) *slverr = err;
}

void Env::set_ctrl(int c, unsigned weight, bool trap_en, unsigned rm) {
  apb_write_wait(JV_CTX_REG(c, JV_REG_CTRL),
                 (weight << JV_CTRL_WEIGHT_SHIFT) | (trap_en ? JV_CTRL_TRAP_EN_MASK : 0) | (rm << JV_CTRL_RM_SHIFT));
}

void Env::set_weights(unsigned w0, unsigned w1, unsigned w2, unsigned w3) {
  unsigned w[4] = {w0, w1, w2, w3};
  for (int c = 0; c < kCtx; c++) set_ctrl(c, w[c], ctrl_trap_en[c], ctrl_rm[c]);
}

static bool ctx_offset(uint32_t addr, int* c, uint32_t* offset) {
  if (addr < JV_CTX_BASE || addr >= JV_CTX_BASE + kCtx * JV_CTX_STRIDE) return false;
  *c = int((addr - JV_CTX_BASE) / JV_CTX_STRIDE);
  *offset = (addr - JV_CTX_BASE) % JV_CTX_STRIDE;
  return *offset <= JV_CTX_REG_LAST;
}

bool Env::expected_reg(uint32_t addr, uint32_t* value, bool* slverr, std::string* what) {
  *value = 0;
  *slverr = false;
  int c = 0;
  uint32_t offset = 0;
  char text[64];
  if (addr & 3) {
    *slverr = true;
    *what = "unaligned";
    return true;
  }
  if (addr == JV_REG_ID) {
    *what = "ID";
    *value = JV_ID_VALUE;
    return true;
  }
  if (addr == JV_REG_STATUS) {
    *what = "STATUS";
    for (int j = 0; j < kCtx; j++) {
      if (trap_moving(j) || ((retire_valid_ >> j) & 1) || ctx_quiet(j) != ctx_quiet_prev_[j] ||
          cycle - ctx_quiet_change_[j] < 4)
        return false;
      if (trap_valid(j)) *value |= 1u << j;
      if (ctx_quiet_prev_[j]) *value |= 0x10u << j;
    }
    return true;
  }
  if (!ctx_offset(addr, &c, &offset)) {
    *slverr = true;
    *what = "unmapped";
    return true;
  }
  snprintf(text, sizeof text, "ctx %d offset %02x", c, offset);
  *what = text;
  switch (offset) {
    case JV_REG_CTRL:
      *value = ctrl_weight[c] | (ctrl_trap_en[c] ? JV_CTRL_TRAP_EN_MASK : 0) | (ctrl_rm[c] << JV_CTRL_RM_SHIFT);
      return true;
    case JV_REG_FLAGS:
      if (accrued_unknown_[c]) return false;
      *value = model.accrued_flags(c);
      return true;
    case JV_REG_ERROR:
      if (cycle - last_drop_cycle_[c] < 4 || cycle - last_ldproto_cycle[c] < 16 || ldproto_unknown_[c]) return false;
      if (cycle - last_chkproto_cycle_[c] < 4) return false;
      *value = (drop_seen_[c] ? JV_ERROR_OVERFLOW : 0) | (ldproto_seen_[c] ? JV_ERROR_LDPROTO : 0) |
               (chkproto_seen_[c] ? JV_ERROR_CHKPROTO : 0);
      return true;
    case JV_REG_TURN_LIMIT:
      *value = turn_limit[c];
      return true;
    case JV_REG_TRAP_INFO:
      if (trap_moving(c)) return false;
      if (!trap_records[c].empty()) {
        const ApbRecord& r = trap_records[c].back();
        *value = r.cause | r.tag << 8 | r.element << 16 | r.flags << 24;
      }
      if (trap_valid(c)) *value |= JV_TRAP_INFO_PENDING_MASK;
      return true;
    default:
      return false;
  }
}

void Env::handle_apb() {
  if (apb_phase_ == 1) {
    apb_phase_ = 2;
    return;
  }
  if (apb_phase_ != 2 || !apb_ready_) return;
  apb_phase_ = 0;
  progress_ = cycle;
  ApbTxn t = apb_cur_;
  uint32_t want = 0;
  bool want_err = false;
  std::string what;
  bool known = expected_reg(t.addr, &want, &want_err, &what);
  if (apb_slverr_ != want_err)
    error("apb %s %03x (%s): pslverr %d, expected %d", t.write ? "write" : "read", t.addr, what.c_str(),
          int(apb_slverr_), int(want_err));
  if (!t.write) {
    if (t.check && known && apb_rdata_ != want)
      error("apb read %03x (%s) = %08x, expected %08x", t.addr, what.c_str(), apb_rdata_, want);
    if (want_err && apb_rdata_ != 0) error("apb read %03x with pslverr returned %08x, not zero", t.addr, apb_rdata_);
  } else if (!want_err) {
    apply_apb_write(t);
  }
  if (t.done) t.done(apb_rdata_, apb_slverr_, cycle);
}

void Env::apply_apb_write(const ApbTxn& t) {
  int c = 0;
  uint32_t offset = 0;
  if (!ctx_offset(t.addr, &c, &offset)) return;
  if (offset == JV_REG_CTRL) {
    // takes effect for ops written from the next cycle
    ctrl_write_ = t;
    ctrl_write_pending_ = true;
  } else if (offset == JV_REG_TURN_LIMIT) {
    uint32_t mask = 0;
    for (int b = 0; b < 4; b++)
      if ((t.strb >> b) & 1) mask |= 0xffu << (8 * b);
    mask &= JV_TURN_LIMIT_MASK;
    turn_limit[c] = (turn_limit[c] & ~mask) | (t.wdata & mask);
  } else if (offset == JV_REG_FLAGS && (t.strb & 1)) {
    unsigned mask = t.wdata & JV_FLAGS_MASK;
    model.clear_flags(c, mask);
    if (mask == JV_FLAGS_MASK) accrued_unknown_[c] = false;
  } else if (offset == JV_REG_ERROR && (t.strb & 1)) {
    if (t.wdata & JV_ERROR_OVERFLOW) drop_seen_[c] = false;
    // a beat with TLAST on the wrong beat may raise its error after a clear that follows it closely, so the bit
    // stays unknown until a clear with no such beat in the 16 cycles before it
    if (t.wdata & JV_ERROR_CHKPROTO) chkproto_seen_[c] = false;
    if (t.wdata & JV_ERROR_LDPROTO) {
      ldproto_seen_[c] = false;
      ldproto_unknown_[c] = cycle - last_ldproto_cycle[c] < 16;
    }
  }
}

void Env::apply_ctrl(const ApbTxn& t) {
  int c = 0;
  uint32_t offset = 0;
  ctx_offset(t.addr, &c, &offset);
  {
    if (t.strb & 1) {
      unsigned w = t.wdata & JV_CTRL_WEIGHT_MASK;
      w = w ? w : 1;
      if (w != ctrl_weight[c]) weight_change_ = cycle;
      ctrl_weight[c] = w;
    }
    if (t.strb & 2) ctrl_trap_en[c] = t.wdata & JV_CTRL_TRAP_EN_MASK;
    if (t.strb & 4) {
      unsigned rm = (t.wdata & JV_CTRL_RM_MASK) >> JV_CTRL_RM_SHIFT;
      if (rm <= 4) ctrl_rm[c] = rm;
    }
  }
}

// end of test

bool Env::drain(int64_t timeout) {
  return run_until([&] { return quiet(); }, timeout, "the block to finish every op, beat and packet");
}

void Env::dump_regs(unsigned ctx_mask) {
  for (int c = 0; c < kCtx; c++) {
    if (!((ctx_mask >> c) & 1)) continue;
    for (int r = 0; r < kArchRegs; r++) {
      ScriptOp s = store(unsigned(r));
      s.dump = true;
      push(c, s);
    }
  }
  drain();
}

void Env::final_checks() {
  drain();
  run(8);
  int64_t total = 0;
  for (int c = 0; c < kCtx; c++) total += retired[c];
  if (total == 0) error("no op retired in the whole test");
  for (int c = 0; c < kCtx; c++) {
    if (!store_got_[c].empty()) error("ctx %d: %zu store packets without a retired ST", c, store_got_[c].size());
    if (!renamable_[c].empty()) error("ctx %d: %zu accepted ops never dispatched", c, renamable_[c].size());
  }
  apb_read_wait(JV_REG_STATUS);
  apb_read_wait(JV_REG_ID);
  for (int c = 0; c < kCtx; c++) {
    apb_read_wait(JV_CTX_REG(c, JV_REG_CTRL));
    apb_read_wait(JV_CTX_REG(c, JV_REG_FLAGS));
    apb_read_wait(JV_CTX_REG(c, JV_REG_ERROR));
    apb_read_wait(JV_CTX_REG(c, JV_REG_TRAP_INFO));
    uint32_t trap_count = apb_read_wait(JV_CTX_REG(c, JV_REG_TRAP_COUNT));
    uint32_t ops_accepted = apb_read_wait(JV_CTX_REG(c, JV_REG_OPS_ACCEPTED));
    uint32_t ops_discarded = apb_read_wait(JV_CTX_REG(c, JV_REG_OPS_DISCARDED));
    uint32_t slots = apb_read_wait(JV_CTX_REG(c, JV_REG_FMA_SLOTS));
    fma_slots_read[c] = slots;
    uint32_t groups = apb_read_wait(JV_CTX_REG(c, JV_REG_CVT_GROUPS));
    uint32_t afull_count = apb_read_wait(JV_CTX_REG(c, JV_REG_AFULL_CYCLES));
    int64_t afull_want = afull_cycles[c] - (afull(c) ? 1 : 0);
    uint32_t lost = apb_read_wait(JV_CTX_REG(c, JV_REG_FMA_LOST));
    if (trap_count != uint32_t(traps[c])) error("ctx %d: TRAP_COUNT %u, expected %lld", c, trap_count, (long long)traps[c]);
    if (ops_accepted < accepted[c] || ops_accepted > accepted[c] + ambiguous[c])
      error("ctx %d: OPS_ACCEPTED %u, expected %lld to %lld", c, ops_accepted, (long long)accepted[c],
            (long long)(accepted[c] + ambiguous[c]));
    if (ops_accepted + ops_discarded != uint32_t(accepted[c] + discarded[c] + ambiguous[c]))
      error("ctx %d: OPS_ACCEPTED + OPS_DISCARDED = %u, expected %lld", c, ops_accepted + ops_discarded,
            (long long)(accepted[c] + discarded[c] + ambiguous[c]));
    if (uint32_t(afull_want) != afull_count)
      error("ctx %d: AFULL_CYCLES %u, expected %lld", c, afull_count, (long long)afull_want);
    if (traps[c] == 0 && groups != uint32_t(cvt_in_count[c]) && !ports_only_)
      error("ctx %d: CVT_GROUPS %u, convert groups seen %lld", c, groups, (long long)cvt_in_count[c]);
    if (traps[c] == 0 && slots < uint32_t(fma_slots[c]))
      error("ctx %d: FMA_SLOTS %u, fewer than the %lld slots seen", c, slots, (long long)fma_slots[c]);
    measure("ctx %d: retired %lld traps %lld accepted %u discarded %u fma_slots %u cvt_groups %u afull_cycles %u fma_lost %u",
            c, (long long)retired[c], (long long)traps[c], ops_accepted, ops_discarded, slots, groups, afull_count,
            lost);
  }
  int64_t entered = 0;
  for (int c = 0; c < kCtx; c++) entered += cvt_in_count[c];
  measure("trap latency worst %d over %d traps; convert latency worst %d over %d chained groups, %d late, %d of them behind an older convert, a busy unit or port, or a full write buffer",
          trap_latency_worst, trap_latency_count, cvt_worst, cvt_checked, cvt_late, cvt_excused);
  measure("convert groups selected %lld, entered the unit %lld, squashed before entering %lld; load-write requests %lld",
          (long long)cvt_selected, (long long)entered, (long long)cvt_squashed, (long long)load_requests);
  if (entered + cvt_squashed != cvt_selected)
    error("%lld convert selects, but %lld groups entered the unit and %lld were squashed", (long long)cvt_selected,
          (long long)entered, (long long)cvt_squashed);
  measure("load beat to register write worst %d cycles; longest load stream stall %d cycles", load_latency_worst,
          load_stall_worst);
  measure("early overflow mark: %lld FMA groups marked; %lld groups checked against their sources, %lld of them "
          "marked; %lld undecided on unwritten source words, %lld not checked for a flush in the mark cycle",
          (long long)mark_groups, (long long)mark_checked, (long long)mark_expected, (long long)mark_undecided,
          (long long)mark_flushed);
  measure("select hold: %lld FMA grants checked against their sources, %lld of them trap-enabled and predicted to "
          "overflow",
          (long long)hold_checked, (long long)hold_expected);
  measure("mirror: %lld dispatches, %lld group events, %lld done events, %lld register writes checked, %lld committed "
          "words compared with the model; store packets %lld",
          (long long)disp_count_, (long long)group_events.size(), (long long)done_count_, (long long)vrf_write_count_,
          (long long)committed_words, (long long)store_packets_);
  measure("write buffers: %lld reads of a buffered convert result, %lld committed halves waiting at a flush",
          (long long)buffer_reads, (long long)buffer_kept);
  measure("load-store streams: store checks %lld, index packets %lld (%lld void, %lld beats), indexed ops whose "
          "packet was compared %lld, lowest index credit at a packet start %d, retire_store pulses %lld, write-cycle "
          "marks checked %lld (taken %lld, dropped %lld, discarded %lld, illegal %lld)",
          (long long)checks_sent, (long long)index_packets, (long long)void_packets, (long long)index_beats,
          (long long)index_checked, credit_low, (long long)retire_stores, (long long)marks_checked,
          (long long)mark_counts[0], (long long)mark_counts[1], (long long)mark_counts[2], (long long)mark_counts[3]);
  for (int c = 0; c < kCtx; c++) {
    if (!check_owed_[c].empty()) error("ctx %d: %zu store checks never sent", c, check_owed_[c].size());
    if (!index_owed_[c].empty()) error("ctx %d: %zu index packets never received", c, index_owed_[c].size());
  }
  if ((disp_count_ == 0 || done_count_ == 0) && !ports_only_)
    error("the observation points reported no dispatch or completion");
}

// monitor events

void Env::on_disp(int ctx, int rob, int opcode, int rm, int pd0, int pd1, int pa0, int pa1, int pb, int pc0, int pc1,
                  int ldseq, int scalar, int tag) {
  disps_.push_back({ctx, rob, opcode, rm, pd0, pd1, pa0, pa1, pb, pc0, pc1, ldseq, scalar, tag});
}

void Env::on_xtag(int unit, int ctx, int rob, int group, int pd) { xtags_.push_back({unit, ctx, rob, group, pd}); }

void Env::on_done(int port, int ctx, int rob, int group, int flags, int exc, int lane) {
  dones_.push_back({port, ctx, rob, group, flags, exc, lane});
}

void Env::on_vrf_write(int port, int row, const uint32_t* data) {
  VrfWrite w;
  w.port = port;
  w.row = row;
  std::memcpy(w.data, data, sizeof w.data);
  vrf_writes_.push_back(w);
}

void Env::on_cvt_out(int pd, int group, int kind, const uint32_t* data) {
  CvtOut out;
  out.pd = pd;
  out.group = group;
  out.kind = kind;
  std::memcpy(out.data, data, sizeof out.data);
  cvt_outs_.push_back(out);
}

void Env::on_vrf_read(int port, int row) {
  int p = 4 * row + port / 2;
  if (p < kPhysRegs && drain_owed_[p][port % 2]) buffer_reads++;
  read_cycle_[port] = cycle;
  read_row_[port] = row;
  if (read_busy_cycle_[cycle & 63] != cycle) {
    read_busy_cycle_[cycle & 63] = cycle;
    read_busy_[cycle & 63] = 0;
  }
  read_busy_[cycle & 63] |= 1u << port;
}

void Env::on_state(int head, int head_valid, int flush, int accept, int select) {
  select_mask_ = unsigned(select);
  head_ = unsigned(head);
  head_valid_ = unsigned(head_valid);
  flush_mask_ = unsigned(flush);
  accept_mask_ = unsigned(accept);
  state_seen_ = true;
}

void Env::on_ld_wr(int pd, int half, int gnt) { ld_wr_.push_back({pd, half, gnt}); }

void Env::on_mark(int mark) { mark_ = mark != 0; }

void Env::on_fail(const char* what, int ctx) {
  if (cycle < 2) return;  // power-up: the checker's history registers are not yet loaded
  if (std::strcmp(what, "core_contract") == 0) {
    contract_hits[ctx]++;
    if (contract_break_ok[ctx]) return;
  }
  error("assertion %s failed (index %d)", what, ctx);
}

}  // namespace tb

// dpi entry points of the bound checker

void jv_mon_disp(int ctx, int rob, int opcode, int rm, int pd0, int pd1, int pa0, int pa1, int pb, int pc0, int pc1,
                 int ldseq, int scalar, int tag) {
  if (tb::g_env) tb::g_env->on_disp(ctx, rob, opcode, rm, pd0, pd1, pa0, pa1, pb, pc0, pc1, ldseq, scalar, tag);
}

void jv_mon_xtag(int unit_id, int ctx, int rob, int group_id, int pd) {
  if (tb::g_env) tb::g_env->on_xtag(unit_id, ctx, rob, group_id, pd);
}

void jv_mon_done(int port, int ctx, int rob, int group_id, int flags, int exc, int lane) {
  if (tb::g_env) tb::g_env->on_done(port, ctx, rob, group_id, flags, exc, lane);
}

void jv_mon_vrf_write(int port, int row, const svBitVecVal* data) {
  if (tb::g_env) tb::g_env->on_vrf_write(port, row, data);
}

void jv_mon_cvt_out(int pd, int group_id, int kind, const svBitVecVal* data) {
  if (tb::g_env) tb::g_env->on_cvt_out(pd, group_id, kind, data);
}

void jv_mon_vrf_read(int port, int row) {
  if (tb::g_env) tb::g_env->on_vrf_read(port, row);
}

void jv_mon_state(int head, int head_valid, int flush_mask, int accept_mask, int select_mask) {
  if (tb::g_env) tb::g_env->on_state(head, head_valid, flush_mask, accept_mask, select_mask);
}

void jv_mon_mark(int mark) {
  if (tb::g_env) tb::g_env->on_mark(mark);
}

void jv_mon_ld_wr(int pd, int half, int gnt) {
  if (tb::g_env) tb::g_env->on_ld_wr(pd, half, gnt);
}

void jv_mon_fail(const char* what, int ctx) {
  if (tb::g_env) tb::g_env->on_fail(what, ctx);
}

int jv_tb_select_hold(int ctx, int rob) { return tb::g_env ? tb::g_env->select_hold_expected(ctx, rob) : -1; }
