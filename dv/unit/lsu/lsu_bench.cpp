#include "lsu_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace lsutb {

namespace {

constexpr int kInitialIndexCredit = 4;
constexpr size_t kMaxLoadsOwed = 31;
constexpr int kPendingStores = 20;

using jv::env::beat_byte;
using jv::env::set_beat_byte;

}  // namespace

uint64_t private_ppn(int ctx, uint64_t vpn) {
  return 0x10000 + 0x1000 * static_cast<uint64_t>(ctx) + ((vpn * 0x9E5) & 0xFFF);
}

MemOp unit_op(Kind kind, uint64_t base) {
  MemOp op;
  op.kind = kind;
  op.mode = Mode::kUnit;
  op.base = base & jv::lsu::kVaMask;
  return op;
}

MemOp strided_op(Kind kind, bool word, uint64_t base, int32_t stride) {
  MemOp op = unit_op(kind, base);
  op.mode = Mode::kStrided;
  op.word = word;
  op.stride = stride;
  return op;
}

MemOp indexed_op(Kind kind, bool word, uint64_t base, const std::vector<uint32_t>& index) {
  MemOp op = unit_op(kind, base);
  op.mode = Mode::kIndexed;
  op.word = word;
  for (size_t i = 0; i < index.size() && i < static_cast<size_t>(jv::lsu::kSlots); ++i) op.index[i] = index[i];
  return op;
}

void random_data(Rng& rng, MemOp* op) {
  for (auto& byte : op->data) byte = static_cast<uint8_t>(rng.next());
}

Bench::Bench(const Cfg& cfg)
    : cfg_(cfg), rng_(cfg.seed), dut_(make_dut(cfg.seed)), memory_(cfg.memory, cfg.seed), walker_(cfg.walker, cfg.seed) {
  memory_.fail = [this](const std::string& what) { fail(what); };
  memory_.on_read = [this](int ctx, uint64_t block, int beats) { observe_read_request(ctx, block, beats); };
  writes_.fail = memory_.fail;
  memory_.on_write_address = [this](jv::env::WriteTxn& txn) { writes_.on_address(txn); };
  memory_.on_write_beat = [this](const jv::env::WriteTxn& txn, int beat, bool) { writes_.on_beat(txn, beat); };
  memory_.on_write_response = [this](const jv::env::WriteTxn& txn, bool error) { observe_write_response(txn, error); };
  walker_.fail = memory_.fail;
  walker_.lookup = [this](int ctx, uint64_t vpn) { return model_.table(ctx).find(vpn); };
  walker_.on_request = [this](int ctx, int port, uint64_t vpn) { observe_walk_request(ctx, port, vpn); };
  const char* trace = std::getenv("LSU_TRACE");
  trace_ = trace != nullptr && trace[0] == '1';
  assertion_base_ = dut_->assertion_errors();
  index_credit_max_ = kInitialIndexCredit;
}

Bench::~Bench() = default;

// LSU_TRACE=1 prints every transfer at the ports
void Bench::trace() const {
  const long long t = static_cast<long long>(cycle_);
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (in_.req_wr_en[ctx])
      std::printf("%lld req ctx %d mode %d kind %d base %#llx mark %d\n", t, ctx, static_cast<int>(in_.req_op[ctx].mode),
                  static_cast<int>(in_.req_op[ctx].kind), (unsigned long long)in_.req_op[ctx].base, in_.req_mark[ctx]);
    if (in_.retire_valid[ctx]) std::printf("%lld retire ctx %d store %d\n", t, ctx, in_.retire_store[ctx]);
    if (in_.trap_valid[ctx]) std::printf("%lld trap_valid ctx %d ack %d\n", t, ctx, in_.trap_ack[ctx]);
    if (out_.index_credit[ctx]) std::printf("%lld index credit ctx %d\n", t, ctx);
  }
  if (in_.index_valid && out_.index_ready)
    std::printf("%lld index ctx %d last %d void %d\n", t, in_.index_id, in_.index_last, in_.index_void);
  if (out_.check_valid && in_.check_ready) std::printf("%lld check ctx %d mask %#x\n", t, out_.check_id, out_.check_mask);
  if (out_.load_valid && in_.load_ready)
    std::printf("%lld load beat ctx %d last %d user %#x\n", t, out_.load_id, out_.load_last, out_.load_user);
  if (in_.store_valid && out_.store_ready) std::printf("%lld store beat ctx %d last %d\n", t, in_.store_id, in_.store_last);
  if (out_.axi.arvalid && in_.axi.arready)
    std::printf("%lld AR id %d addr %#llx len %d\n", t, out_.axi.arid, (unsigned long long)out_.axi.araddr, out_.axi.arlen);
  if (in_.axi.rvalid && out_.axi.rready) std::printf("%lld R id %d resp %d last %d\n", t, in_.axi.rid, in_.axi.rresp, in_.axi.rlast);
  if (out_.axi.awvalid && in_.axi.awready)
    std::printf("%lld AW id %d addr %#llx len %d\n", t, out_.axi.awid, (unsigned long long)out_.axi.awaddr, out_.axi.awlen);
  if (out_.axi.wvalid && in_.axi.wready) std::printf("%lld W strb %#x last %d\n", t, out_.axi.wstrb, out_.axi.wlast);
  if (in_.axi.bvalid && out_.axi.bready) std::printf("%lld B id %d resp %d\n", t, in_.axi.bid, in_.axi.bresp);
  if (out_.walk.req_valid && in_.walk.req_ready)
    std::printf("%lld walk ctx %d port %d vpn %#llx\n", t, out_.walk.req_ctx, out_.walk.req_port,
                (unsigned long long)out_.walk.req_vpn);
  if (in_.walk.rsp_valid)
    std::printf("%lld walk response ctx %d port %d ppn %#llx nomap %d\n", t, in_.walk.rsp_ctx, in_.walk.rsp_port,
                (unsigned long long)in_.walk.rsp_ppn, in_.walk.rsp_nomap);
}

