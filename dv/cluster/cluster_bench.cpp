#include "cluster_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>

#include "jv_regs.h"

namespace cltb {

namespace {

constexpr int kIndexCredit = 4;
constexpr int64_t kSquashedReadWindow = 2000;
constexpr unsigned kTopErrorOverflow = 0x1;
constexpr unsigned kRmCsr = 0;
constexpr bool kTrapEnable = false;
constexpr int kRegWords = 16;

using jv::env::beat_byte;
using jv::lsu::kBlockBytes;
using jv::lsu::kPageBits;
using jv::lsu::kPageBytes;
using jv::lsu::kRegBytes;

uint8_t reg_byte(const jv::Beat* beats, int byte) {
  const jv::Beat& beat = beats[byte / kBlockBytes];
  const int in_beat = byte % kBlockBytes;
  return static_cast<uint8_t>(beat.word[in_beat / 4] >> (8 * (in_beat % 4)));
}

ClusterOp memory_op(unsigned opcode, unsigned reg, unsigned vb, const MemOp& mem) {
  ClusterOp op;
  op.script = tb::ScriptOp{};
  op.script.op = tb::mem_op(opcode, reg, vb).op;
  op.script.base = mem.base;
  op.script.stride = static_cast<uint32_t>(mem.stride);
  op.mem = mem;
  return op;
}

MemOp make_mem(Kind kind, Mode mode, bool word, uint64_t base, int32_t stride) {
  MemOp mem;
  mem.kind = kind;
  mem.mode = mode;
  mem.word = word;
  mem.base = base & jv::lsu::kVaMask;
  mem.stride = stride;
  return mem;
}

}  // namespace

bool is_memory(unsigned opcode) { return opcode == tb::OPC_LD || opcode == tb::OPC_ST || (opcode >= 8 && opcode <= 15); }

ClusterOp op_ld(unsigned vd, uint64_t base) {
  return memory_op(tb::OPC_LD, vd, 0, make_mem(Kind::kLoad, Mode::kUnit, false, base, 0));
}

ClusterOp op_st(unsigned va, uint64_t base) {
  return memory_op(tb::OPC_ST, va, 0, make_mem(Kind::kStore, Mode::kUnit, false, base, 0));
}

ClusterOp op_lds(bool word, unsigned vd, uint64_t base, int32_t stride) {
  return memory_op(word ? tb::OPC_LDS_W : tb::OPC_LDS_H, vd, 0, make_mem(Kind::kLoad, Mode::kStrided, word, base, stride));
}

ClusterOp op_sts(bool word, unsigned va, uint64_t base, int32_t stride) {
  return memory_op(word ? tb::OPC_STS_W : tb::OPC_STS_H, va, 0,
                   make_mem(Kind::kStore, Mode::kStrided, word, base, stride));
}

ClusterOp op_ldx(bool word, unsigned vd, unsigned vb, uint64_t base, const uint32_t* index) {
  MemOp mem = make_mem(Kind::kLoad, Mode::kIndexed, word, base, 0);
  for (int i = 0; i < (word ? 16 : 32); ++i) mem.index[i] = index[i];
  return memory_op(word ? tb::OPC_LDX_W : tb::OPC_LDX_H, vd, vb, mem);
}

ClusterOp op_stx(bool word, unsigned va, unsigned vb, uint64_t base, const uint32_t* index) {
  MemOp mem = make_mem(Kind::kStore, Mode::kIndexed, word, base, 0);
  for (int i = 0; i < (word ? 16 : 32); ++i) mem.index[i] = index[i];
  return memory_op(word ? tb::OPC_STX_W : tb::OPC_STX_H, va, vb, mem);
}

ClusterOp op_mov(unsigned vd, unsigned va) {
  ClusterOp op;
  op.script = tb::mov(vd, va);
  return op;
}

ClusterOp op_illegal() {
  ClusterOp op;
  op.script.op = tb::make_op(20, 0, 0, 0, 0);
  return op;
}

uint64_t data_ppn(int ctx, uint64_t vpn) {
  return 0x20000 + 0x2000 * static_cast<uint64_t>(ctx) + ((vpn * 0x9E5) & 0xFFF);
}

void fill_page(Bench& bench, uint64_t ppn, uint64_t seed) {
  uint64_t x = seed * 0x9E3779B97F4A7C15ull + ppn;
  for (uint64_t byte = 0; byte < kPageBytes; ++byte) {
    x = x * 6364136223846793005ull + 1442695040888963407ull;
    bench.preload((ppn << kPageBits) + byte, static_cast<uint8_t>(x >> 56));
  }
}

Bench::Bench(const Cfg& cfg)
    : cfg_(cfg),
      rng_(tb::mix_hash(cfg.seed, 0xC1)),
      dut_(make_dut(cfg.seed)),
      memory_(cfg.memory, cfg.seed),
      walker_(cfg.walker, cfg.seed) {
  assertion_base_ = dut_->assertion_errors();
  memory_.fail = [this](const std::string& what) { fail(what); };
  memory_.on_read = [this](int ctx, uint64_t block, int beats) { observe_read(ctx, block, beats); };
  writes_.fail = memory_.fail;
  memory_.on_write_address = [this](jv::env::WriteTxn& txn) { writes_.on_address(txn); };
  memory_.on_write_beat = [this](const jv::env::WriteTxn& txn, int beat, bool) { writes_.on_beat(txn, beat); };
  memory_.on_write_response = [this](const jv::env::WriteTxn& txn, bool error) {
    writes_.on_response(txn, error);
    if (txn.last_of_store) --pending_stores_[txn.id];
  };
  walker_.fail = memory_.fail;
  walker_.lookup = [this](int ctx, uint64_t vpn) { return lsu_.table(ctx).find(vpn); };
  walker_.on_request = [this](int ctx, int, uint64_t) { ++tlb_misses_[ctx]; };
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    core_[ctx].ctx = ctx;
    core_[ctx].cfg.write_prob = cfg_.p_write;
    core_[ctx].cfg.ack_delay_max = cfg_.ack_delay_max;
    core_[ctx].cfg.break_contract = cfg_.break_contract[ctx];
  }
}

