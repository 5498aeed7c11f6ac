#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjv_issue_tb.h"
#include "jv_regs.h"
#include "verilated.h"

namespace {

constexpr int kCtx = JV_CTX_N;
constexpr int kDepth = 8;
constexpr int kAfullCount = 5;
constexpr int kContractWrites = 3;
constexpr int kOpW = 52;
constexpr int kUopW = 59;
constexpr int kCounters = 7;

// opcodes of the op word
enum Opcode : unsigned { FMAW_VV = 0, FMAW_VF, FMA_VV, CVT_N, CVT_W, MOV, LD, ST, LDS_H, LDS_W, STS_H, STS_W,
                         LDX_H, LDX_W, STX_H, STX_W };

// opcodes 8 to 15 are built from their bits: bit 2 indexed, bit 1 store, bit 0 32-bit elements
bool mem_ext(unsigned opc) { return opc >= LDS_H && opc <= STX_W; }
bool is_load(unsigned opc) { return opc == LD || (mem_ext(opc) && !(opc & 2)); }
bool is_store(unsigned opc) { return opc == ST || (mem_ext(opc) && (opc & 2)); }
bool is_indexed(unsigned opc) { return mem_ext(opc) && (opc & 4); }

struct Op {
  unsigned opc = MOV, rm = JV_RM_RNE, vd = 0, va = 0, vb = 0, vc = 0, scalar = 0, tag = 0;
  uint64_t word() const {
    return uint64_t(opc & 31) | uint64_t(rm & 7) << 5 | uint64_t(vd & 31) << 8 |
           uint64_t(va & 31) << 13 | uint64_t(vb & 31) << 18 | uint64_t(vc & 31) << 23 |
           uint64_t(scalar & 0xffff) << 28 | uint64_t(tag & 0xff) << 44;
  }
};

struct Uop {
  unsigned opc, illegal, rm, trap_en, vd, va, vb, vc, scalar, tag, ldseq, indexed, pair;
  uint64_t word() const {
    return uint64_t(opc) | uint64_t(illegal) << 3 | uint64_t(rm) << 4 | uint64_t(trap_en) << 7 |
           uint64_t(vd) << 8 | uint64_t(va) << 13 | uint64_t(vb) << 18 | uint64_t(vc) << 23 |
           uint64_t(scalar) << 28 | uint64_t(tag) << 44 | uint64_t(ldseq) << 52 | uint64_t(indexed) << 57 |
           uint64_t(pair) << 58;
  }
};

unsigned bit(unsigned v, int i) { return (v >> i) & 1u; }

// one cycle of stimulus
struct In {
  bool rst_n = true;
  unsigned wr_en = 0;
  Op op[kCtx];
  unsigned pop = 0;
  unsigned trap_ack = 0;
  unsigned retire_valid = 0;
  unsigned retire_flags[kCtx] = {};
  unsigned ev_fma_slot = 0, ev_cvt_group = 0, ev_fma_lost = 0, err_ldproto = 0;
  unsigned rob_empty = 0xf;
  // filled by the bench
  unsigned flush = 0, trap_valid = 0;
  unsigned trap_cause[kCtx] = {}, trap_tag[kCtx] = {}, trap_element[kCtx] = {},
           trap_flags[kCtx] = {};
  bool psel = false, penable = false, pwrite = false;
  unsigned paddr = 0, pwdata = 0, pstrb = 0, pprot = 0;
};

// reference model written from the interface specification
struct Model {
  std::deque<Uop> queue[kCtx];
  bool hold[kCtx];
  unsigned ldseq[kCtx];
  unsigned weight[kCtx], trap_en[kCtx], rm[kCtx], flags[kCtx], error[kCtx], turn_limit[kCtx];
  unsigned info_cause[kCtx], info_tag[kCtx], info_element[kCtx], info_flags[kCtx];
  uint32_t counter[kCtx][kCounters];

  Model() { reset(); }

  void reset() {
    for (int c = 0; c < kCtx; ++c) {
      queue[c].clear();
      hold[c] = false;
      ldseq[c] = 0;
      weight[c] = 1;
      trap_en[c] = 0;
      rm[c] = JV_RM_RNE;
      flags[c] = error[c] = 0;
      turn_limit[c] = JV_TURN_LIMIT_RESET;
      info_cause[c] = info_tag[c] = info_element[c] = info_flags[c] = 0;
      for (int k = 0; k < kCounters; ++k) counter[c][k] = 0;
    }
  }

  bool trapped(const In& in, int c) const {
    return bit(in.flush, c) || bit(in.trap_valid, c) || hold[c];
  }
  bool afull(const In& in, int c) const {
    return !in.rst_n || queue[c].size() >= kAfullCount || trapped(in, c);
  }
  bool write(const In& in, int c) const { return in.rst_n && bit(in.wr_en, c); }
  bool discard(const In& in, int c) const { return write(in, c) && trapped(in, c); }
  bool drop(const In& in, int c) const {
    return write(in, c) && !trapped(in, c) && queue[c].size() == kDepth;
  }
  bool accept(const In& in, int c) const {
    return write(in, c) && !trapped(in, c) && queue[c].size() < kDepth;
  }
  bool ld_note(const In& in, int c) const { return write(in, c) && is_load(in.op[c].opc); }
  bool st_note(const In& in, int c) const { return write(in, c) && is_store(in.op[c].opc); }
  bool ix_note(const In& in, int c) const { return write(in, c) && is_indexed(in.op[c].opc); }
  unsigned mark(const In& in, int c) const {
    if (discard(in, c)) return 2;
    if (drop(in, c)) return 1;
    return decode(in, c).illegal ? 3 : 0;
  }

  Uop decode(const In& in, int c) const {
    const Op& op = in.op[c];
    bool fmaw = op.opc == FMAW_VV || op.opc == FMAW_VF;
    bool pair = is_indexed(op.opc) && !(op.opc & 1);
    bool pair_odd = (fmaw && ((op.vd | op.vc) & 1)) || (op.opc == CVT_N && (op.va & 1)) ||
                    (op.opc == CVT_W && (op.vd & 1)) || (pair && (op.vb & 1));
    bool illegal = op.opc >= 16 || op.rm == 5 || op.rm == 6 || pair_odd;
    Uop u;
    u.opc = !mem_ext(op.opc) ? op.opc & 7 : is_store(op.opc) ? unsigned(ST) : unsigned(LD);
    u.indexed = is_indexed(op.opc);
    u.pair = pair;
    u.illegal = illegal;
    u.rm = op.rm == JV_RM_DYN ? rm[c] : op.rm;
    u.trap_en = trap_en[c];
    u.vd = op.vd;
    u.va = op.va;
    u.vb = op.vb;
    u.vc = op.vc;
    u.scalar = op.scalar;
    u.tag = op.tag;
    u.ldseq = ldseq[c];
    return u;
  }