void Bench::poison_read(uint64_t pa) {
  memory_.poison(&model_.memory(), pa, true);
}

void Bench::poison_write(uint64_t pa) {
  memory_.poison(&model_.memory(), pa, false);
}

int Bench::errors() const { return report_.errors() + static_cast<int>(dut_->assertion_errors() - assertion_base_); }


// reset and clearing

void Bench::reset(int cycles) {
  ++stats_.resets;
  for (int n = 0; n < cycles; ++n) {
    // every input toggles at random, and nothing may be accepted
    in_ = Drive{};
    in_.rst_n = false;
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      in_.req_wr_en[ctx] = rng_.chance(0.5);
      in_.req_mark[ctx] = rng_.below(4);
      in_.retire_valid[ctx] = rng_.chance(0.3);
      in_.trap_valid[ctx] = rng_.chance(0.3);
    }
    in_.index_valid = rng_.chance(0.5);
    in_.store_valid = rng_.chance(0.5);
    in_.check_ready = rng_.chance(0.5);
    in_.load_ready = rng_.chance(0.5);
    jv::env::scramble_in_reset(&in_.axi, &in_.walk, rng_.next());
    if (n == cycles - 1 && cfg_.apb_after_reset) apb_.setup_in_reset(&in_.apb, kRegId);
    dut_->apply(in_);
    dut_->eval();
    dut_->sample(&out_);
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      if (!out_.afull[ctx]) fail("afull low in reset");
    }
    if (out_.check_valid || out_.load_valid || out_.axi.arvalid || out_.axi.awvalid || out_.axi.wvalid || out_.walk.req_valid)
    {
      char text[160];
      std::snprintf(text, sizeof(text),
                    "valid output high in reset (reset cycle %d): check %d load %d arvalid %d awvalid %d wvalid %d walk %d", n,
                    out_.check_valid, out_.load_valid, out_.axi.arvalid, out_.axi.awvalid, out_.axi.wvalid,
                    out_.walk.req_valid);
      fail(text);
    }
    if (out_.index_ready || out_.store_ready || out_.axi.rready || out_.axi.bready) fail("ready high in reset");
    if (out_.apb.pready) fail("PREADY high in reset");
    if (out_.irq) fail("irq high in reset");
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      if (out_.index_credit[ctx]) fail("index credit pulse in reset");
    }
    dut_->clock();
    ++cycle_;
  }
  clear_after_reset();
  first_after_reset_ = true;
  if (cfg_.apb_after_reset) {
    apb_.setup_in_reset(&in_.apb, kRegId);
    apb_probe_ = true;
  }
}