Bench::~Bench() = default;

int Bench::errors() const { return report_.errors() + static_cast<int>(dut_->assertion_errors() - assertion_base_); }


void Bench::map(int ctx, uint64_t vpn, uint64_t ppn, bool read, bool write) { lsu_.table(ctx).map(vpn, ppn, read, write); }

void Bench::unmap(int ctx, uint64_t vpn) { lsu_.table(ctx).unmap(vpn); }

void Bench::preload(uint64_t pa, uint8_t value) {
  lsu_.memory().write(pa, value);
  memory_.phys().write(pa, value);
}

void Bench::poison_read(uint64_t pa) {
  memory_.poison(&lsu_.memory(), pa, true);
}

void Bench::poison_write(uint64_t pa) {
  memory_.poison(&lsu_.memory(), pa, false);
}

void Bench::push(int ctx, const ClusterOp& op) {
  core_[ctx].script.push_back(op.script);
  extra_[ctx].push_back(op);
}

bool Bench::script_empty() const {
  for (const auto& core : core_) {
    if (!core.script.empty()) return false;
  }
  return true;
}

// reset

void Bench::reset(int cycles) {
  ++stats_.resets;
  for (int n = 0; n < cycles; ++n) {
    // every input toggles at random, and nothing may be accepted
    in_ = Drive{};
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      in_.wr_en[ctx] = rng_.chance(0.5);
      in_.op[ctx] = rng_.next() & ((uint64_t{1} << tb::kOpBits) - 1);
      in_.trap_ack[ctx] = rng_.chance(0.3);
    }
    jv::env::scramble_in_reset(&in_.axi, &in_.walk, rng_.next());
    if (n == cycles - 1) apb_.setup_in_reset(&in_.apb, kLsuWindow + JV_LSU_REG_ID);
    dut_->apply(in_);
    dut_->eval();
    dut_->sample(&out_);
    // the trap and retire registers are cleared by the first reset edge and seen zero after the second
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      if (!out_.afull[ctx]) fail("issue_afull low in reset");
      if (n >= 2 && (out_.trap_valid[ctx] || out_.retire_valid[ctx] || out_.trap_cause[ctx] || out_.trap_tag[ctx] ||
                     out_.trap_element[ctx] || out_.trap_flags[ctx] || out_.retire_tag[ctx] || out_.retire_flags[ctx]))
        note("ctx %d trap or retire port not zero in reset cycle %d", ctx, n + 1);
    }
    if (out_.axi.arvalid || out_.axi.awvalid || out_.axi.wvalid || out_.walk.req_valid) fail("valid output high in reset");
    if (out_.axi.rready || out_.axi.bready) fail("RREADY or BREADY high in reset");
    if (out_.apb.pready) fail("PREADY high in reset");
    if (out_.irq) fail("irq high in reset");
    dut_->clock();
    ++cycle_;
  }
  clear_after_reset();
  first_after_reset_ = true;
  apb_.setup_in_reset(&in_.apb, kLsuWindow + JV_LSU_REG_ID);
  apb_probe_ = true;
}

