#pragma once
#include <memory>

#include "lsu_env.h"
#include "verilated.h"

namespace jv {
namespace env {

// a Verilated top in its own context, random initial state from the seed, assertions counted
// rather than fatal
template <typename Top>
class VerilatedTop {
 public:
  VerilatedTop(uint64_t seed, int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->fatalOnError(false);
    context_->errorLimit(1 << 30);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    if (argv) context_->commandArgs(argc, argv);
    top_ = std::make_unique<Top>(context_.get(), "top");
    start_ = context_->errorCount();
  }

  Top& top() { return *top_; }
  const Top& top() const { return *top_; }
  void eval() { top_->eval(); }

  void clock() {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
  }

  uint64_t errors() const { return context_->errorCount() - start_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  uint64_t start_ = 0;
};

// port adapters; both tops name their AXI4, walk and APB ports alike
template <size_t N>
void put_beat(VlWide<N>& wide, const Beat& beat) {
  for (int word = 0; word < kBeatWords; ++word) wide[word] = beat.word[word];
}

template <size_t N>
Beat get_beat(const VlWide<N>& wide) {
  Beat beat{};
  for (int word = 0; word < kBeatWords; ++word) beat.word[word] = wide[word];
  return beat;
}

template <size_t N>
void put_bits(VlWide<N>& wide, int lo, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lo + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      wide[pos / 32] |= mask;
    } else {
      wide[pos / 32] &= ~mask;
    }
  }
}

template <typename T>
void put_bits(T& word, int lo, int width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1)) << lo;
  word = static_cast<T>((static_cast<uint64_t>(word) & ~mask) | ((value << lo) & mask));
}

template <typename Top>
void apply_memory_ports(Top& t, const AxiIn& axi, const WalkIn& walk, const ApbIn& apb) {
  t.m_axi_arready = axi.arready;
  t.m_axi_rvalid = axi.rvalid;
  put_beat(t.m_axi_rdata, axi.rdata);
  t.m_axi_rid = axi.rid;
  t.m_axi_rresp = axi.rresp;
  t.m_axi_rlast = axi.rlast;
  t.m_axi_awready = axi.awready;
  t.m_axi_wready = axi.wready;
  t.m_axi_bvalid = axi.bvalid;
  t.m_axi_bid = axi.bid;
  t.m_axi_bresp = axi.bresp;

  t.walk_req_ready = walk.req_ready;
  t.walk_rsp_valid = walk.rsp_valid;
  t.walk_rsp_tag = static_cast<uint8_t>((walk.rsp_ctx << 1) | walk.rsp_port);
  t.walk_rsp_ppn = static_cast<uint32_t>(walk.rsp_ppn);
  t.walk_rsp_read = walk.rsp_read;
  t.walk_rsp_write = walk.rsp_write;
  t.walk_rsp_nomap = walk.rsp_nomap;

  t.s_apb_psel = apb.psel;
  t.s_apb_penable = apb.penable;
  t.s_apb_pwrite = apb.pwrite;
  t.s_apb_paddr = apb.paddr;
  t.s_apb_pwdata = apb.pwdata;
  t.s_apb_pstrb = apb.pstrb;
  t.s_apb_pprot = 0;
}

template <typename Top>
void sample_memory_ports(const Top& t, AxiOut* axi, WalkOut* walk, ApbOut* apb) {
  axi->arvalid = t.m_axi_arvalid;
  axi->araddr = t.m_axi_araddr;
  axi->arlen = t.m_axi_arlen;
  axi->arsize = t.m_axi_arsize;
  axi->arburst = t.m_axi_arburst;
  axi->arid = t.m_axi_arid;
  axi->arlock = t.m_axi_arlock;
  axi->arcache = t.m_axi_arcache;
  axi->arprot = t.m_axi_arprot;
  axi->rready = t.m_axi_rready;
  axi->awvalid = t.m_axi_awvalid;
  axi->awaddr = t.m_axi_awaddr;
  axi->awlen = t.m_axi_awlen;
  axi->awsize = t.m_axi_awsize;
  axi->awburst = t.m_axi_awburst;
  axi->awid = t.m_axi_awid;
  axi->awlock = t.m_axi_awlock;
  axi->awcache = t.m_axi_awcache;
  axi->awprot = t.m_axi_awprot;
  axi->wvalid = t.m_axi_wvalid;
  axi->wdata = get_beat(t.m_axi_wdata);
  axi->wstrb = t.m_axi_wstrb;
  axi->wlast = t.m_axi_wlast;
  axi->bready = t.m_axi_bready;

  walk->req_valid = t.walk_req_valid;
  walk->req_ctx = (t.walk_req_tag >> 1) & 3;
  walk->req_port = t.walk_req_tag & 1;
  walk->req_vpn = t.walk_req_vpn;

  apb->pready = t.s_apb_pready;
  apb->prdata = t.s_apb_prdata;
  apb->pslverr = t.s_apb_pslverr;
}

}  // namespace env
}  // namespace jv
