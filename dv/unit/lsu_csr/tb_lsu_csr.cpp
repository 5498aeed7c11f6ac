#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vjv_lsu_csr.h"
#include "jv_regs.h"
#include "verilated.h"

namespace {

constexpr int kCtx = JV_CTX_N;
constexpr int kCounters = 6;

// register model written from the register tables
struct Model {
  uint32_t irq_enable, vpn_lo, vpn_hi;
  uint32_t error[kCtx];
  bool info_valid[kCtx], info_virtual[kCtx];
  uint32_t info_tag[kCtx];
  uint64_t info_addr[kCtx];
  uint32_t counter[kCtx][kCounters];

  void reset() {
    irq_enable = JV_LSU_IRQ_ENABLE_RESET;
    vpn_lo = vpn_hi = 0;
    for (int c = 0; c < kCtx; ++c) {
      error[c] = 0;
      info_valid[c] = info_virtual[c] = false;
      info_tag[c] = 0;
      info_addr[c] = 0;
      for (auto &k : counter[c]) k = 0;
    }
  }

  bool irq() const {
    for (int c = 0; c < kCtx; ++c)
      if (error[c] && ((irq_enable >> c) & 1)) return true;
    return false;
  }

  // read of a mapped address, or false for an unmapped one
  bool read(uint32_t addr, unsigned idle, uint32_t &value) const {
    value = 0;
    if (addr & 3) return false;
    switch (addr) {
      case JV_LSU_REG_ID: value = JV_LSU_ID_RESET; return true;
      case JV_LSU_REG_STATUS: value = idle; return true;
      case JV_LSU_REG_IRQ_ENABLE: value = irq_enable; return true;
      case JV_LSU_REG_TLB_INVAL: value = 0; return true;
      case JV_LSU_REG_TLB_INVAL_VPN_LO: value = vpn_lo; return true;
      case JV_LSU_REG_TLB_INVAL_VPN_HI: value = vpn_hi; return true;
      default: break;
    }
    if (addr < JV_LSU_CTX_BASE || addr >= JV_LSU_CTX_BASE + kCtx * JV_LSU_CTX_STRIDE) return false;
    int c = int((addr - JV_LSU_CTX_BASE) / JV_LSU_CTX_STRIDE);
    uint32_t off = (addr - JV_LSU_CTX_BASE) % JV_LSU_CTX_STRIDE;
    if (off > JV_LSU_CTX_REG_LAST) return false;
    switch (off) {
      case JV_LSU_REG_ERROR: value = error[c]; break;
      case JV_LSU_REG_STORE_ERROR_INFO:
        value = info_tag[c] | (info_virtual[c] ? 0x100u : 0) | (info_valid[c] ? 0x80000000u : 0);
        break;
      case JV_LSU_REG_STORE_ERROR_ADDR_LO: value = uint32_t(info_addr[c]); break;
      case JV_LSU_REG_STORE_ERROR_ADDR_HI: value = uint32_t(info_addr[c] >> 32) & 0xffff; break;
      default: value = counter[c][(off - JV_LSU_REG_LOAD_OPS) / 4]; break;
    }
    return true;
  }
};

uint32_t lanes(uint32_t old, uint32_t data, unsigned strobe) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b)
    if ((strobe >> b) & 1) mask |= 0xffu << (8 * b);
  return (old & ~mask) | (data & mask);
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    vctx_ = std::make_unique<VerilatedContext>();
    vctx_->randReset(2);
    vctx_->randSeed(int(seed));
    vctx_->fatalOnError(false);
    top_ = std::make_unique<Vjv_lsu_csr>(vctx_.get());
  }

  int run(const std::string &name, int cycles, int error_pct, int reset_pm) {
    name_ = name;
    reset();
    for (int i = 0; i < cycles; ++i) {
      if (reset_pm && int(rng_() % 1000) < reset_pm) reset();
      cycle(error_pct);
    }
    if (vctx_->gotError()) fail("an assertion of the bound checker failed");
    return errors_;
  }

  int reads_ = 0, writes_ = 0, slverrs_ = 0, invals_ = 0;

 private:
  template <typename... A>
  void fail(const char *fmt, A... a) {
    if (errors_ < 15) {
      std::printf("  [%s cycle %llu] ", name_.c_str(), (unsigned long long)now_);
      std::printf(fmt, a...);
      std::printf("\n");
    }
    ++errors_;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++now_;
  }

  void quiet_events() {
    top_->err_overflow = 0;
    top_->err_index = 0;
    top_->err_write_valid = 0;
    top_->err_lookup_valid = 0;
    top_->err_store_proto = 0;
    top_->ev_load_op = top_->ev_read_beat = top_->ev_store_op = 0;
    top_->ev_write_beat = top_->ev_tlb_miss = top_->ev_hazard = 0;
  }

  void reset() {
    top_->rst_n = 0;
    top_->s_apb_psel = 0;
    top_->s_apb_penable = 0;
    quiet_events();
    for (int i = 0; i < 2; ++i) {
      top_->eval();
      if (top_->s_apb_pready || top_->irq) fail("pready or irq in reset");
      tick();
    }
    top_->rst_n = 1;
    model_.reset();
    phase_ = 0;
    inval_due_ = false;
  }

  uint32_t random_addr() {
    switch (rng_() % 6) {
      case 0: return (rng_() % 8) * 4;
      case 1: return JV_LSU_CTX_BASE + (rng_() % kCtx) * JV_LSU_CTX_STRIDE + (rng_() % 12) * 4;
      case 2: return rng_() & 0xfff;
      case 3: return JV_LSU_CTX_BASE + (rng_() % kCtx) * JV_LSU_CTX_STRIDE + JV_LSU_REG_ERROR;
      case 4: return JV_LSU_REG_TLB_INVAL;
      default: return JV_LSU_CTX_BASE + (rng_() % kCtx) * JV_LSU_CTX_STRIDE + (rng_() % 4) * 4;
    }
  }

  void cycle(int error_pct) {
    top_->eval();

    // the interrupt and the invalidation pulse of this cycle
    if (top_->irq != model_.irq()) fail("irq %d, expected %d", top_->irq, model_.irq());
    if (top_->inval_valid != inval_due_) fail("inval_valid %d, expected %d", top_->inval_valid, inval_due_);
    if (inval_due_) {
      ++invals_;
      if (top_->inval_ctx != inval_ctx_ || top_->inval_page != inval_page_ ||
          top_->inval_vpn != inval_vpn_)
        fail("invalidation %x/%d/%llx, expected %x/%d/%llx", top_->inval_ctx, top_->inval_page,
             (unsigned long long)top_->inval_vpn, inval_ctx_, inval_page_,
             (unsigned long long)inval_vpn_);
    }
    inval_due_ = false;

    // apb: setup, then access
    bool access = false;
    if (phase_ == 0) {
      if (rng_() % 2) {
        top_->s_apb_psel = 1;
        top_->s_apb_penable = 0;
        top_->s_apb_pwrite = rng_() % 2;
        top_->s_apb_paddr = random_addr();
        top_->s_apb_pwdata = rng_();
        top_->s_apb_pstrb = top_->s_apb_pwrite ? (rng_() % 4 ? 0xf : rng_() & 0xf) : 0;
        top_->s_apb_pprot = 0;
        phase_ = 1;
      } else {
        top_->s_apb_psel = 0;
        top_->s_apb_penable = 0;
      }
    } else {
      top_->s_apb_penable = 1;
      access = true;
      phase_ = 0;
    }

    // events from the other units
    quiet_events();
    unsigned idle = rng_() & 0xf;
    top_->req_idle = idle | (rng_() & 0xf);
    top_->agen_idle = idle | (rng_() & 0xf);
    top_->load_idle = idle | (rng_() & 0xf);
    top_->store_idle = idle | (rng_() & 0xf);
    unsigned all_idle = top_->req_idle & top_->agen_idle & top_->load_idle & top_->store_idle;
    if (int(rng_() % 100) < error_pct) top_->err_overflow = rng_() & 0xf;
    if (int(rng_() % 100) < error_pct) top_->err_index = rng_() & 0xf;
    if (int(rng_() % 100) < error_pct) top_->err_store_proto = rng_() & 0xf;
    if (int(rng_() % 100) < error_pct) {
      top_->err_write_valid = 1;
      top_->err_write_ctx = rng_() % kCtx;
      top_->err_write_addr = ((uint64_t(rng_()) << 32) | rng_()) & 0xffffffffffull;
      top_->err_write_tag = rng_() & 0xff;
    }
    if (int(rng_() % 100) < error_pct) {
      top_->err_lookup_valid = 1;
      top_->err_lookup_ctx = rng_() % kCtx;
      top_->err_lookup_addr = ((uint64_t(rng_()) << 32) | rng_()) & 0xffffffffffffull;
      top_->err_lookup_tag = rng_() & 0xff;
    }
    top_->ev_load_op = rng_() & 0xf;
    top_->ev_read_beat = rng_() & 0xf;
    top_->ev_store_op = rng_() & 0xf;
    top_->ev_write_beat = rng_() & 0xf;
    top_->ev_tlb_miss = rng_() & 0xf;
    top_->ev_hazard = rng_() & 0xf;
    top_->eval();

    // the access sees the registers as they stand before this cycle's updates
    uint32_t addr = top_->s_apb_paddr;
    uint32_t value = 0;
    bool mapped = model_.read(addr, all_idle, value);
    if (access) {
      if (!top_->s_apb_pready) fail("no pready");
      if (top_->s_apb_pslverr != !mapped) fail("pslverr %d for %03x", top_->s_apb_pslverr, addr);
      if (!mapped) ++slverrs_;
      if (!top_->s_apb_pwrite) {
        ++reads_;
        uint32_t want = mapped ? value : 0;
        if (top_->s_apb_prdata != want)
          fail("read %03x: %08x, expected %08x", addr, top_->s_apb_prdata, want);
      }
    }

    // model updates: writes, then the errors and events of this cycle
    bool clear_info[kCtx] = {};
    if (access && top_->s_apb_pwrite && mapped) {
      ++writes_;
      uint32_t data = top_->s_apb_pwdata;
      unsigned strobe = top_->s_apb_pstrb;
      if (addr == JV_LSU_REG_IRQ_ENABLE) {
        model_.irq_enable = lanes(model_.irq_enable, data, strobe) & JV_LSU_IRQ_ENABLE_MASK;
      } else if (addr == JV_LSU_REG_TLB_INVAL_VPN_LO) {
        model_.vpn_lo = lanes(model_.vpn_lo, data, strobe);
      } else if (addr == JV_LSU_REG_TLB_INVAL_VPN_HI) {
        model_.vpn_hi = lanes(model_.vpn_hi, data, strobe) & JV_LSU_TLB_INVAL_VPN_HI_MASK;
      } else if (addr == JV_LSU_REG_TLB_INVAL) {
        uint32_t word = lanes(0, data, strobe);
        inval_due_ = true;
        inval_ctx_ = word & JV_LSU_TLB_INVAL_CTX_MASK;
        inval_page_ = (word & JV_LSU_TLB_INVAL_PAGE) != 0;
        inval_vpn_ = (uint64_t(model_.vpn_hi) << 32) | model_.vpn_lo;
      } else if (addr >= JV_LSU_CTX_BASE) {
        int c = int((addr - JV_LSU_CTX_BASE) / JV_LSU_CTX_STRIDE);
        uint32_t off = (addr - JV_LSU_CTX_BASE) % JV_LSU_CTX_STRIDE;
        if (off == JV_LSU_REG_ERROR) {
          model_.error[c] &= ~lanes(0, data, strobe);
          if (!(model_.error[c] & (JV_LSU_ERROR_WRITE | JV_LSU_ERROR_WRITE_LOOKUP))) clear_info[c] = true;
        }
      }
    }
    for (int c = 0; c < kCtx; ++c) {
      if (clear_info[c]) model_.info_valid[c] = false;
      if ((top_->err_overflow >> c) & 1) model_.error[c] |= JV_LSU_ERROR_OVERFLOW;
      if ((top_->err_index >> c) & 1) model_.error[c] |= JV_LSU_ERROR_INDEX;
      if ((top_->err_store_proto >> c) & 1) model_.error[c] |= 0x10;
      // a write response and a lookup failure of one context in one cycle:
      // the write response is the first failure
      if (top_->err_write_valid && int(top_->err_write_ctx) == c) {
        model_.error[c] |= JV_LSU_ERROR_WRITE;
        if (!model_.info_valid[c]) {
          model_.info_valid[c] = true;
          model_.info_virtual[c] = false;
          model_.info_tag[c] = top_->err_write_tag;
          model_.info_addr[c] = top_->err_write_addr;
        }
      }
      if (top_->err_lookup_valid && int(top_->err_lookup_ctx) == c) {
        model_.error[c] |= JV_LSU_ERROR_WRITE_LOOKUP;
        if (!model_.info_valid[c]) {
          model_.info_valid[c] = true;
          model_.info_virtual[c] = true;
          model_.info_tag[c] = top_->err_lookup_tag;
          model_.info_addr[c] = top_->err_lookup_addr;
        }
      }
      unsigned ev[kCounters] = {top_->ev_load_op,   top_->ev_store_op, top_->ev_read_beat,
                                top_->ev_write_beat, top_->ev_tlb_miss, top_->ev_hazard};
      for (int k = 0; k < kCounters; ++k) model_.counter[c][k] += (ev[k] >> c) & 1;
    }
    tick();
  }

  std::string name_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> vctx_;
  std::unique_ptr<Vjv_lsu_csr> top_;
  Model model_;
  int phase_ = 0;
  bool inval_due_ = false;
  unsigned inval_ctx_ = 0;
  bool inval_page_ = false;
  uint64_t inval_vpn_ = 0;
  uint64_t now_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char *name;
    int cycles, error_pct, reset_pm;
  } cases[] = {
      {"registers", 20000, 0, 0},
      {"errors_and_clears", 40000, 3, 0},
      {"reset_in_traffic", 20000, 5, 2},
  };
  int passed = 0, failed = 0;
  uint32_t seed = 31;
  for (const Case &k : cases) {
    Bench bench(seed++);
    int errors = bench.run(k.name, k.cycles, k.error_pct, k.reset_pm);
    std::printf("%s %s: %d reads, %d writes, %d slverr, %d invalidations\n", errors ? "FAIL" : "PASS",
                k.name, bench.reads_, bench.writes_, bench.slverrs_, bench.invals_);
    errors ? ++failed : ++passed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