void Bench::clear_after_reset() {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    program_[ctx].clear();
    load_pos_[ctx].clear();
    check_pos_[ctx].clear();
    index_pos_[ctx].clear();
    reads_open_[ctx].clear();
    index_beat_[ctx] = 0;
    index_credit_[ctx] = kIndexCredit;
    pending_stores_[ctx] = 0;
    load_ops_[ctx] = tlb_misses_[ctx] = 0;
    lsu_error_[ctx] = top_error_[ctx] = trap_count_[ctx] = 0;
    manual_ack_[ctx] = false;
    prev_trap_valid_[ctx] = false;
    tb::Core& core = core_[ctx];
    core.afull_writes = 0;
    core.trap_rise = -1;
    core.ack_at = -1;
  }
  written_.clear();
  memory_.reset();
  walker_.reset();
  writes_.clear();
  apb_.clear();
  apb_probe_ = false;

  // writes in flight are lost with the memory's reset, so the image restarts from memory
  vector_.reset();
  lsu_.reset();
  memory_.restart(&lsu_.memory());
}

// one cycle

void Bench::step() {
  for (auto& hook : hooks) hook(*this);

  // registered outputs of this cycle: retires and trap records come before this cycle's writes
  in_.rst_n = true;
  dut_->apply(in_);
  dut_->eval();
  dut_->sample(&out_);
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (out_.retire_valid[ctx]) retire(ctx);
    if (out_.trap_valid[ctx] && !prev_trap_valid_[ctx]) trap(ctx);
    prev_trap_valid_[ctx] = out_.trap_valid[ctx];
  }

  in_ = Drive{};
  in_.rst_n = true;
  drive_cores();
  memory_.drive(&in_.axi, cycle_);
  walker_.drive(&in_.walk, cycle_);
  apb_.drive(&in_.apb);

  dut_->apply(in_);
  dut_->eval();
  dut_->sample(&out_);
  observe_ports();
  first_after_reset_ = false;

  inner_edge() = Inner{};
  dut_->clock();
  observe_edge(inner_edge());
  ++cycle_;
}

void Bench::drive_cores() {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    tb::Core& core = core_[ctx];
    bool automatic = false;
    in_.trap_ack[ctx] = tb::core_ack(core, cycle_, out_.trap_valid[ctx], &manual_ack_[ctx], rng_, &automatic);
    in_.op[ctx] = tb::mix_hash(cycle_, ctx) & ((uint64_t{1} << tb::kOpBits) - 1);
    in_.base[ctx] = tb::mix_hash(cycle_, ctx, 1) & jv::lsu::kVaMask;
    in_.stride[ctx] = static_cast<uint32_t>(tb::mix_hash(cycle_, ctx, 2));
    const bool afull = out_.afull[ctx];
    const bool broke = afull && core.afull_writes >= 3;
    if (first_after_reset_ && afull) fail("issue_afull high in the first cycle after reset");
    if (!extra_[ctx].empty() && extra_[ctx].front().after_previous &&
        (!program_[ctx].empty() || out_.trap_valid[ctx] || core.trap_rise >= 0))
      continue;
    tb::ScriptOp script;
    if (!tb::core_write(core, cycle_, afull, out_.trap_valid[ctx], load_pos_[ctx].size(), rng_, &script)) continue;
    if (first_after_reset_) ++stats_.first_cycle_writes;
    ClusterOp op = extra_[ctx].front();
    extra_[ctx].pop_front();
    op.script = script;
    Written write{ctx, op, out_.trap_valid[ctx], broke, cycle_};
    in_.wr_en[ctx] = true;
    in_.op[ctx] = tb::encode_op(script.op);
    if (in_.op[ctx] != jv::op_encode(script.op)) fail("op word encodings of the core model and the model differ");
    in_.base[ctx] = script.base & jv::lsu::kVaMask;
    in_.stride[ctx] = script.stride;
    written_.push_back(write);
  }
}