void Bench::clear_after_reset() {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    program_[ctx].clear();
    load_pos_[ctx].clear();
    check_pos_[ctx].clear();
    index_pos_[ctx].clear();
    ar_loads_[ctx].clear();
    read_states_[ctx] = {{0, 0}};
    index_credit_[ctx] = index_credit_max_;
    afull_writes_[ctx] = 0;
    trap_active_[ctx] = false;
    pending_stores_[ctx] = 0;
    load_beat_index_[ctx] = 0;
  }
  for (auto& packet : index_tx_) packet = IndexPacket{};
  index_beat_ctx_ = -1;
  store_stream_.clear();
  store_beat_parity_ = 0;
  index_hold_ = false;
  store_hold_ = false;
  memory_.reset();
  walker_.reset();
  apb_.clear();
  apb_probe_ = false;
  writes_.clear();
  check_cycle_.clear();
  stray_index_.clear();
  stray_active_ = false;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    load_ops_[ctx] = tlb_misses_[ctx] = 0;
    error_bits_[ctx] = 0;
  }

  // writes in flight are lost with the memory's reset, so the image restarts from memory
  model_.reset();
  memory_.restart(&model_.memory());
}

// one cycle

void Bench::step() {
  for (auto& hook : hooks) hook(*this);

  // registered outputs of this cycle, seen by the models before they drive
  in_.rst_n = true;
  dut_->apply(in_);
  dut_->eval();
  dut_->sample(&out_);

  in_ = Drive{};
  in_.rst_n = true;

  drive_vector_unit();
  drive_cores();
  memory_.drive(&in_.axi, cycle_);
  walker_.drive(&in_.walk, cycle_);

  apb_.drive(&in_.apb);

  dut_->apply(in_);
  dut_->eval();
  dut_->sample(&out_);
  observe();
  first_after_reset_ = false;
  dut_->clock();
  ++cycle_;
}

void Bench::run() {
  reset(4 + rng_.below(4));
  while (cycle_ < cfg_.max_cycles) {
    bool scripts_left = false;
    for (int ctx = 0; ctx < kCtx; ++ctx) scripts_left |= !script_[ctx].empty();
    if (!scripts_left && idle()) break;
    if (cfg_.p_reset > 0 && rng_.chance(cfg_.p_reset)) {
      reset(1 + rng_.below(4));
    } else {
      step();
    }
  }
  if (!idle()) {
    fail("traffic did not drain");
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      if (program_[ctx].empty() && load_pos_[ctx].empty() && check_pos_[ctx].empty() && index_pos_[ctx].empty())
        continue;
      note("ctx %d: program %zu, beats owed %zu, checks owed %zu, packets owed %zu, writes owed %zu", ctx,
           program_[ctx].size(), load_pos_[ctx].size(), check_pos_[ctx].size(), index_pos_[ctx].size(),
           writes_.owed_count(ctx));
    }

    // a page walked again and again points at a lookup that never takes its walk's answer
    std::map<std::pair<int, uint64_t>, int64_t> walks;
    for (const auto& walk : walk_log) ++walks[walk];
    const auto most = std::max_element(walks.begin(), walks.end(),
                                       [](const auto& a, const auto& b) { return a.second < b.second; });
    if (most != walks.end())
      note("most walked: ctx %d port %d page %#llx, %lld walks of %zu", most->first.first / kLookupPorts,
           most->first.first % kLookupPorts, (unsigned long long)most->first.second, (long long)most->second,
           walk_log.size());
    return;
  }
  for (int n = 0; n < 8; ++n) step();
  if (!idle()) fail("activity after drain");
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (index_credit_[ctx] != index_credit_max_) note("ctx %d holds %d index credits after drain", ctx, index_credit_[ctx]);
  }

  // memory image against the model
  memory_.compare(model_.memory(), nullptr, &stats_.bytes_compared);
  if (cfg_.check_registers) check_registers();
}

void Bench::check_registers() {
  const uint32_t status = apb_read(kRegStatus);
  if ((status & 0xF) != 0xF) note("LSU_STATUS %#x after the drain, every context idle expected", status);
  bool irq_expected = false;
  const uint32_t enable = apb_read(kRegIrqEnable) & 0xF;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    const uint32_t error = apb_read(context_reg(ctx, kRegError));
    const uint32_t expected = error_bits_[ctx] | writes_.error_bits[ctx] | expect_error[ctx];
    if (error != expected) note("ctx %d ERROR %#x, expected %#x", ctx, error, expected);
    irq_expected |= error != 0 && ((enable >> ctx) & 1);

    const auto read = [&](uint32_t offset) { return apb_read(context_reg(ctx, offset)); };
    writes_.check_registers(ctx, read, (expect_error[ctx] & (kErrorWrite | kErrorWriteLookup)) != 0,
                            {load_ops_[ctx], memory_.read_beats[ctx], memory_.write_beats[ctx], tlb_misses_[ctx]});
  }
  step();
  if (out_.irq != irq_expected) note("irq %d with the error bits read, expected %d", out_.irq, irq_expected);
  bool slverr = false;
  const uint32_t unmapped = apb_read(0x018, &slverr);
  if (!slverr || unmapped != 0) note("read of an unmapped register: PSLVERR %d, data %#x", slverr, unmapped);
}