  // register read: mapped flag and value
  bool read(const In& in, unsigned addr, uint32_t& value) const {
    value = 0;
    if (addr == JV_REG_ID) {
      value = JV_ID_VALUE;
      return true;
    }
    if (addr == JV_REG_STATUS) {
      for (int c = 0; c < kCtx; ++c) {
        bool idle = bit(in.rob_empty, c) && queue[c].empty() && !bit(in.trap_valid, c);
        value |= bit(in.trap_valid, c) << (JV_STATUS_TRAP_SHIFT + c);
        value |= unsigned(idle) << (JV_STATUS_IDLE_SHIFT + c);
      }
      return true;
    }
    if (addr < JV_CTX_BLOCK(0) || addr >= JV_CTX_BLOCK(kCtx)) return false;
    unsigned c = (addr - JV_CTX_BASE) / JV_CTX_STRIDE;
    unsigned offset = (addr - JV_CTX_BASE) % JV_CTX_STRIDE;
    if (offset % 4 || offset > JV_CTX_REG_LAST) return false;
    switch (offset) {
      case JV_REG_CTRL:
        value = weight[c] << JV_CTRL_WEIGHT_SHIFT | trap_en[c] << JV_CTRL_TRAP_EN_SHIFT |
                rm[c] << JV_CTRL_RM_SHIFT;
        break;
      case JV_REG_FLAGS:
        value = flags[c];
        break;
      case JV_REG_ERROR:
        value = error[c];
        break;
      case JV_REG_TURN_LIMIT:
        value = turn_limit[c];
        break;
      case JV_REG_TRAP_INFO: {
        bool pending = bit(in.trap_valid, c);
        unsigned cause = pending ? in.trap_cause[c] : info_cause[c];
        unsigned tag = pending ? in.trap_tag[c] : info_tag[c];
        unsigned element = pending ? in.trap_element[c] : info_element[c];
        unsigned fl = pending ? in.trap_flags[c] : info_flags[c];
        value = cause << JV_TRAP_INFO_CAUSE_SHIFT | tag << JV_TRAP_INFO_TAG_SHIFT |
                element << JV_TRAP_INFO_ELEMENT_SHIFT | fl << JV_TRAP_INFO_FLAGS_SHIFT |
                unsigned(pending) << JV_TRAP_INFO_PENDING_SHIFT;
        break;
      }
      default:
        value = counter[c][(offset - JV_REG_TRAP_COUNT) / 4];
        break;
    }
    return true;
  }