void Bench::observe_ports() {
  if (first_after_reset_) {
    if (!out_.axi.rready || !out_.axi.bready) fail("RREADY or BREADY low in the first cycle after reset");
    if (apb_probe_ && !out_.apb.pready) fail("APB access not completed in the first cycle after reset");
  }
  if (!out_.axi.rready) fail("RREADY low");
  if (!out_.axi.bready) fail("BREADY low");

  if (apb_.observe(out_.apb) && apb_probe_) {
    apb_probe_ = false;
    ++stats_.apb_first_cycle;
    if (apb_.rdata != JV_LSU_ID_RESET || apb_.slverr) note("LSU_ID read after reset gave %#x", apb_.rdata);
  }

  memory_.observe(in_.axi, out_.axi, cycle_);
  walker_.observe(in_.walk, out_.walk, cycle_);

  // squashed loads may still read for a short while
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    auto& open = reads_open_[ctx];
    open.erase(std::remove_if(open.begin(), open.end(),
                              [this](const EntryPtr& e) {
                                return e->squashed && e->squashed_at + kSquashedReadWindow < cycle_;
                              }),
               open.end());
  }
}

// the ports between the blocks

void Bench::observe_edge(const Inner& edge) {
  if (!edge.top_seen || !edge.lsu_seen) {
    fail("the monitors of jv_top and jv_lsu did not report this cycle");
    return;
  }

  if (edge.load) {
    const int ctx = edge.load_ctx;
    if (load_pos_[ctx].empty()) {
      note("load beat of ctx %d with no load owed", ctx);
    } else {
      EntryPtr e = load_pos_[ctx].front();
      const int index = e->beats;
      if (edge.load_last != (index == 1)) note("ctx %d load beat %d TLAST %d", ctx, index, edge.load_last);
      if (e->written >= cycle_) note("ctx %d load beat in its op's write cycle", ctx);
      e->beat[index] = edge.load_data;
      e->user |= (edge.load_user & 0xFFFFu) << (16 * index);
      load_beat_cycles[ctx].push_back(cycle_);
      if (e->fate != Fate::kTaken) {
        bool zero = edge.load_user == 0;
        for (uint32_t word : edge.load_data.word) zero &= word == 0;
        if (!zero) note("ctx %d beat of a load not taken carries data or a fault", ctx);
      }
      if (++e->beats == 2) {
        load_pos_[ctx].pop_front();
        ++load_ops_[ctx];
        if (e->fate == Fate::kTaken && !e->squashed) {
          const uint32_t want = e->plan.first_fault < 0 ? 0 : e->plan.fault_slots;
          if (e->user != want)
            note("ctx %d load at %#llx: fault mask %#x, model %#x (lowest faulting slot %d)", ctx,
                 (unsigned long long)e->op.mem.base, e->user, want, e->plan.fault_slot);
        }
      }
    }
  }

  if (edge.check) {
    const int ctx = edge.check_ctx;
    if (check_pos_[ctx].empty()) {
      note("store check of ctx %d with no store owed", ctx);
    } else {
      EntryPtr e = check_pos_[ctx].front();
      check_pos_[ctx].pop_front();
      const uint32_t want = e->fate != Fate::kTaken || e->plan.first_fault < 0 ? 0 : e->plan.fault_slots;
      if (e->fate == Fate::kTaken && !e->squashed && want == 0) {
        e->check_clean = true;
        stats_.peak_pending_stores = std::max(stats_.peak_pending_stores, ++pending_stores_[ctx]);
      }
      if ((e->fate != Fate::kTaken || !e->squashed) && edge.check_mask != want)
        note("ctx %d store check at %#llx: mask %#x, model %#x", ctx, (unsigned long long)e->op.mem.base, edge.check_mask,
             want);
    }
  }

  if (edge.store) last_store_beat_ = cycle_;

  if (edge.index) {
    const int ctx = edge.index_ctx;
    if (index_pos_[ctx].empty()) {
      note("index beat of ctx %d with no indexed op owed", ctx);
    } else {
      EntryPtr e = index_pos_[ctx].front();
      const int need = (index_beat_[ctx] == 0 ? edge.index_void : e->index_void) ? 1 : (e->op.mem.word ? 2 : 4);
      if (index_beat_[ctx] == 0) {
        e->index_void = edge.index_void;
        const bool must_void = e->fate != Fate::kTaken;
        const bool may_void = must_void || e->squashed;
        if (must_void && !edge.index_void) note("ctx %d index packet of a dead op is not void", ctx);
        if (!may_void && edge.index_void) note("ctx %d void index packet for a live op", ctx);
        if (index_credit_[ctx] < need) note("ctx %d index packet of %d beats started on %d credits", ctx, need, index_credit_[ctx]);
        if (edge.index_void) ++stats_.void_packets;
      }
      --index_credit_[ctx];
      ++index_beat_[ctx];
      const bool last = index_beat_[ctx] == need;
      if (edge.index_last != last) note("ctx %d index beat %d of %d TLAST %d", ctx, index_beat_[ctx], need, edge.index_last);
      if (last) {
        index_pos_[ctx].pop_front();
        index_beat_[ctx] = 0;
        ++stats_.index_packets;
      }
    }
  }

  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (((edge.credit >> ctx) & 1) && ++index_credit_[ctx] > kIndexCredit)
      note("ctx %d index credit above %d", ctx, kIndexCredit);
  }

  for (const Written& write : written_) record_write(write, edge);
  written_.clear();
}

