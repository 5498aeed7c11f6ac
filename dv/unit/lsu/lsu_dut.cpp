#include <memory>

#include "Vjv_lsu.h"
#include "lsu_bench.h"
#include "verilated.h"

namespace lsutb {
namespace {

constexpr int kOpcodeW = 5;
constexpr int kTagW = 8;
constexpr int kMarkW = 2;

constexpr unsigned kOpcLd = 6;
constexpr unsigned kOpcSt = 7;
constexpr unsigned kOpcMemBit = 8;
constexpr unsigned kOpcIndexedBit = 4;
constexpr unsigned kOpcStoreBit = 2;
constexpr unsigned kOpcWordBit = 1;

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

unsigned opcode_of(const MemOp& op) {
  if (op.mode == Mode::kUnit) return op.kind == Kind::kStore ? kOpcSt : kOpcLd;
  return kOpcMemBit | (op.mode == Mode::kIndexed ? kOpcIndexedBit : 0) |
         (op.kind == Kind::kStore ? kOpcStoreBit : 0) | (op.word ? kOpcWordBit : 0);
}

class VerilatedLsu : public Dut {
 public:
  explicit VerilatedLsu(uint64_t seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->fatalOnError(false);
    context_->errorLimit(1 << 30);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    top_ = std::make_unique<Vjv_lsu>(context_.get(), "top");
    start_ = context_->errorCount();
  }

  void apply(const Drive& in) override {
    Vjv_lsu& t = *top_;
    t.rst_n = in.rst_n;
    t.req_wr_en = 0;
    t.req_mark = 0;
    t.retire_valid = 0;
    t.retire_store = 0;
    t.trap_valid = 0;
    t.trap_ack = 0;
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      const MemOp& op = in.req_op[ctx];
      put_bits(t.req_wr_en, ctx, 1, in.req_wr_en[ctx]);
      put_bits(t.req_opcode, kOpcodeW * ctx, kOpcodeW, opcode_of(op));
      put_bits(t.req_tag, kTagW * ctx, kTagW, in.req_tag[ctx]);
      put_bits(t.req_base, 48 * ctx, 48, op.base);
      put_bits(t.req_stride, 32 * ctx, 32, static_cast<uint32_t>(op.stride));
      put_bits(t.req_mark, kMarkW * ctx, kMarkW, in.req_mark[ctx]);
      put_bits(t.retire_valid, ctx, 1, in.retire_valid[ctx]);
      put_bits(t.retire_store, ctx, 1, in.retire_store[ctx]);
      put_bits(t.trap_valid, ctx, 1, in.trap_valid[ctx]);
      put_bits(t.trap_ack, ctx, 1, in.trap_ack[ctx]);
    }

    t.s_axis_index_tvalid = in.index_valid;
    put_beat(t.s_axis_index_tdata, in.index_data);
    t.s_axis_index_tid = in.index_id;
    t.s_axis_index_tlast = in.index_last;
    t.s_axis_index_tuser = in.index_void;
    t.m_axis_check_tready = in.check_ready;
    t.m_axis_load_tready = in.load_ready;
    t.s_axis_store_tvalid = in.store_valid;
    put_beat(t.s_axis_store_tdata, in.store_data);
    t.s_axis_store_tid = in.store_id;
    t.s_axis_store_tlast = in.store_last;

    t.m_axi_arready = in.arready;
    t.m_axi_rvalid = in.rvalid;
    put_beat(t.m_axi_rdata, in.rdata);
    t.m_axi_rid = in.rid;
    t.m_axi_rresp = in.rresp;
    t.m_axi_rlast = in.rlast;
    t.m_axi_awready = in.awready;
    t.m_axi_wready = in.wready;
    t.m_axi_bvalid = in.bvalid;
    t.m_axi_bid = in.bid;
    t.m_axi_bresp = in.bresp;

    t.walk_req_ready = in.walk_req_ready;
    t.walk_rsp_valid = in.walk_rsp_valid;
    t.walk_rsp_tag = static_cast<uint8_t>((in.walk_rsp_ctx << 1) | in.walk_rsp_port);
    t.walk_rsp_ppn = static_cast<uint32_t>(in.walk_rsp_ppn);
    t.walk_rsp_read = in.walk_rsp_read;
    t.walk_rsp_write = in.walk_rsp_write;
    t.walk_rsp_nomap = in.walk_rsp_nomap;

    t.s_apb_psel = in.psel;
    t.s_apb_penable = in.penable;
    t.s_apb_pwrite = in.pwrite;
    t.s_apb_paddr = in.paddr;
    t.s_apb_pwdata = in.pwdata;
    t.s_apb_pstrb = in.pstrb;
    t.s_apb_pprot = 0;
  }

  void eval() override { top_->eval(); }

  void sample(Sample* out) override {
    const Vjv_lsu& t = *top_;
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      out->afull[ctx] = (t.req_afull >> ctx) & 1;
      out->full[ctx] = (t.req_full >> ctx) & 1;
      out->index_credit[ctx] = (t.index_credit >> ctx) & 1;
    }
    out->index_ready = t.s_axis_index_tready;
    out->check_valid = t.m_axis_check_tvalid;
    out->check_mask = t.m_axis_check_tdata;
    out->check_id = t.m_axis_check_tid;
    out->load_valid = t.m_axis_load_tvalid;
    out->load_data = get_beat(t.m_axis_load_tdata);
    out->load_id = t.m_axis_load_tid;
    out->load_last = t.m_axis_load_tlast;
    out->load_user = t.m_axis_load_tuser;
    out->store_ready = t.s_axis_store_tready;

    out->arvalid = t.m_axi_arvalid;
    out->araddr = t.m_axi_araddr;
    out->arlen = t.m_axi_arlen;
    out->arsize = t.m_axi_arsize;
    out->arburst = t.m_axi_arburst;
    out->arid = t.m_axi_arid;
    out->arlock = t.m_axi_arlock;
    out->arcache = t.m_axi_arcache;
    out->arprot = t.m_axi_arprot;
    out->rready = t.m_axi_rready;
    out->awvalid = t.m_axi_awvalid;
    out->awaddr = t.m_axi_awaddr;
    out->awlen = t.m_axi_awlen;
    out->awsize = t.m_axi_awsize;
    out->awburst = t.m_axi_awburst;
    out->awid = t.m_axi_awid;
    out->awlock = t.m_axi_awlock;
    out->awcache = t.m_axi_awcache;
    out->awprot = t.m_axi_awprot;
    out->wvalid = t.m_axi_wvalid;
    out->wdata = get_beat(t.m_axi_wdata);
    out->wstrb = t.m_axi_wstrb;
    out->wlast = t.m_axi_wlast;
    out->bready = t.m_axi_bready;

    out->walk_req_valid = t.walk_req_valid;
    out->walk_req_ctx = (t.walk_req_tag >> 1) & 3;
    out->walk_req_port = t.walk_req_tag & 1;
    out->walk_req_vpn = t.walk_req_vpn;
    out->walk_rsp_ready = true;

    out->pready = t.s_apb_pready;
    out->prdata = t.s_apb_prdata;
    out->pslverr = t.s_apb_pslverr;
    out->irq = t.irq;
  }

  void clock() override {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
  }

  uint64_t assertion_errors() override { return context_->errorCount() - start_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vjv_lsu> top_;
  uint64_t start_ = 0;
};

}  // namespace

std::unique_ptr<Dut> make_dut(uint64_t seed) { return std::make_unique<VerilatedLsu>(seed); }

}  // namespace lsutb