  void step(const In& in) {
    if (!in.rst_n) {
      reset();
      return;
    }
    bool access = in.psel && in.penable;
    uint32_t unused;
    bool mapped = read(in, in.paddr, unused);
    bool apb_write = access && in.pwrite && mapped;
    unsigned byte_mask = 0;
    for (int b = 0; b < 4; ++b)
      if (bit(in.pstrb, b)) byte_mask |= 0xffu << (8 * b);
    unsigned ones = in.pwdata & byte_mask;

    for (int c = 0; c < kCtx; ++c) {
      // issue
      bool acc = accept(in, c);
      bool disc = discard(in, c);
      bool dropped = drop(in, c);
      bool high = afull(in, c);
      Uop u = decode(in, c);
      if (bit(in.flush, c)) {
        queue[c].clear();
      } else {
        if (bit(in.pop, c) && !queue[c].empty()) queue[c].pop_front();
        if (acc) queue[c].push_back(u);
      }
      hold[c] = (hold[c] || bit(in.flush, c)) && !(bit(in.trap_valid, c) && bit(in.trap_ack, c));
      if (ld_note(in, c)) ldseq[c] = (ldseq[c] + 1) % 32;

      // registers
      unsigned block = JV_CTX_BLOCK(c);
      if (apb_write && in.paddr == block + JV_REG_CTRL) {
        if (bit(in.pstrb, 0)) {
          unsigned w = (in.pwdata & JV_CTRL_WEIGHT_MASK) >> JV_CTRL_WEIGHT_SHIFT;
          weight[c] = w ? w : 1;
        }
        if (bit(in.pstrb, 1)) trap_en[c] = (in.pwdata & JV_CTRL_TRAP_EN_MASK) ? 1 : 0;
        if (bit(in.pstrb, 2)) {
          unsigned r = (in.pwdata & JV_CTRL_RM_MASK) >> JV_CTRL_RM_SHIFT;
          if (r <= JV_RM_RMM) rm[c] = r;
        }
      }
      if (apb_write && in.paddr == block + JV_REG_TURN_LIMIT) {
        unsigned mask = byte_mask & JV_TURN_LIMIT_MASK;
        turn_limit[c] = (turn_limit[c] & ~mask) | (in.pwdata & mask);
      }
      unsigned flags_clear = (apb_write && in.paddr == block + JV_REG_FLAGS) ? ones : 0;
      unsigned error_clear = (apb_write && in.paddr == block + JV_REG_ERROR) ? ones : 0;
      flags[c] = ((flags[c] & ~flags_clear) |
                  (bit(in.retire_valid, c) ? in.retire_flags[c] : 0)) & JV_FLAGS_MASK;
      error[c] = (error[c] & ~error_clear) | (dropped ? JV_ERROR_OVERFLOW : 0) |
                 (bit(in.err_ldproto, c) ? JV_ERROR_LDPROTO : 0);
      error[c] &= JV_ERROR_MASK;
      if (bit(in.flush, c)) {
        info_cause[c] = in.trap_cause[c];
        info_tag[c] = in.trap_tag[c];
        info_element[c] = in.trap_element[c];
        info_flags[c] = in.trap_flags[c];
      }
      bool events[kCounters] = {bool(bit(in.flush, c)), acc,  disc,
                                bool(bit(in.ev_fma_slot, c)), bool(bit(in.ev_cvt_group, c)),
                                high,                         bool(bit(in.ev_fma_lost, c))};
      for (int k = 0; k < kCounters; ++k) counter[c][k] += events[k];
    }
  }
};

struct ApbTransfer {
  bool write;
  unsigned addr, data, strb;
};

struct ApbResult {
  unsigned addr;
  bool write;
  uint32_t data;
  bool error;
};

enum TrapState { kNone, kArmed, kPending };

struct TrapRecord {
  unsigned cause = 0, tag = 0, element = 0, flags = 0;
};

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    uint32_t m = 1u << (b % 32);
    if ((value >> i) & 1)
      words[b / 32] |= m;
    else
      words[b / 32] &= ~m;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v |= uint64_t((words[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

class Bench {
 public:
  VerilatedContext* context;
  std::unique_ptr<Vjv_issue_tb> dut;
  Model model;
  uint64_t cycle_count = 0;
  int mismatches = 0;
  std::deque<ApbTransfer> apb_queue;
  bool apb_access = false;
  std::vector<ApbResult> apb_results;
  TrapState trap_state[kCtx] = {};
  TrapRecord trap_record[kCtx];
  int afull_writes[kCtx] = {};
  // per-cycle outcome seen at the ports
  unsigned last_accept = 0, last_discard = 0, last_overflow = 0, last_afull = 0;
  unsigned last_note_valid = 0, last_note_live = 0, last_note_seq[kCtx] = {};

  explicit Bench(VerilatedContext* ctx) : context(ctx), dut(new Vjv_issue_tb(ctx)) {}

  void mismatch(const char* what, int c, uint64_t got, uint64_t want) {
    if (mismatches < 20)
      std::printf("  cycle %llu ctx %d: %s is 0x%llx, expected 0x%llx\n",
                  (unsigned long long)cycle_count, c, what, (unsigned long long)got,
                  (unsigned long long)want);
    ++mismatches;
  }

  // the model's almost-full for the coming cycle, before the core decides to write
  bool afull(int c) const {
    In probe;
    probe.flush = trap_state[c] == kArmed ? 1u << c : 0;
    probe.trap_valid = trap_state[c] != kNone ? 1u << c : 0;
    return model.afull(probe, c);
  }

  // the most a core keeping the contract may write this cycle
  bool may_write(int c) const { return !afull(c) || afull_writes[c] < kContractWrites; }

  void arm_trap(int c, unsigned cause, unsigned tag, unsigned element, unsigned flags) {
    trap_state[c] = kArmed;
    trap_record[c] = {cause, tag, element, flags};
  }

  void apb_write(unsigned addr, unsigned data, unsigned strb = 0xf) {
    apb_queue.push_back({true, addr, data, strb});
  }
  void apb_read(unsigned addr) { apb_queue.push_back({false, addr, 0, 0}); }

  void drive(const In& in) {
    Vjv_issue_tb& d = *dut;
    d.rst_n = in.rst_n;
    d.issue_wr_en = in.wr_en;
    for (int c = 0; c < kCtx; ++c) put_bits(d.issue_op.data(), c * kOpW, kOpW, in.op[c].word());
    d.iq_pop = in.pop;
    d.trap_valid = in.trap_valid;
    d.flush = in.flush;
    d.trap_ack = in.trap_ack;
    d.retire_valid = in.retire_valid;
    d.rob_empty = in.rob_empty;
    d.ev_fma_slot = in.ev_fma_slot;
    d.ev_cvt_group = in.ev_cvt_group;
    d.ev_fma_lost = in.ev_fma_lost;
    d.err_ldproto = in.err_ldproto;
    unsigned cause = 0, tag = 0, element = 0, tflags = 0, rflags = 0;
    for (int c = 0; c < kCtx; ++c) {
      cause |= in.trap_cause[c] << (2 * c);
      tag |= in.trap_tag[c] << (8 * c);
      element |= in.trap_element[c] << (5 * c);
      tflags |= in.trap_flags[c] << (5 * c);
      rflags |= in.retire_flags[c] << (5 * c);
    }
    d.trap_cause = cause;
    d.trap_tag = tag;
    d.trap_element = element;
    d.trap_flags = tflags;
    d.retire_flags = rflags;
    d.s_apb_psel = in.psel;
    d.s_apb_penable = in.penable;
    d.s_apb_pwrite = in.pwrite;
    d.s_apb_paddr = in.paddr;
    d.s_apb_pwdata = in.pwdata;
    d.s_apb_pstrb = in.pstrb;
    d.s_apb_pprot = in.pprot;
  }

  void compare(const In& in) {
    Vjv_issue_tb& d = *dut;
    for (int c = 0; c < kCtx; ++c) {
      bool valid = in.rst_n && !model.queue[c].empty();
      if (bit(d.issue_afull, c) != model.afull(in, c))
        mismatch("issue_afull", c, bit(d.issue_afull, c), model.afull(in, c));
      if (bit(d.iq_valid, c) != valid) mismatch("iq_valid", c, bit(d.iq_valid, c), valid);
      if (valid) {
        uint64_t got = get_bits(d.iq_uop.data(), c * kUopW, kUopW);
        uint64_t want = model.queue[c].front().word();
        if (got != want) mismatch("iq_uop", c, got, want);
      }
      if (bit(d.ev_accept, c) != model.accept(in, c))
        mismatch("ev_accept", c, bit(d.ev_accept, c), model.accept(in, c));
      if (bit(d.ev_discard, c) != model.discard(in, c))
        mismatch("ev_discard", c, bit(d.ev_discard, c), model.discard(in, c));
      if (bit(d.err_overflow, c) != model.drop(in, c))
        mismatch("err_overflow", c, bit(d.err_overflow, c), model.drop(in, c));
      bool ev_afull = in.rst_n && model.afull(in, c);
      if (bit(d.ev_afull, c) != ev_afull) mismatch("ev_afull", c, bit(d.ev_afull, c), ev_afull);
      bool note = model.ld_note(in, c);
      if (bit(d.ld_note_valid, c) != note)
        mismatch("ld_note_valid", c, bit(d.ld_note_valid, c), note);
      if (note) {
        unsigned seq = (d.ld_note_seq >> (5 * c)) & 31;
        if (seq != model.ldseq[c]) mismatch("ld_note_seq", c, seq, model.ldseq[c]);
        bool live = model.accept(in, c) && !model.decode(in, c).illegal;
        if (bit(d.ld_note_live, c) != live)
          mismatch("ld_note_live", c, bit(d.ld_note_live, c), live);
      }
      bool written = model.write(in, c);
      unsigned mark = (d.issue_mark >> (2 * c)) & 3;
      if (written && mark != model.mark(in, c)) mismatch("issue_mark", c, mark, model.mark(in, c));
      bool live = model.accept(in, c) && !model.decode(in, c).illegal;
      bool st = model.st_note(in, c);
      bool ix = model.ix_note(in, c);
      if (bit(d.st_note_valid, c) != st) mismatch("st_note_valid", c, bit(d.st_note_valid, c), st);
      if (bit(d.st_note_live, c) != (st && live)) mismatch("st_note_live", c, bit(d.st_note_live, c), st && live);
      if (bit(d.ix_note_valid, c) != ix) mismatch("ix_note_valid", c, bit(d.ix_note_valid, c), ix);
      if (bit(d.ix_note_live, c) != (ix && live)) mismatch("ix_note_live", c, bit(d.ix_note_live, c), ix && live);
      if (in.rst_n) {
        unsigned rm = (d.csr_rm >> (3 * c)) & 7;
        unsigned weight = (d.csr_weight >> (4 * c)) & 15;
        if (rm != model.rm[c]) mismatch("csr_rm", c, rm, model.rm[c]);
        if (bit(d.csr_trap_en, c) != model.trap_en[c])
          mismatch("csr_trap_en", c, bit(d.csr_trap_en, c), model.trap_en[c]);
        if (weight != model.weight[c]) mismatch("csr_weight", c, weight, model.weight[c]);
      }
    }
    if (d.s_apb_pready != in.rst_n) mismatch("pready", -1, d.s_apb_pready, in.rst_n);
    bool access = in.rst_n && in.psel && in.penable;
    uint32_t value;
    bool mapped = model.read(in, in.paddr, value);
    bool want_error = access && !mapped;
    if (d.s_apb_pslverr != want_error) mismatch("pslverr", -1, d.s_apb_pslverr, want_error);
    if (access && !in.pwrite && d.s_apb_prdata != value)
      mismatch("prdata", int(in.paddr), d.s_apb_prdata, value);
  }

  void cycle(In in) {
    // rename side of a trap
    for (int c = 0; c < kCtx; ++c) {
      if (trap_state[c] == kArmed) in.flush |= 1u << c;
      if (trap_state[c] != kNone) in.trap_valid |= 1u << c;
      in.trap_cause[c] = trap_record[c].cause;
      in.trap_tag[c] = trap_record[c].tag;
      in.trap_element[c] = trap_record[c].element;
      in.trap_flags[c] = trap_record[c].flags;
    }

    // requester
    if (!apb_queue.empty()) {
      const ApbTransfer& t = apb_queue.front();
      in.psel = true;
      in.penable = apb_access;
      in.pwrite = t.write;
      in.paddr = t.addr;
      in.pwdata = t.data;
      in.pstrb = t.write ? t.strb : 0;
      in.pprot = t.addr & 7;
    }

    drive(in);
    dut->clk = 0;
    dut->eval();
    compare(in);

    Vjv_issue_tb& d = *dut;
    last_accept = d.ev_accept;
    last_discard = d.ev_discard;
    last_overflow = d.err_overflow;
    last_afull = d.issue_afull;
    last_note_valid = d.ld_note_valid;
    last_note_live = d.ld_note_live;
    for (int c = 0; c < kCtx; ++c) last_note_seq[c] = (d.ld_note_seq >> (5 * c)) & 31;

    if (in.psel) {
      if (in.penable && in.rst_n) {
        const ApbTransfer& t = apb_queue.front();
        apb_results.push_back({t.addr, t.write, d.s_apb_prdata, bool(d.s_apb_pslverr)});
        apb_queue.pop_front();
        apb_access = false;
      } else {
        apb_access = true;
      }
    }

    for (int c = 0; c < kCtx; ++c) {
      bool high = model.afull(in, c);
      if (!in.rst_n || !high)
        afull_writes[c] = 0;
      else if (bit(in.wr_en, c))
        ++afull_writes[c];
    }

    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    model.step(in);
    ++cycle_count;

    for (int c = 0; c < kCtx; ++c) {
      if (!in.rst_n)
        trap_state[c] = kNone;
      else if (trap_state[c] != kNone && bit(in.trap_ack, c))
        trap_state[c] = kNone;
      else if (trap_state[c] == kArmed)
        trap_state[c] = kPending;
    }
  }

  void idle(int n) {
    for (int i = 0; i < n; ++i) cycle(In());
  }

  void reset(int n = 3) {
    In in;
    in.rst_n = false;
    for (int i = 0; i < n; ++i) cycle(in);
  }

  // run until the requester is done, return the last result
  ApbResult apb_finish() {
    while (!apb_queue.empty()) cycle(In());
    return apb_results.back();
  }

  uint32_t read(unsigned addr, bool* error = nullptr) {
    apb_read(addr);
    ApbResult r = apb_finish();
    if (error) *error = r.error;
    return r.data;
  }

  bool write(unsigned addr, unsigned data, unsigned strb = 0xf) {
    apb_write(addr, data, strb);
    return !apb_finish().error;
  }

  uint64_t head(int c) const { return get_bits(dut->iq_uop.data(), c * kUopW, kUopW); }
};

// expectation helper for directed checks
struct Check {
  bool ok = true;
  void expect(bool cond, const char* what) {
    if (!cond) {
      std::printf("  check failed: %s\n", what);
      ok = false;
    }
  }
  void equal(uint64_t got, uint64_t want, const char* what) {
    if (got != want) {
      std::printf("  check failed: %s is 0x%llx, expected 0x%llx\n", what,
                  (unsigned long long)got, (unsigned long long)want);
      ok = false;
    }
  }
};

Op mov(unsigned tag) {
  Op op;
  op.opc = MOV;
  op.vd = 1;
  op.va = 2;
  op.tag = tag;
  return op;
}

unsigned uop_field(uint64_t uop, int lsb, int width) {
  return unsigned((uop >> lsb) & ((1ull << width) - 1));
}

const unsigned kCtxRegs[] = {JV_REG_CTRL,         JV_REG_FLAGS,         JV_REG_ERROR,
                             JV_REG_TRAP_INFO,    JV_REG_TRAP_COUNT,    JV_REG_OPS_ACCEPTED,
                             JV_REG_OPS_DISCARDED, JV_REG_FMA_SLOTS,    JV_REG_CVT_GROUPS,
                             JV_REG_AFULL_CYCLES, JV_REG_FMA_LOST,     JV_REG_TURN_LIMIT};

unsigned reset_value(unsigned reg) {
  switch (reg) {
    case JV_REG_CTRL:
      return JV_CTRL_RESET;
    case JV_REG_FLAGS:
      return JV_FLAGS_RESET;
    case JV_REG_ERROR:
      return JV_ERROR_RESET;
    case JV_REG_TRAP_INFO:
      return JV_TRAP_INFO_RESET;
    case JV_REG_TURN_LIMIT:
      return JV_TURN_LIMIT_RESET;
    default:
      return JV_COUNTER_RESET;
  }
}

// every register after reset, and a transfer in the first cycle after reset
bool test_reset_values(Bench& b) {
  Check k;
  b.reset();
  b.apb_read(JV_REG_ID);
  b.reset(2);
  k.expect(!b.apb_queue.empty(), "no transfer completes in reset");
  In first;
  first.wr_en = 1;
  first.op[0] = mov(0x11);
  b.cycle(first);
  k.expect(b.apb_queue.empty(), "access completes in the first cycle after reset");
  k.equal(b.apb_results.back().data, JV_ID_RESET, "ID in the first cycle");
  k.equal(bit(b.last_accept, 0), 1, "issue write accepted in the first cycle after reset");

  b.reset();
  k.equal(b.read(JV_REG_ID), JV_ID_RESET, "ID");
  k.equal(b.read(JV_REG_STATUS), JV_STATUS_RESET, "STATUS");
  for (int c = 0; c < kCtx; ++c) {
    for (unsigned reg : kCtxRegs) {
      bool error = true;
      uint32_t got = b.read(JV_CTX_REG(c, reg), &error);
      k.equal(got, reset_value(reg), "context register reset value");
      k.expect(!error, "context register mapped");
    }
  }
  return k.ok;
}

// CTRL fields, pstrb lanes, read-only and W1C registers
bool test_register_access(Bench& b) {
  Check k;
  b.reset();
  for (int c = 0; c < kCtx; ++c) {
    unsigned ctrl = JV_CTX_REG(c, JV_REG_CTRL);
    unsigned value = (5u + c) << JV_CTRL_WEIGHT_SHIFT | JV_CTRL_TRAP_EN_MASK |
                     JV_RM_RUP << JV_CTRL_RM_SHIFT;
    k.expect(b.write(ctrl, value | 0xfff0fe00u), "CTRL write");
    k.equal(b.read(ctrl), value, "CTRL read back, reserved bits zero");
    b.write(ctrl, 0);
    k.equal(b.read(ctrl), 1u << JV_CTRL_WEIGHT_SHIFT, "weight 0 stored as 1, rm RNE, trap off");
    for (unsigned rm : {5u, 6u, 7u}) {
      b.write(ctrl, JV_RM_RMM << JV_CTRL_RM_SHIFT | 3);
      b.write(ctrl, rm << JV_CTRL_RM_SHIFT | 3);
      k.equal(b.read(ctrl), JV_RM_RMM << JV_CTRL_RM_SHIFT | 3, "reserved rm leaves CTRL");
    }
    // one byte lane at a time
    b.write(ctrl, 1);
    unsigned all = 9u << JV_CTRL_WEIGHT_SHIFT | JV_CTRL_TRAP_EN_MASK |
                   JV_RM_RDN << JV_CTRL_RM_SHIFT;
    b.write(ctrl, all, 0x8);
    k.equal(b.read(ctrl), 1, "pstrb lane 3 changes nothing");
    b.write(ctrl, all, 0x1);
    k.equal(b.read(ctrl), 9, "pstrb lane 0 writes the weight");
    b.write(ctrl, all, 0x2);
    k.equal(b.read(ctrl), 9 | JV_CTRL_TRAP_EN_MASK, "pstrb lane 1 writes the trap enable");
    b.write(ctrl, all, 0x4);
    k.equal(b.read(ctrl), all, "pstrb lane 2 writes the rounding mode");
    b.write(ctrl, 0, 0x0);
    k.equal(b.read(ctrl), all, "pstrb zero changes nothing");

    // W1C under pstrb
    In in;
    in.retire_valid = 1u << c;
    in.retire_flags[c] = JV_FLAGS_MASK;
    b.cycle(in);
    in.err_ldproto = 1u << c;
    in.retire_valid = 0;
    b.cycle(in);
    unsigned flags = JV_CTX_REG(c, JV_REG_FLAGS);
    unsigned error = JV_CTX_REG(c, JV_REG_ERROR);
    k.equal(b.read(flags), JV_FLAGS_MASK, "FLAGS set by a retire");
    k.equal(b.read(error), JV_ERROR_LDPROTO, "ERROR set by a protocol error");
    b.write(flags, JV_FLAGS_MASK, 0xe);
    k.equal(b.read(flags), JV_FLAGS_MASK, "W1C without lane 0 clears nothing");
    b.write(flags, JV_FLAG_OF | JV_FLAG_NX, 0x1);
    k.equal(b.read(flags), JV_FLAGS_MASK & ~(JV_FLAG_OF | JV_FLAG_NX), "W1C clears written ones");
    b.write(flags, 0, 0xf);
    k.equal(b.read(flags), JV_FLAGS_MASK & ~(JV_FLAG_OF | JV_FLAG_NX), "W1C of zeros");
    b.write(flags, 0xffffffffu);
    k.equal(b.read(flags), 0, "FLAGS cleared");
    b.write(error, JV_ERROR_LDPROTO);
    k.equal(b.read(error), 0, "ERROR cleared");

    // TURN_LIMIT: ten bits, two byte lanes
    unsigned limit = JV_CTX_REG(c, JV_REG_TURN_LIMIT);
    b.write(limit, 0xffffffffu);
    k.equal(b.read(limit), JV_TURN_LIMIT_MASK, "TURN_LIMIT keeps bits 9:0");
    b.write(limit, 0x155u, 0x1);
    k.equal(b.read(limit), 0x355u, "pstrb lane 0 writes TURN_LIMIT bits 7:0");
    b.write(limit, 0x0u, 0x2);
    k.equal(b.read(limit), 0x055u, "pstrb lane 1 writes TURN_LIMIT bits 9:8");
    b.write(limit, 0xffffffffu, 0xc);
    k.equal(b.read(limit), 0x055u, "pstrb lanes 2 and 3 change nothing");
    b.write(limit, 0);
    k.equal(b.read(limit), 0, "TURN_LIMIT 0");
    b.write(limit, JV_TURN_LIMIT_RESET);

    // read-only registers ignore writes without an error
    for (unsigned reg : kCtxRegs) {
      if (reg == JV_REG_CTRL || reg == JV_REG_FLAGS || reg == JV_REG_ERROR ||
          reg == JV_REG_TURN_LIMIT)
        continue;
      uint32_t before = b.read(JV_CTX_REG(c, reg));
      k.expect(b.write(JV_CTX_REG(c, reg), 0xa5a5a5a5u), "write to a read-only register");
      k.equal(b.read(JV_CTX_REG(c, reg)), before, "read-only register unchanged");
    }
  }
  k.expect(b.write(JV_REG_ID, 0), "write to ID");
  k.equal(b.read(JV_REG_ID), JV_ID_VALUE, "ID unchanged");
  k.expect(b.write(JV_REG_STATUS, 0), "write to STATUS");
  k.equal(b.read(JV_REG_STATUS), JV_STATUS_RESET, "STATUS unchanged");
  return k.ok;
}

// unmapped and unaligned addresses
bool test_unmapped(Bench& b) {
  Check k;
  b.reset();
  b.write(JV_CTX_REG(0, JV_REG_CTRL), 7 | JV_RM_RTZ << JV_CTRL_RM_SHIFT);
  unsigned ctrl0 = b.read(JV_CTX_REG(0, JV_REG_CTRL));
  const unsigned addrs[] = {0x008, 0x0fc, 0x001, 0x002, 0x003, 0x005, JV_CTX_REG(0, 0x30),
                            JV_CTX_REG(1, 0x3c),  JV_CTX_REG(3, 0x30),   JV_CTX_BLOCK(4),
                            0x7fc, 0xffc, JV_CTX_REG(0, JV_REG_CTRL) + 1,
                            JV_CTX_REG(0, JV_REG_CTRL) + 2, JV_CTX_REG(2, JV_REG_FLAGS) + 3};
  for (unsigned a : addrs) {
    bool error = false;
    uint32_t data = b.read(a, &error);
    k.expect(error, "pslverr on an unmapped read");
    k.equal(data, 0, "read data zero on an unmapped read");
    b.apb_write(a, 0xffffffffu);
    k.expect(b.apb_finish().error, "pslverr on an unmapped write");
  }
  k.equal(b.read(JV_CTX_REG(0, JV_REG_CTRL)), ctrl0, "unaligned write leaves CTRL");
  for (int c = 1; c < kCtx; ++c)
    k.equal(b.read(JV_CTX_REG(c, JV_REG_CTRL)), JV_CTRL_RESET, "other CTRL untouched");
  bool error = true;
  b.read(JV_CTX_REG(3, JV_CTX_REG_LAST), &error);
  k.expect(!error, "last context register mapped");
  return k.ok;
}

// afull timing and the three-write rule with rename blocked
bool test_afull_contract(Bench& b) {
  Check k;
  b.reset();
  int written = 0;
  int first_afull = -1;
  for (int t = 0; t < 20; ++t) {
    In in;
    bool high = b.afull(0);
    if (high && first_afull < 0) first_afull = t;
    if (b.may_write(0)) {
      in.wr_en = 1;
      in.op[0] = mov(written);
      ++written;
    }
    b.cycle(in);
    k.equal(bit(b.last_afull, 0), t >= 5, "afull high from the cycle the count reaches five");
    k.equal(bit(b.last_overflow, 0), 0, "no overflow under the contract");
  }
  k.equal(first_afull, 5, "afull rises with three entries free");
  k.equal(written, kDepth, "the core fills the queue exactly");
  k.equal(b.read(JV_CTX_REG(0, JV_REG_ERROR)), 0, "no overflow error");
  k.equal(b.read(JV_CTX_REG(0, JV_REG_OPS_ACCEPTED)), kDepth, "OPS_ACCEPTED");

  // drain and watch afull fall at four
  unsigned afull_before = b.read(JV_CTX_REG(0, JV_REG_AFULL_CYCLES));
  int popped = 0;
  while (popped < kDepth) {
    In in;
    in.pop = 1;
    unsigned tag = uop_field(b.head(0), 44, 8);
    k.equal(tag, popped, "queue order");
    b.cycle(in);
    ++popped;
    k.equal(bit(b.last_afull, 0), kDepth - (popped - 1) >= kAfullCount, "afull while draining");
  }
  b.idle(1);
  k.expect(!bit(b.dut->iq_valid, 0), "queue empty");
  unsigned afull_after = b.read(JV_CTX_REG(0, JV_REG_AFULL_CYCLES));
  k.expect(afull_after > afull_before, "AFULL_CYCLES counts");

  // pop and write in one cycle at the almost-full edge keeps the count
  for (int i = 0; i < 5; ++i) {
    In in;
    in.wr_en = 1;
    in.op[0] = mov(0x40 + i);
    b.cycle(in);
  }
  for (int i = 0; i < kContractWrites; ++i) {
    In in;
    in.wr_en = 1;
    in.pop = 1;
    in.op[0] = mov(0x50 + i);
    b.cycle(in);
    k.equal(bit(b.last_afull, 0), 1, "afull held by a steady count of five");
  }
  return k.ok;
}

// a core that breaks the contract overflows its queue and nothing else
bool test_overflow(Bench& b) {
  Check k;
  b.reset();
  int dropped = 0;
  for (int t = 0; t < 11; ++t) {
    In in;
    in.wr_en = 1u << 3;
    in.op[3] = mov(0x80 + t);
    b.cycle(in);
    dropped += bit(b.last_overflow, 3);
    k.equal(bit(b.last_accept, 3), t < kDepth, "accepted while there is room");
  }
  k.equal(dropped, 3, "three writes dropped");
  // a pop in the same cycle does not make room for the write
  In both;
  both.wr_en = 1u << 3;
  both.pop = 1u << 3;
  both.op[3] = mov(0x7f);
  b.cycle(both);
  k.equal(bit(b.last_overflow, 3), 1, "write to a full queue dropped despite a pop");
  In refill;
  refill.wr_en = 1u << 3;
  refill.op[3] = mov(0x88);
  b.cycle(refill);
  k.equal(bit(b.last_accept, 3), 1, "the popped entry is free the next cycle");
  k.equal(uop_field(b.head(3), 44, 8), 0x81, "head after the pop");
  k.equal(b.read(JV_CTX_REG(3, JV_REG_ERROR)), JV_ERROR_OVERFLOW, "overflow error bit");
  k.equal(b.read(JV_CTX_REG(2, JV_REG_ERROR)), 0, "other context clean");
  k.equal(b.read(JV_CTX_REG(3, JV_REG_OPS_ACCEPTED)), kDepth + 1, "dropped ops not counted");
  for (int i = 0; i < kDepth; ++i) {
    k.equal(uop_field(b.head(3), 44, 8), i < kDepth - 1 ? 0x81u + i : 0x88u,
            "queue keeps the accepted ops in order");
    In in;
    in.pop = 1u << 3;
    b.cycle(in);
  }
  b.idle(1);
  k.expect(!bit(b.dut->iq_valid, 3), "dropped ops never reach the queue");
  k.expect(b.write(JV_CTX_REG(3, JV_REG_ERROR), JV_ERROR_OVERFLOW), "W1C ERROR");
  k.equal(b.read(JV_CTX_REG(3, JV_REG_ERROR)), 0, "ERROR cleared");
  return k.ok;
}

// ops written from the flush cycle through the ack cycle are discarded
bool test_discard_trap(Bench& b) {
  Check k;
  b.reset();
  b.write(JV_CTX_REG(1, JV_REG_CTRL), 1 | JV_CTRL_TRAP_EN_MASK);
  In w;
  w.wr_en = 2;
  w.op[1] = mov(1);
  b.cycle(w);
  w.op[1] = mov(2);
  b.cycle(w);
  // the last op before the flush is flushed with the rest
  b.arm_trap(1, JV_CAUSE_OVERFLOW, 0x5a, 17, JV_FLAG_OF | JV_FLAG_NX);
  int discarded = 0;
  for (int t = 0; t < 6; ++t) {
    In in;
    in.wr_en = (t == 0 || t == 3 || t == 5) ? 2 : 0;
    in.op[1] = mov(0x10 + t);
    in.trap_ack = t == 5 ? 2 : 0;
    b.cycle(in);
    discarded += bit(b.last_discard, 1);
    k.equal(bit(b.last_afull, 1), 1, "afull from the flush through the ack cycle");
    k.equal(bit(b.last_accept, 1), 0, "nothing accepted during the trap");
    if (t == 2) {
      b.apb_read(JV_CTX_REG(1, JV_REG_TRAP_INFO));
    }
  }
  k.equal(discarded, 3, "flush-cycle, pending and ack-cycle writes discarded");
  k.expect(!bit(b.dut->iq_valid, 1), "queue emptied by the flush");
  In after;
  after.wr_en = 2;
  after.op[1] = mov(0x33);
  b.cycle(after);
  k.equal(bit(b.last_afull, 1), 0, "afull falls after the ack cycle");
  k.equal(bit(b.last_accept, 1), 1, "write after the ack accepted");
  b.apb_finish();
  uint32_t pending_info = 0;
  for (const ApbResult& r : b.apb_results)
    if (r.addr == JV_CTX_REG(1, JV_REG_TRAP_INFO)) pending_info = r.data;
  uint32_t record = JV_CAUSE_OVERFLOW << JV_TRAP_INFO_CAUSE_SHIFT |
                    0x5au << JV_TRAP_INFO_TAG_SHIFT | 17u << JV_TRAP_INFO_ELEMENT_SHIFT |
                    (JV_FLAG_OF | JV_FLAG_NX) << JV_TRAP_INFO_FLAGS_SHIFT;
  k.equal(pending_info, record | JV_TRAP_INFO_PENDING_MASK, "TRAP_INFO while pending");
  k.equal(b.read(JV_CTX_REG(1, JV_REG_TRAP_INFO)), record, "TRAP_INFO after the ack");
  k.equal(b.read(JV_CTX_REG(1, JV_REG_TRAP_COUNT)), 1, "TRAP_COUNT");
  k.equal(b.read(JV_CTX_REG(1, JV_REG_OPS_DISCARDED)), 3, "OPS_DISCARDED");
  k.equal(b.read(JV_CTX_REG(1, JV_REG_OPS_ACCEPTED)), 3, "OPS_ACCEPTED");
  k.equal(b.read(JV_CTX_REG(1, JV_REG_ERROR)), 0, "discard is no error");

  // an ack while no trap is pending is ignored, and STATUS shows the pending trap
  In stray;
  stray.trap_ack = 2;
  b.cycle(stray);
  b.arm_trap(2, JV_CAUSE_ILLEGAL, 0x77, 0, 0);
  b.idle(1);
  uint32_t status = b.read(JV_REG_STATUS);
  k.equal(status & JV_STATUS_TRAP_MASK, 1u << 2, "STATUS trap pending");
  k.equal((status & JV_STATUS_IDLE_MASK) >> JV_STATUS_IDLE_SHIFT, 0xf & ~(1u << 2) & ~(1u << 1),
          "STATUS idle");
  In ack;
  ack.trap_ack = 4;
  b.cycle(ack);
  k.equal(b.read(JV_CTX_REG(2, JV_REG_TRAP_INFO)),
          JV_CAUSE_ILLEGAL << JV_TRAP_INFO_CAUSE_SHIFT | 0x77u << JV_TRAP_INFO_TAG_SHIFT,
          "TRAP_INFO of an illegal op");
  return k.ok;
}

// DYN and the trap enable against an APB write completing in the same cycle
bool test_dyn_capture(Bench& b) {
  Check k;
  b.reset();
  b.apb_write(JV_CTX_REG(2, JV_REG_CTRL),
              1 | JV_CTRL_TRAP_EN_MASK | JV_RM_RDN << JV_CTRL_RM_SHIFT);
  Op dyn;
  dyn.opc = FMA_VV;
  dyn.rm = JV_RM_DYN;
  dyn.tag = 0xd0;
  Op fixed = dyn;
  fixed.rm = JV_RM_RMM;
  // setup phase
  b.cycle(In());
  // access phase with an op in the same cycle
  In same;
  same.wr_en = 4;
  same.op[2] = dyn;
  b.cycle(same);
  k.expect(b.apb_queue.empty(), "CTRL write completed with the op");
  In next;
  next.wr_en = 4;
  next.op[2] = dyn;
  next.op[2].tag = 0xd1;
  b.cycle(next);
  next.op[2] = fixed;
  next.op[2].tag = 0xd2;
  b.cycle(next);
  uint64_t first = b.head(2);
  k.equal(uop_field(first, 4, 3), JV_RM_RNE, "op in the write cycle uses the old mode");
  k.equal(uop_field(first, 7, 1), 0, "op in the write cycle uses the old trap enable");
  In pop;
  pop.pop = 4;
  b.cycle(pop);
  uint64_t second = b.head(2);
  k.equal(uop_field(second, 44, 8), 0xd1, "second op at the head");
  k.equal(uop_field(second, 4, 3), JV_RM_RDN, "op after the write uses the new mode");
  k.equal(uop_field(second, 7, 1), 1, "op after the write uses the new trap enable");
  b.cycle(pop);
  uint64_t third = b.head(2);
  k.equal(uop_field(third, 4, 3), JV_RM_RMM, "static mode kept");
  k.equal(uop_field(third, 7, 1), 1, "trap enable captured for a static mode");
  return k.ok;
}

In proto_on(int c) {
  In in;
  in.err_ldproto = 1u << c;
  return in;
}

// W1C against a same-cycle merge or error
bool test_w1c_merge(Bench& b) {
  Check k;
  b.reset();
  unsigned flags = JV_CTX_REG(0, JV_REG_FLAGS);
  In merge;
  merge.retire_valid = 1;
  merge.retire_flags[0] = JV_FLAG_OF | JV_FLAG_NX | JV_FLAG_UF;
  b.cycle(merge);
  // clear OF and UF while a retire merges OF
  b.apb_write(flags, JV_FLAG_OF | JV_FLAG_UF);
  b.cycle(In());
  merge.retire_flags[0] = JV_FLAG_OF;
  b.cycle(merge);
  k.equal(b.read(flags), JV_FLAG_OF | JV_FLAG_NX, "merged flag survives its clear");

  // clear the load protocol error while a new one arrives
  unsigned error = JV_CTX_REG(0, JV_REG_ERROR);
  In proto;
  proto.err_ldproto = 1;
  b.cycle(proto);
  b.apb_write(error, JV_ERROR_LDPROTO);
  b.cycle(In());
  b.cycle(proto);
  k.equal(b.read(error), JV_ERROR_LDPROTO, "new error survives its clear");

  // clear the overflow error in the cycle of a new overflow, on the context
  // whose core breaks the contract
  error = JV_CTX_REG(3, JV_REG_ERROR);
  b.cycle(proto_on(3));
  for (int i = 0; i < kDepth + 1; ++i) {
    In w;
    w.wr_en = 8;
    w.op[3] = mov(i);
    b.cycle(w);
  }
  k.equal(b.read(error), JV_ERROR_LDPROTO | JV_ERROR_OVERFLOW, "overflow set");
  b.apb_write(error, JV_ERROR_OVERFLOW | JV_ERROR_LDPROTO);
  b.cycle(In());
  In w;
  w.wr_en = 8;
  w.op[3] = mov(0x99);
  b.cycle(w);
  k.equal(bit(b.last_overflow, 3), 1, "overflow in the clearing cycle");
  k.equal(b.read(error), JV_ERROR_OVERFLOW, "overflow survives, protocol error cleared");
  return k.ok;
}

// a counter read in its increment cycle returns the old value
bool test_counters(Bench& b) {
  Check k;
  b.reset();
  In ev;
  ev.ev_fma_slot = 1;
  ev.ev_cvt_group = 2;
  ev.ev_fma_lost = 8;
  for (int i = 0; i < 10; ++i) b.cycle(ev);
  k.equal(b.read(JV_CTX_REG(0, JV_REG_FMA_SLOTS)), 10, "FMA_SLOTS");
  k.equal(b.read(JV_CTX_REG(1, JV_REG_CVT_GROUPS)), 10, "CVT_GROUPS");
  k.equal(b.read(JV_CTX_REG(3, JV_REG_FMA_LOST)), 10, "FMA_LOST");
  k.equal(b.read(JV_CTX_REG(1, JV_REG_FMA_SLOTS)), 0, "FMA_SLOTS of another context");
  b.apb_read(JV_CTX_REG(0, JV_REG_FMA_SLOTS));
  b.cycle(ev);
  b.cycle(ev);
  k.equal(b.apb_results.back().data, 11, "read during an increment returns the old value");
  k.equal(b.read(JV_CTX_REG(0, JV_REG_FMA_SLOTS)), 12, "increment of the read cycle kept");
  b.apb_read(JV_CTX_REG(0, JV_REG_OPS_ACCEPTED));
  b.cycle(In());
  In w;
  w.wr_en = 1;
  w.op[0] = mov(1);
  b.cycle(w);
  k.equal(b.apb_results.back().data, 0, "OPS_ACCEPTED read with an accept");
  k.equal(b.read(JV_CTX_REG(0, JV_REG_OPS_ACCEPTED)), 1, "OPS_ACCEPTED after");
  return k.ok;
}

// load numbers for accepted, dropped and discarded LDs, and wrap; context 3
// fills its queue past the contract
bool test_load_order(Bench& b) {
  Check k;
  const int c = 3;
  const unsigned mask = 1u << c;
  b.reset();
  Op ld;
  ld.opc = LD;
  ld.vd = 3;
  unsigned expected = 0;
  auto write_ld = [&](bool live) {
    In in;
    in.wr_en = mask;
    in.op[c] = ld;
    b.cycle(in);
    k.equal(bit(b.last_note_valid, c), 1, "load note");
    k.equal(b.last_note_seq[c], expected, "load number");
    k.equal(bit(b.last_note_live, c), live, "load live");
    expected = (expected + 1) % 32;
  };
  for (int i = 0; i < kDepth; ++i) write_ld(true);
  write_ld(false);
  write_ld(false);
  for (int i = 0; i < kDepth; ++i) {
    k.equal(uop_field(b.head(c), 52, 5), unsigned(i), "load number in the queue");
    In in;
    in.pop = mask;
    b.cycle(in);
  }
  In m;
  m.wr_en = mask;
  m.op[c] = mov(5);
  b.cycle(m);
  k.equal(bit(b.last_note_valid, c), 0, "no note for other ops");
  b.arm_trap(c, JV_CAUSE_MEMFAULT, 1, 3, 0);
  write_ld(false);
  In ack;
  ack.trap_ack = mask;
  ack.wr_en = mask;
  ack.op[c] = ld;
  b.cycle(ack);
  k.equal(bit(b.last_note_valid, c), 1, "load note in the ack cycle");
  k.equal(bit(b.last_note_live, c), 0, "load in the ack cycle discarded");
  expected = (expected + 1) % 32;
  for (int i = 0; i < 40; ++i) {
    write_ld(true);
    In p;
    p.pop = mask;
    b.cycle(p);
  }
  return k.ok;
}

// illegal-op decode
bool test_illegal(Bench& b) {
  Check k;
  b.reset();
  struct Case {
    unsigned opc, rm, vd, va, vc;
    bool illegal;
    unsigned vb = 0;
    unsigned uopc = 8;
  };
  const Case cases[] = {
      {FMAW_VV, 0, 2, 1, 4, false}, {FMAW_VV, 0, 3, 0, 4, true},  {FMAW_VF, 0, 2, 0, 5, true},
      {FMAW_VF, 4, 30, 7, 0, false}, {FMA_VV, 0, 3, 5, 7, false}, {CVT_N, 0, 3, 2, 1, false},
      {CVT_N, 0, 2, 3, 0, true},    {CVT_W, 0, 1, 2, 0, true},   {CVT_W, 0, 2, 3, 1, false},
      {MOV, 5, 0, 0, 0, true},      {LD, 6, 0, 0, 0, true},      {ST, 7, 1, 1, 1, false},
      {16, 0, 0, 0, 0, true},       {31, 0, 0, 0, 0, true},      {MOV, 3, 1, 1, 1, false},
      {LDS_H, 0, 3, 0, 0, false, 0, LD}, {LDS_W, 2, 1, 0, 0, false, 0, LD}, {STS_H, 0, 0, 5, 0, false, 0, ST},
      {STS_W, 0, 0, 5, 0, false, 0, ST}, {LDX_H, 0, 1, 0, 0, false, 4, LD}, {LDX_H, 0, 1, 0, 0, true, 5, LD},
      {LDX_W, 0, 1, 0, 0, false, 5, LD}, {STX_H, 0, 0, 3, 0, true, 7, ST},  {STX_H, 0, 0, 3, 0, false, 6, ST},
      {STX_W, 0, 0, 3, 0, false, 7, ST}, {STS_W, 5, 0, 3, 0, true, 0, ST},
  };
  for (const Case& t : cases) {
    Op op;
    op.opc = t.opc;
    op.rm = t.rm;
    op.vd = t.vd;
    op.va = t.va;
    op.vc = t.vc;
    op.vb = t.vb;
    In in;
    in.wr_en = 1;
    in.op[0] = op;
    b.cycle(in);
    k.equal(uop_field(b.head(0), 3, 1), t.illegal, "illegal bit");
    k.equal(uop_field(b.head(0), 0, 3), t.uopc == 8 ? t.opc & 7 : t.uopc, "decoded opcode");
    k.equal(uop_field(b.head(0), 57, 1), is_indexed(t.opc), "indexed bit");
    In p;
    p.pop = 1;
    b.cycle(p);
  }
  return k.ok;
}

// random traffic against the model, with traps, APB and resets in mid-traffic
bool test_random(Bench& b, uint32_t seed, int cycles, bool resets) {
  Check k;
  std::mt19937 rng(seed);
  auto chance = [&](int percent) { return int(rng() % 100) < percent; };
  b.reset();
  const unsigned mapped_addrs[] = {JV_REG_ID, JV_REG_STATUS};
  int pop_rate[kCtx] = {60, 30, 10, 20};
  int write_rate[kCtx] = {70, 50, 90, 60};
  int resets_seen = 0, traps_seen = 0, overflows_seen = 0;
  for (int t = 0; t < cycles; ++t) {
    In in;
    if (resets && chance(1) && rng() % 8 == 0) {
      int n = 1 + rng() % 3;
      in.rst_n = false;
      for (int i = 0; i < n; ++i) {
        in.wr_en = rng() & 15;
        b.cycle(in);
      }
      ++resets_seen;
      in = In();
    }
    // rename decides a trap before the cores look at almost-full
    for (int c = 0; c < kCtx; ++c) {
      if (b.trap_state[c] == kNone && chance(1)) {
        b.arm_trap(c, 1 + rng() % 3, rng() & 0xff, rng() % 32, rng() % 32);
        ++traps_seen;
      } else if (b.trap_state[c] == kPending && chance(20)) {
        in.trap_ack |= 1u << c;
      } else if (chance(1)) {
        in.trap_ack |= 1u << c;
      }
    }
    for (int c = 0; c < kCtx; ++c) {
      // context 3 breaks the contract now and then
      bool reckless = c == 3 && chance(10);
      if ((b.may_write(c) || reckless) && chance(write_rate[c])) {
        in.wr_en |= 1u << c;
        Op& op = in.op[c];
        op.opc = chance(5) ? 16 + rng() % 16 : chance(30) ? 8 + rng() % 8 : rng() % 8;
        op.rm = chance(30) ? JV_RM_DYN : rng() % 8;
        op.vd = rng() % 32;
        op.va = rng() % 32;
        op.vb = rng() % 32;
        op.vc = rng() % 32;
        op.scalar = rng() & 0xffff;
        op.tag = rng() & 0xff;
      }
      if (!b.model.queue[c].empty() && chance(pop_rate[c])) in.pop |= 1u << c;
      if (chance(20)) {
        in.retire_valid |= 1u << c;
        in.retire_flags[c] = rng() % 32;
      }
      if (chance(40)) in.ev_fma_slot |= 1u << c;
      if (chance(30)) in.ev_cvt_group |= 1u << c;
      if (chance(20)) in.ev_fma_lost |= 1u << c;
      if (chance(1)) in.err_ldproto |= 1u << c;
    }
    in.rob_empty = rng() & 15;
    if (b.apb_queue.empty() && chance(40)) {
      unsigned addr;
      int pick = rng() % 10;
      if (pick < 1)
        addr = mapped_addrs[rng() % 2];
      else if (pick < 8)
        addr = JV_CTX_REG(rng() % kCtx, kCtxRegs[rng() % 11]);
      else
        addr = rng() & 0xfff;
      if (chance(50))
        b.apb_read(addr);
      else
        b.apb_write(addr, chance(50) ? rng() : rng() & 0x000f0f1f, rng() & 15);
    }
    b.cycle(in);
    overflows_seen += bit(b.last_overflow, 3);
  }
  k.expect(traps_seen > 10, "random run saw traps");
  k.expect(overflows_seen > 0, "random run overflowed context 3");
  if (resets) k.expect(resets_seen > 0, "random run saw resets");
  return k.ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);
  Bench bench(context.get());

  struct Test {
    std::string name;
    std::function<bool(Bench&)> run;
  };
  std::vector<Test> tests = {
      {"reset_values", test_reset_values},
      {"register_access", test_register_access},
      {"unmapped", test_unmapped},
      {"afull_contract", test_afull_contract},
      {"overflow", test_overflow},
      {"discard_trap", test_discard_trap},
      {"dyn_capture", test_dyn_capture},
      {"w1c_merge", test_w1c_merge},
      {"counters", test_counters},
      {"load_order", test_load_order},
      {"illegal", test_illegal},
      {"random_seed1", [](Bench& b) { return test_random(b, 1, 20000, false); }},
      {"random_seed2_resets", [](Bench& b) { return test_random(b, 2, 20000, true); }},
      {"random_seed3_resets", [](Bench& b) { return test_random(b, 3, 20000, true); }},
  };

  int passed = 0, failed = 0;
  for (const Test& t : tests) {
    int mismatches = bench.mismatches;
    int assertions = context->errorCount();
    bench.apb_queue.clear();
    bench.apb_access = false;
    bool ok = t.run(bench);
    if (bench.mismatches != mismatches) {
      std::printf("  %d model mismatches\n", bench.mismatches - mismatches);
      ok = false;
    }
    if (context->errorCount() != assertions) {
      std::printf("  %d assertion failures\n", context->errorCount() - assertions);
      ok = false;
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", t.name.c_str());
    ok ? ++passed : ++failed;
  }
  bench.dut->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