bool Bench::idle() const {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (!program_[ctx].empty() || !load_pos_[ctx].empty() || !check_pos_[ctx].empty() || !index_pos_[ctx].empty() ||
        writes_.owed(ctx))
      return false;
  }
  for (const auto& packet : index_tx_) {
    if (packet.op) return false;
  }
  return stray_index_.empty() && store_stream_.empty() && memory_.idle() && walker_.idle() && apb_.idle();
}


// cores

void Bench::drive_cores() {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    in_.req_op[ctx] = MemOp{};
    if (!cfg_.ctx_on[ctx] || script_[ctx].empty()) continue;
    if (!out_.afull[ctx]) afull_writes_[ctx] = 0;
    if (out_.afull[ctx] && afull_writes_[ctx] >= kAfullWrites && !cfg_.break_contract) continue;
    if (trap_active_[ctx] && cfg_.pause_in_trap) continue;
    const ScriptOp& next = script_[ctx].front();
    if (!first_after_reset_ && (next.at > cycle_ || !rng_.chance(cfg_.p_write))) continue;
    if (next.memory && next.op.kind == Kind::kLoad && load_pos_[ctx].size() >= kMaxLoadsOwed) continue;
    if (next.after_previous && (!program_[ctx].empty() || trap_active_[ctx])) continue;
    if (out_.afull[ctx]) ++afull_writes_[ctx];
    const ScriptOp sop = next;
    script_[ctx].pop_front();
    const bool discard = trap_active_[ctx];

    // a memory op that meets a full request queue reaches neither block
    if (sop.memory && out_.full[ctx]) {
      if (!cfg_.break_contract) note("ctx %d request queue full although the core kept the issue contract", ctx);
      error_bits_[ctx] |= kErrorOverflow;
      in_.req_wr_en[ctx] = true;
      in_.req_op[ctx] = sop.op;
      continue;
    }

    auto op = std::make_shared<Op>();
    op->ctx = ctx;
    op->memory = sop.memory;
    op->written = cycle_;
    if (!sop.memory) {
      op->done_at = cycle_ + sop.other_latency;
      op->other_trap = sop.other_trap;
      op->held = sop.held;
      if (!discard) program_[ctx].push_back(op);
      continue;
    }
    op->op = sop.op;
    op->fate = discard ? Fate::kDiscarded : sop.fate;
    op->serial = model_.request(ctx, op->op, op->fate);
    if (op->dead()) ++stats_.dead_ops;
    op->plan = model_.find(op->serial)->plan;

    // a taken op looks up its elements up to its first alignment or translation fault
    if (op->fate == Fate::kTaken) {
      for (const auto& element : op->plan.elements) {
        walk_pages_[ctx][0].insert(element.va >> jv::lsu::kPageBits);
        const bool early = element.fault != jv::lsu::Fault::kNone && element.fault != jv::lsu::Fault::kReadError;
        if (early) break;
      }
    }
    if (op->op.kind == Kind::kLoad) {
      load_pos_[ctx].push_back(op);
      op->ar_index = ar_loads_[ctx].size();
      ar_loads_[ctx].push_back(op);
    } else {
      check_pos_[ctx].push_back(op);
    }
    if (op->indexed()) index_pos_[ctx].push_back(op);
    if (op->fate == Fate::kTaken || op->fate == Fate::kIllegal) program_[ctx].push_back(op);

    in_.req_wr_en[ctx] = true;
    in_.req_op[ctx] = op->op;
    in_.req_tag[ctx] = static_cast<int>(op->serial & 0xFF);
    in_.req_mark[ctx] = static_cast<int>(op->fate);
  }
}

// vector unit

void Bench::trap(int ctx) {
  trap_active_[ctx] = true;
  trap_ack_at_[ctx] = cycle_ + rng_.range(0, cfg_.trap_window_max);
  ++stats_.traps;
  for (auto& op : program_[ctx]) {
    op->squashed = true;
    if (op->memory && op->op.kind == Kind::kStore && op->check_seen && op->plan.first_fault < 0 &&
        op->check_mask == 0)
      --pending_stores_[ctx];
    if (index_tx_[ctx].op == op && index_tx_[ctx].sent > 0) ++stats_.squashed_mid_packet;
  }
  program_[ctx].clear();
  model_.trap(ctx);
}

