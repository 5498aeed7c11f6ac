#include <memory>

#include "Vjv_lsu.h"
#include "lsu_bench.h"
#include "lsu_ports.h"
#include "verilated.h"

namespace lsutb {
namespace {

constexpr int kOpcodeW = 5;
constexpr int kTagW = 8;
constexpr int kMarkW = 2;

using jv::env::get_beat;
using jv::env::opcode_of;
using jv::env::put_beat;
using jv::env::put_bits;

class VerilatedLsu : public Dut {
 public:
  explicit VerilatedLsu(uint64_t seed) : dut_(seed, 0, nullptr) {}

  void apply(const Drive& in) override {
    Vjv_lsu& t = dut_.top();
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

    jv::env::apply_memory_ports(t, in.axi, in.walk, in.apb);
  }

  void eval() override { dut_.eval(); }

  void sample(Sample* out) override {
    const Vjv_lsu& t = dut_.top();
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

    jv::env::sample_memory_ports(t, &out->axi, &out->walk, &out->apb);
    out->irq = t.irq;
  }

  void clock() override { dut_.clock(); }
  uint64_t assertion_errors() override { return dut_.errors(); }

 private:
  jv::env::VerilatedTop<Vjv_lsu> dut_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(uint64_t seed) { return std::make_unique<VerilatedLsu>(seed); }

}  // namespace lsutb