void Bench::record_write(const Written& write, const Inner& edge) {
  const int ctx = write.ctx;
  const jv::Op& op = write.op.script.op;
  const bool memory = is_memory(op.opcode);
  const bool top_wr = (edge.wr_en >> ctx) & 1;
  const bool lsu_wr = (edge.req_wr_en >> ctx) & 1;
  const unsigned mark = (edge.mark >> (2 * ctx)) & 3;

  // a memory op that meets a full request queue reaches neither block; req_wr_en still shows the
  // core's write, which jv_lsu drops and counts as a request overflow
  if (memory && ((edge.req_full >> ctx) & 1)) {
    if (!write.broke) note("ctx %d request queue full although the core kept the issue contract", ctx);
    if (top_wr) note("ctx %d op that met a full request queue reached jv_top", ctx);
    if (!lsu_wr) note("ctx %d core write that met a full request queue not shown to jv_lsu on req_wr_en", ctx);
    lsu_error_[ctx] |= JV_LSU_ERROR_OVERFLOW;
    ++stats_.lost_ops;
    return;
  }
  if (!top_wr) note("ctx %d op written on the issue port did not reach jv_top", ctx);
  if (memory != lsu_wr) note("ctx %d op %u reached jv_lsu %d", ctx, op.opcode, lsu_wr);

  Fate fate = write.discard ? Fate::kDiscarded : tb::op_illegal(op) ? Fate::kIllegal : Fate::kTaken;
  if (mark == 1 && write.broke) {
    fate = Fate::kDropped;
    top_error_[ctx] |= kTopErrorOverflow;
  } else if (mark != static_cast<unsigned>(fate)) {
    note("ctx %d issue_mark %u for op %u, expected %d", ctx, mark, op.opcode, static_cast<int>(fate));
  }

  auto e = std::make_shared<Entry>();
  e->op = write.op;
  e->memory = memory;
  e->fate = fate;
  e->written = write.cycle;
  if (fate != Fate::kTaken) ++stats_.dead_ops;
  if (memory) {
    e->serial = lsu_.request(ctx, e->op.mem, fate);
    e->plan = lsu_.find(e->serial)->plan;
    if (e->op.mem.kind == Kind::kLoad) {
      load_pos_[ctx].push_back(e);
      if (fate == Fate::kTaken) {
        e->read_made.assign(e->plan.accesses.size(), false);
        reads_open_[ctx].push_back(e);
      }
    } else {
      check_pos_[ctx].push_back(e);
    }
    if (e->op.mem.mode == Mode::kIndexed) index_pos_[ctx].push_back(e);
  }
  if (fate == Fate::kTaken || fate == Fate::kIllegal) program_[ctx].push_back(e);
}

// retire and trap against the model