void Bench::release_held(int ctx, bool trap_it) {
  for (auto& op : program_[ctx]) {
    if (op->held) {
      op->held = false;
      op->other_trap = trap_it;
      op->done_at = cycle_;
      return;
    }
  }
}

void Bench::retire_and_trap(int ctx) {
  if (program_[ctx].empty()) return;
  OpPtr head = program_[ctx].front();
  if (head->memory && head->fate == Fate::kIllegal) {
    if (head->written < cycle_) trap(ctx);
    return;
  }
  if (!head->memory) {
    if (head->held || head->done_at > cycle_) return;
    if (head->other_trap) {
      trap(ctx);
      return;
    }
    in_.retire_valid[ctx] = true;
    program_[ctx].pop_front();
    return;
  }
  if (head->op.kind == Kind::kLoad) {
    if (head->beats < 2 || head->beat_cycle >= cycle_) return;
    if (head->plan.first_fault >= 0) {
      trap(ctx);
      return;
    }
    std::string what;
    ++stats_.loads_checked;
    if (!jv::env::compare_load(model_, head->serial, head->beat, &what))
      note("ctx %d load at %#llx: %s", ctx, static_cast<unsigned long long>(head->op.base), what.c_str());
    model_.retire(ctx);
    in_.retire_valid[ctx] = true;
    program_[ctx].pop_front();
    return;
  }
  if (!head->check_seen) return;
  if (head->plan.first_fault >= 0) {
    trap(ctx);
    return;
  }
  if (!head->issued || head->retire_at > cycle_) return;
  model_.retire(ctx);
  ++stats_.stores_retired;
  in_.retire_valid[ctx] = true;
  in_.retire_store[ctx] = true;
  const std::vector<Access>& writes = model_.last_writes();
  for (const Access& access : head->plan.accesses)
    walk_pages_[ctx][1].insert(head->plan.elements[access.first_element].va >> jv::lsu::kPageBits);
  writes_.expect(ctx, writes, static_cast<uint32_t>(head->serial & 0xFF));
  if (!model_.last_lookup_failures().empty())
    writes_.lookup_failure(ctx, static_cast<uint32_t>(head->serial & 0xFF), model_.last_lookup_failures().front());
  if (writes.empty()) --pending_stores_[ctx];
  program_[ctx].pop_front();
}

void Bench::issue_stores(int ctx) {
  for (auto& op : program_[ctx]) {
    if (!op->memory || op->op.kind != Kind::kStore || op->fate != Fate::kTaken) return;
    if (op->issued) continue;
    if (!op->check_seen || op->plan.first_fault >= 0 || !rng_.chance(cfg_.p_store_issue)) return;
    op->issued = true;
    op->retire_at = cycle_ + 1 + rng_.range(0, cfg_.retire_delay_max);
    for (int half = 0; half < 2; ++half) {
      Beat beat{};
      for (int byte = 0; byte < jv::lsu::kBlockBytes; ++byte)
        set_beat_byte(&beat, byte, op->op.data[jv::lsu::kBlockBytes * half + byte]);
      store_stream_.emplace_back(ctx, beat);
    }
    return;
  }
}

void Bench::drive_vector_unit() {
  // trap_valid stays high up to and including the acknowledge cycle
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (!trap_active_[ctx]) continue;
    if (trap_ack_at_[ctx] < cycle_) {
      trap_active_[ctx] = false;
      continue;
    }
    in_.trap_valid[ctx] = true;
    in_.trap_ack[ctx] = trap_ack_at_[ctx] == cycle_;
  }
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (!trap_active_[ctx]) retire_and_trap(ctx);
  }
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (in_.trap_valid[ctx] || !trap_active_[ctx]) continue;
    in_.trap_valid[ctx] = true;
    in_.trap_ack[ctx] = trap_ack_at_[ctx] == cycle_;
  }
  for (int ctx = 0; ctx < kCtx; ++ctx) issue_stores(ctx);

  // index packets: a packet starts only on credit for all of it and is always completed, and
  // the packets of different contexts interleave at any beat
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    IndexPacket& packet = index_tx_[ctx];
    if (packet.op || index_pos_[ctx].empty() || !rng_.chance(cfg_.p_index_start)) continue;
    const OpPtr& op = index_pos_[ctx].front();
    const bool is_void = !op->live();
    const int need = is_void ? 1 : op->index_beats();
    if (op->written >= cycle_ || index_credit_[ctx] < need || cycle_ < cfg_.index_hold_until[ctx]) continue;
    packet.op = op;
    packet.is_void = is_void;
    packet.sent = 0;
    packet.beats.clear();
    for (int b = 0; b < need; ++b) {
      Beat beat{};
      for (int w = 0; w < kBeatWords && !is_void; ++w) beat.word[w] = op->op.index[kBeatWords * b + w];
      packet.beats.push_back(beat);
    }
    if (is_void) ++stats_.void_packets;
    index_credit_[ctx] -= need;
  }
  int beat_ctx = index_hold_ ? index_beat_ctx_ : -1;
  if (beat_ctx < 0 && rng_.chance(cfg_.p_index_beat)) {
    std::vector<int> ready;
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      if (index_tx_[ctx].op) ready.push_back(ctx);
    }
    if (!ready.empty()) beat_ctx = ready[rng_.below(static_cast<int>(ready.size()))];
  }
  bool any_packet = false;
  for (const auto& packet : index_tx_) any_packet |= packet.op != nullptr;
  if (beat_ctx >= 0) {
    const IndexPacket& packet = index_tx_[beat_ctx];
    in_.index_valid = true;
    in_.index_data = packet.beats.front();
    in_.index_id = beat_ctx;
    in_.index_last = packet.beats.size() == 1;
    in_.index_void = packet.is_void;
  } else if (!any_packet && (stray_active_ || (!stray_index_.empty() && index_credit_[stray_index_.front().first] > 0))) {
    const auto& stray = stray_index_.front();
    in_.index_valid = true;
    in_.index_id = stray.first;
    in_.index_data = stray.second;
    in_.index_last = (stray.second.word[0] & 1) != 0;
    in_.index_void = (stray.second.word[0] & 2) != 0;
    if (!stray_active_) --index_credit_[stray.first];
    stray_active_ = true;
  }
  index_beat_ctx_ = beat_ctx;

  // store data
  if (!store_stream_.empty() && (store_hold_ || rng_.chance(cfg_.p_store_beat))) {
    in_.store_valid = true;
    in_.store_id = store_stream_.front().first;
    in_.store_data = store_stream_.front().second;
    in_.store_last = store_beat_parity_ == 1;
  }

  in_.check_ready = rng_.chance(cfg_.p_check_ready);
  in_.load_ready = rng_.chance(cfg_.p_load_ready);
}

void Bench::inject_index_beat(int ctx, bool last, bool is_void) {
  Beat beat{};
  beat.word[0] = (last ? 1u : 0u) | (is_void ? 2u : 0u);
  stray_index_.emplace_back(ctx, beat);
  error_bits_[ctx] |= kErrorIndex;
}

void Bench::inject_store_beats(int ctx) {
  store_stream_.emplace_back(ctx, Beat{});
  store_stream_.emplace_back(ctx, Beat{});
  error_bits_[ctx] |= kErrorStoreProtocol;
}

// a load can be passed over once it is dead or squashed, or once its remaining reads may be
// skipped; a live one is passed once its reads are all made
std::set<std::pair<size_t, size_t>> Bench::read_closure(int ctx) const {
  const auto& loads = ar_loads_[ctx];
  std::set<std::pair<size_t, size_t>> states = read_states_[ctx];
  std::vector<std::pair<size_t, size_t>> work(states.begin(), states.end());
  while (!work.empty()) {
    const auto state = work.back();
    work.pop_back();
    if (state.first >= loads.size()) continue;
    const Op& op = *loads[state.first];
    bool pass = op.dead() || op.squashed;
    if (!pass) {
      pass = true;
      for (size_t k = state.second; k < op.plan.accesses.size(); ++k) pass &= op.plan.accesses[k].optional;
    }
    if (pass && states.emplace(state.first + 1, 0).second) work.emplace_back(state.first + 1, 0);
  }
  return states;
}

bool Bench::walk_in_flight(int ctx, uint64_t vpn) const { return walker_.in_flight(ctx, vpn); }

int Bench::index_beats_sent(int ctx) const {
  return index_tx_[ctx].op ? index_tx_[ctx].sent : -1;
}

// APB

void Bench::apb_start(bool write, uint32_t addr, uint32_t data, int strobe) { apb_.start(write, addr, data, strobe); }


// observation