jv::Outcome Bench::step_model(int ctx, const Entry& entry, bool* load_known) {
  const jv::Op& op = entry.op.script.op;
  *load_known = false;
  if (entry.memory && entry.fate == Fate::kTaken && entry.op.mem.kind == Kind::kLoad) {
    uint8_t bytes[kRegBytes];
    uint32_t known = 0;
    lsu_.load_value(entry.serial, bytes, &known);
    jv::Beat beats[2]{};
    for (int b = 0; b < 2; ++b) {
      for (int byte = 0; byte < kBlockBytes; ++byte)
        beats[b].word[byte / 4] |= uint32_t{bytes[kBlockBytes * b + byte]} << (8 * (byte % 4));
      beats[b].fault = static_cast<uint16_t>(entry.plan.first_fault < 0 ? 0 : entry.plan.fault_slots >> (16 * b));
      beats[b].last = b == 1;
    }
    // words holding bytes that a store of an unknown register wrote stay unknown
    uint16_t words_known = 0xFFFF;
    const int size = jv::lsu::element_bytes(entry.op.mem);
    for (int byte = 0; byte < kRegBytes; ++byte) {
      if (((known >> (byte / 2)) & 1) == 0) continue;
      const uint64_t pa = (entry.plan.elements[byte / size].pa + byte % size) & jv::lsu::kPaMask;
      if (unknown_bytes_.count(pa)) words_known &= static_cast<uint16_t>(~(1u << (byte / 4)));
    }
    *load_known = true;
    vector_.accept(ctx, op, kRmCsr, kTrapEnable, beats, 0, words_known);
  } else if (entry.memory && entry.fate == Fate::kTaken) {
    vector_.accept(ctx, op, kRmCsr, kTrapEnable, nullptr, entry.plan.first_fault < 0 ? 0 : entry.plan.fault_slots);
  } else {
    vector_.accept(ctx, op, kRmCsr, kTrapEnable);
  }

  // the indices the script gave must be the index register's contents
  if (entry.memory && entry.op.mem.mode == Mode::kIndexed && entry.fate == Fate::kTaken) {
    const int count = entry.op.mem.word ? 16 : 32;
    for (int i = 0; i < count; ++i) {
      const jv::Reg& reg = vector_.reg(ctx, static_cast<int>(op.vb) + i / kRegWords);
      if (((reg.known >> (i % kRegWords)) & 1) == 0 || reg.word[i % kRegWords] != entry.op.mem.index[i]) {
        note("ctx %d indexed op tag %u: index %d of the script is not in register v%u", ctx, op.tag, i,
             op.vb + i / kRegWords);
        break;
      }
    }
  }
  return vector_.step(ctx);
}

void Bench::retire(int ctx) {
  retire_cycles[ctx].push_back(cycle_);
  ++stats_.retires;
  if (program_[ctx].empty()) {
    note("ctx %d retire of tag %02x with no op owed", ctx, out_.retire_tag[ctx]);
    return;
  }
  EntryPtr e = program_[ctx].front();
  program_[ctx].pop_front();
  bool load_known = false;
  const jv::Outcome outcome = step_model(ctx, *e, &load_known);
  if (outcome.trap) {
    note("ctx %d retired tag %02x, model traps with cause %u element %u", ctx, out_.retire_tag[ctx], outcome.cause,
         outcome.element);
    program_[ctx].clear();
    lsu_.trap(ctx);
    return;
  }
  if (out_.retire_tag[ctx] != outcome.tag) note("ctx %d retire tag %02x, model %02x", ctx, out_.retire_tag[ctx], outcome.tag);
  if (outcome.flags_known && out_.retire_flags[ctx] != outcome.flags)
    note("ctx %d retire flags %#x, model %#x", ctx, out_.retire_flags[ctx], outcome.flags);
  if (!e->memory) return;

  if (e->op.mem.kind == Kind::kLoad) {
    if (e->beats < 2) note("ctx %d load tag %02x retired with %d of its beats", ctx, outcome.tag, e->beats);
    std::string what;
    ++stats_.loads_checked;
    if (!jv::env::compare_load(lsu_, e->serial, e->beat, &what,
                               [this](uint64_t pa) { return unknown_bytes_.count(pa) != 0; }))
      note("ctx %d load at %#llx (mode %d): %s", ctx, (unsigned long long)e->op.mem.base,
           static_cast<int>(e->op.mem.mode), what.c_str());
    for (size_t k = 0; k < e->plan.accesses.size(); ++k) {
      if (!e->read_made[k] && !e->plan.accesses[k].optional) {
        note("ctx %d load at %#llx retired without its read of %#llx", ctx, (unsigned long long)e->op.mem.base,
             (unsigned long long)e->plan.accesses[k].block(0));
        break;
      }
    }
    auto& open = reads_open_[ctx];
    open.erase(std::remove(open.begin(), open.end(), e), open.end());
    lsu_.retire(ctx);
    return;
  }

  // the stored register, as the model holds it, is the store's data
  uint8_t data[kRegBytes];
  for (int byte = 0; byte < kRegBytes; ++byte) data[byte] = reg_byte(outcome.store_beats, byte);
  lsu_.set_store_data(e->serial, data);
  lsu_.retire(ctx);
  ++stats_.stores_retired;
  const std::vector<jv::lsu::Access>& writes = lsu_.last_writes();

  // bytes from register words the model does not know cannot be compared
  const int bytes = jv::lsu::element_bytes(e->op.mem);
  std::vector<std::vector<uint32_t>> skip;
  for (const jv::lsu::Access& access : writes) {
    skip.emplace_back(jv::lsu::kMaxBurst, 0u);
    const uint64_t page = access.pa & ~(kPageBytes - 1);
    for (int element = access.first_element; element < access.last_element; ++element) {
      const uint64_t pa = page | (e->plan.elements[element].va & (kPageBytes - 1));
      for (int b = 0; b < bytes; ++b) {
        const int byte = bytes * element + b;
        if ((outcome.store_known >> (byte / 4)) & 1) {
          unknown_bytes_.erase(pa + b);
        } else {
          unknown_bytes_.insert(pa + b);
          const uint64_t offset = pa + b - access.block(0);
          skip.back()[offset / kBlockBytes] |= 1u << (offset % kBlockBytes);
        }
      }
    }
  }
  writes_.expect(ctx, writes, outcome.tag, skip);
  if (!lsu_.last_lookup_failures().empty()) writes_.lookup_failure(ctx, outcome.tag, lsu_.last_lookup_failures().front());
}