void Bench::observe() {
  if (first_after_reset_) {
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      if (out_.afull[ctx]) fail("afull high in the first cycle after reset");
    }
    if (!out_.index_ready) fail("index stream not ready in the first cycle after reset");
    if (!out_.store_ready) fail("store stream not ready in the first cycle after reset");
    if (apb_probe_ && !out_.apb.pready) fail("APB access not completed in the first cycle after reset");
  }
  if (!out_.index_ready) fail("index stream TREADY low outside reset");
  if (!out_.axi.rready) fail("RREADY low");
  if (!out_.axi.bready) fail("BREADY low");

  index_hold_ = in_.index_valid && !out_.index_ready && index_beat_ctx_ >= 0;
  store_hold_ = in_.store_valid && !out_.store_ready;

  // apb
  if (apb_.observe(out_.apb) && apb_probe_) {
    apb_probe_ = false;
    ++stats_.apb_probes;
    if (apb_.rdata != kBlockId || apb_.slverr) note("ID read after reset gave %#x", apb_.rdata);
  }

  // index stream
  if (in_.index_valid && out_.index_ready && index_beat_ctx_ >= 0) {
    IndexPacket& packet = index_tx_[index_beat_ctx_];
    packet.beats.pop_front();
    ++packet.sent;
    if (packet.beats.empty()) {
      const int ctx = index_beat_ctx_;
      index_packet_log.emplace_back(ctx, cycle_);
      if (index_pos_[ctx].empty() || index_pos_[ctx].front() != packet.op) {
        fail("index packet bookkeeping");
      } else {
        index_pos_[ctx].pop_front();
      }
      packet.op.reset();
    }
  } else if (in_.index_valid && out_.index_ready && stray_active_) {
    stray_index_.pop_front();
    stray_active_ = false;
  }
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (!out_.index_credit[ctx]) continue;
    if (++index_credit_[ctx] > index_credit_max_) {
      note("ctx %d index credit above %d", ctx, index_credit_max_);
      index_credit_[ctx] = index_credit_max_;
    }
  }

  // store stream
  if (in_.store_valid && out_.store_ready) {
    store_stream_.pop_front();
    store_beat_parity_ ^= 1;
  }

  if (trace_) trace();
  if (out_.check_valid && in_.check_ready) observe_check();
  if (out_.load_valid && in_.load_ready) observe_load_beat();

  memory_.observe(in_.axi, out_.axi, cycle_);
  walker_.observe(in_.walk, out_.walk, cycle_);
  stats_.ar_count = memory_.reads;
  stats_.aw_count = memory_.writes;
  stats_.read_errors = memory_.read_errors;
  stats_.write_errors = memory_.write_errors;
  stats_.walks = walker_.requests;
  for (int port = 0; port < kLookupPorts; ++port) stats_.walks_port[port] = walker_.requests_port[port];
  stats_.reversed_walks = walker_.reversed;

  int64_t pending = 0;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    pending = std::max<int64_t>(pending, pending_stores_[ctx]);
    if (pending_stores_[ctx] > kPendingStores && !pending_reported_) {
      pending_reported_ = true;
      note("ctx %d has %d stores checked and not yet written, more than %d pending entries", ctx, pending_stores_[ctx],
           kPendingStores);
    }
  }
  stats_.max_pending_stores = std::max(stats_.max_pending_stores, pending);
}

void Bench::check_fault_mask(const Op& op, uint32_t mask, const char* what) {
  const jv::lsu::Plan& plan = op.plan;
  if (plan.first_fault < 0) {
    if (mask != 0) note("ctx %d %s: fault mask %#x on a clean op", op.ctx, what, mask);
    return;
  }
  if (mask == 0) {
    note("ctx %d %s: no fault, model's lowest faulting slot %d", op.ctx, what, plan.fault_slot);
    return;
  }
  if (mask != plan.fault_slots)
    note("ctx %d %s: fault mask %#x, model's lowest faulting slot %d (slots %#x)", op.ctx, what, mask,
         plan.fault_slot, plan.fault_slots);
}

void Bench::observe_check() {
  const int ctx = out_.check_id;
  if (ctx >= kCtx || check_pos_[ctx].empty()) {
    note("store check of ctx %d with no store owed", ctx);
    return;
  }
  OpPtr op = check_pos_[ctx].front();
  check_pos_[ctx].pop_front();
  op->check_seen = true;
  op->check_mask = out_.check_mask;
  if (op->dead() && out_.check_mask != 0) note("ctx %d check mask %#x of a store not taken", ctx, out_.check_mask);
  if (op->live()) {
    check_fault_mask(*op, out_.check_mask, "store check");
    if (op->plan.first_fault < 0) {
      ++pending_stores_[ctx];
      check_cycle_[static_cast<uint64_t>(ctx) * 256 + (op->serial & 0xFF)] = cycle_;
    }
  }
}

void Bench::observe_load_beat() {
  const int ctx = out_.load_id;
  if (ctx >= kCtx || load_pos_[ctx].empty()) {
    note("load beat of ctx %d with no load owed", ctx);
    return;
  }
  OpPtr op = load_pos_[ctx].front();
  const int index = op->beats;
  if (out_.load_last != (index == 1)) note("ctx %d load beat %d TLAST %d", ctx, index, out_.load_last);
  if (op->written >= cycle_) note("ctx %d load beat in its op's write cycle", ctx);
  op->beat[index] = out_.load_data;
  op->user |= (out_.load_user & 0xFFFFu) << (16 * index);
  op->beat_cycle = cycle_;
  load_beat_cycles.push_back(cycle_);
  load_beat_ctx.push_back(ctx);
  if (op->dead()) {
    bool zero = out_.load_user == 0;
    for (uint32_t word : out_.load_data.word) zero &= word == 0;
    if (!zero) note("ctx %d load beat of a load not taken carries data or faults", ctx);
  }
  if (++op->beats < 2) return;
  ++load_ops_[ctx];
  load_pos_[ctx].pop_front();
  if (!op->live()) return;
  check_fault_mask(*op, op->user, "load");
  size_t required = 0;
  for (size_t k = 0; k < op->plan.accesses.size(); ++k) {
    if (!op->plan.accesses[k].optional) required = k + 1;
  }

  // its reads have all been made, so only assignments past them remain
  if (required > 0) {
    std::set<std::pair<size_t, size_t>> kept;
    for (const auto& state : read_closure(ctx)) {
      if (state.first > op->ar_index || (state.first == op->ar_index && state.second >= required)) kept.insert(state);
    }
    if (kept.empty()) {
      note("ctx %d load at %#llx answered before its %zu reads were made", ctx, (unsigned long long)op->op.base,
           required);
    } else {
      read_states_[ctx] = kept;
    }
  }
}

void Bench::observe_read_request(int ctx, uint64_t block, int beats) {
  // every assignment of the reads so far to the context's loads that keeps program order
  const auto& loads = ar_loads_[ctx];
  std::set<std::pair<size_t, size_t>> next;
  int elements = -1;
  for (const auto& state : read_closure(ctx)) {
    if (state.first >= loads.size()) continue;
    const Op& op = *loads[state.first];
    if (op.dead() || state.second >= op.plan.accesses.size()) continue;
    const Access& access = op.plan.accesses[state.second];
    if (access.block(0) != block || access.beats != beats) continue;
    next.emplace(state.first, state.second + 1);
    if (elements < 0) elements = access.last_element - access.first_element;
  }
  ar_elements.push_back(elements);
  if (next.empty()) {
    note("ctx %d read %#llx len %d matches no read owed in program order", ctx, (unsigned long long)block, beats - 1);
    const auto states = read_closure(ctx);
    int shown = 0;
    for (const auto& state : states) {
      if (state.first >= loads.size() || shown++ >= 3) continue;
      const Op& op = *loads[state.first];
      const bool more = state.second < op.plan.accesses.size();
      note("  owed: load %#llx mode %d fate %d squashed %d, read %zu of %zu, next %#llx len %d",
           (unsigned long long)op.op.base, static_cast<int>(op.op.mode), static_cast<int>(op.fate), op.squashed,
           state.second, op.plan.accesses.size(),
           more ? (unsigned long long)op.plan.accesses[state.second].block(0) : 0ULL,
           more ? op.plan.accesses[state.second].beats - 1 : -1);
    }
  } else {
    read_states_[ctx] = next;
  }
}

void Bench::observe_write_response(const jv::env::WriteTxn& txn, bool error) {
  writes_.on_response(txn, error);
  if (!txn.last_of_store) return;
  --pending_stores_[txn.id];
  const auto found = check_cycle_.find(static_cast<uint64_t>(txn.id) * 256 + (txn.owner & 0xFF));
  if (found == check_cycle_.end()) return;
  store_lifetimes.push_back(cycle_ - found->second);
  check_cycle_.erase(found);
}

void Bench::observe_walk_request(int ctx, int port, uint64_t vpn) {
  ++tlb_misses_[ctx];
  walk_log.emplace_back(ctx * kLookupPorts + port, vpn);
  if (walk_pages_[ctx][port].count(vpn) == 0)
    note("walk of ctx %d port %d for page %#llx, which no op of the context looks up there", ctx, port,
         (unsigned long long)vpn);
}

}  // namespace lsutb