void Bench::trap(int ctx) {
  trap_cycles[ctx].push_back(cycle_);
  ++stats_.traps;
  ++trap_count_[ctx];
  if (index_beat_[ctx] > 0) ++stats_.squashed_mid_packet;
  if (program_[ctx].empty()) {
    note("ctx %d trap of tag %02x with no op owed", ctx, out_.trap_tag[ctx]);
  } else {
    EntryPtr e = program_[ctx].front();
    bool load_known = false;
    const jv::Outcome outcome = step_model(ctx, *e, &load_known);
    if (!outcome.trap) {
      note("ctx %d trap of tag %02x cause %u element %u, model retires tag %02x", ctx, out_.trap_tag[ctx],
           out_.trap_cause[ctx], out_.trap_element[ctx], outcome.tag);
    } else if (out_.trap_tag[ctx] != outcome.tag || out_.trap_cause[ctx] != outcome.cause ||
               out_.trap_element[ctx] != outcome.element || out_.trap_flags[ctx] != outcome.flags) {
      note("ctx %d trap tag %02x cause %u element %u flags %#x, model tag %02x cause %u element %u flags %#x", ctx,
           out_.trap_tag[ctx], out_.trap_cause[ctx], out_.trap_element[ctx], out_.trap_flags[ctx], outcome.tag,
           outcome.cause, outcome.element, outcome.flags);
    }
    if (outcome.trap && outcome.cause == jv::CAUSE_MEMFAULT) ++stats_.memory_traps;
    if (outcome.trap && outcome.cause == jv::CAUSE_ILLEGAL) ++stats_.illegal_traps;
  }
  for (auto& e : program_[ctx]) {
    e->squashed = true;
    e->squashed_at = cycle_;
    if (e->check_clean) --pending_stores_[ctx];
  }
  program_[ctx].clear();
  lsu_.trap(ctx);
}

// AXI4 transfers against the model

void Bench::observe_read(int ctx, uint64_t block, int beats) {
  // a dead load picks no new access, so a read that a live load owes is that load's
  for (int pass = 0; pass < 2; ++pass) {
    for (auto& e : reads_open_[ctx]) {
      if (e->squashed != (pass == 1)) continue;
      for (size_t k = 0; k < e->plan.accesses.size(); ++k) {
        const jv::lsu::Access& access = e->plan.accesses[k];
        if (!e->read_made[k] && access.block(0) == block && access.beats == beats) {
          e->read_made[k] = true;
          return;
        }
      }
    }
  }
  note("ctx %d read %#llx len %d matches no read owed by a live load of the context", ctx, (unsigned long long)block,
       beats - 1);
}

// running and draining

bool Bench::idle() const {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (!program_[ctx].empty() || !load_pos_[ctx].empty() || !check_pos_[ctx].empty() || !index_pos_[ctx].empty() ||
        writes_.owed(ctx) || !core_[ctx].script.empty() || out_.trap_valid[ctx])
      return false;
  }
  return written_.empty() && memory_.idle() && walker_.idle() && apb_.idle();
}


void Bench::run() {
  reset(4 + rng_.below(4));
  while (cycle_ < cfg_.max_cycles && !idle()) {
    if (reset_now && reset_now(*this)) {
      clear_scripts();
      reset(1 + rng_.below(4));
      if (after_reset) after_reset(*this);
    } else {
      step();
    }
  }
}

void Bench::clear_scripts() {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    core_[ctx].script.clear();
    extra_[ctx].clear();
  }
}

void Bench::lsu_error_w1c(int ctx, uint32_t bits) {
  apb_write(kLsuWindow + JV_LSU_CTX_BASE + JV_LSU_CTX_STRIDE * ctx + JV_LSU_REG_ERROR, bits);
  lsu_error_[ctx] &= ~bits;
  expect_lsu_error[ctx] &= ~bits;
  writes_.clear_errors(ctx, bits);
}

void Bench::final_checks() {
  if (!idle()) {
    fail("traffic did not drain");
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      note("ctx %d: script %zu, program %zu, beats owed %zu, checks owed %zu, packets owed %zu, writes owed %zu, trap %d",
           ctx, core_[ctx].script.size(), program_[ctx].size(), load_pos_[ctx].size(), check_pos_[ctx].size(),
           index_pos_[ctx].size(), writes_.owed_count(ctx), out_.trap_valid[ctx]);
    }
    return;
  }
  for (int n = 0; n < 8; ++n) step();
  if (!idle()) fail("activity after the drain");

  // memory image against the model
  memory_.compare(lsu_.memory(), [this](uint64_t pa) { return unknown_bytes_.count(pa) != 0; }, &stats_.bytes_compared);
  if (!cfg_.check_registers) return;

  // vector-unit registers
  const uint32_t status = apb_read(JV_REG_STATUS);
  if (status != JV_STATUS_IDLE_MASK) note("STATUS %#x after the drain, every context idle expected", status);
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    const uint32_t error = apb_read(JV_CTX_REG(ctx, JV_REG_ERROR));
    if (error != (top_error_[ctx] | expect_top_error[ctx])) note("ctx %d ERROR %#x, expected %#x", ctx, error, top_error_[ctx] | expect_top_error[ctx]);
    const uint32_t traps = apb_read(JV_CTX_REG(ctx, JV_REG_TRAP_COUNT));
    if (traps != trap_count_[ctx]) note("ctx %d TRAP_COUNT %u, %u traps seen", ctx, traps, trap_count_[ctx]);
    const uint32_t flags = apb_read(JV_CTX_REG(ctx, JV_REG_FLAGS));
    if (flags != vector_.accrued_flags(ctx)) note("ctx %d FLAGS %#x, model %#x", ctx, flags, vector_.accrued_flags(ctx));
  }

  // load-store registers
  const uint32_t lsu_status = apb_read(kLsuWindow + JV_LSU_REG_STATUS);
  if ((lsu_status & JV_LSU_STATUS_IDLE_MASK) != JV_LSU_STATUS_IDLE_MASK)
    note("LSU_STATUS %#x after the drain, every context idle expected", lsu_status);
  const uint32_t enable = apb_read(kLsuWindow + JV_LSU_REG_IRQ_ENABLE) & JV_LSU_IRQ_ENABLE_MASK;
  bool irq = false;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    const uint32_t expected = lsu_error_[ctx] | writes_.error_bits[ctx] | expect_lsu_error[ctx];
    const uint32_t error = apb_read(kLsuWindow + JV_LSU_CTX_BASE + JV_LSU_CTX_STRIDE * ctx + JV_LSU_REG_ERROR);
    if (error != expected) note("ctx %d LSU ERROR %#x, expected %#x", ctx, error, expected);
    irq |= error != 0 && ((enable >> ctx) & 1);
    const auto reg = [&](uint32_t offset) {
      return apb_read(kLsuWindow + JV_LSU_CTX_BASE + JV_LSU_CTX_STRIDE * ctx + offset);
    };
    const bool error_expected = (expect_lsu_error[ctx] & (JV_LSU_ERROR_WRITE | JV_LSU_ERROR_WRITE_LOOKUP)) != 0;
    writes_.check_registers(ctx, reg, error_expected,
                            {load_ops_[ctx], memory_.read_beats[ctx], memory_.write_beats[ctx], tlb_misses_[ctx]});
  }
  step();
  if (out_.irq != irq) note("irq %d with the error bits read, expected %d", out_.irq, irq);
  if (irq != irq_expected_at_end) note("the test expected irq %d at the end", irq_expected_at_end);
  bool slverr = false;
  uint32_t value = apb_read(0x008, &slverr);
  if (!slverr || value != 0) note("read of unmapped 0x008: PSLVERR %d, data %#x", slverr, value);
  value = apb_read(kLsuWindow + 0x018, &slverr);
  if (!slverr || value != 0) note("read of unmapped 0x1018: PSLVERR %d, data %#x", slverr, value);
}

// APB

void Bench::apb_start(bool write, uint32_t addr, uint32_t data) { apb_.start(write, addr, data); }


}  // namespace cltb
