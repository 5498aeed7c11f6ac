#include "Vjv_cluster.h"
#include "Vjv_cluster__Dpi.h"
#include "cluster_bench.h"
#include "lsu_ports.h"
#include "verilated.h"

namespace cltb {

Inner& inner_edge() {
  static Inner edge;
  return edge;
}

namespace {

int g_argc = 0;
char** g_argv = nullptr;
constexpr int kOpBits = 52;
constexpr int kBaseBits = 48;
constexpr int kStrideBits = 32;
constexpr int kTagBits = 8;
constexpr int kCauseBits = 2;
constexpr int kElementBits = 5;
constexpr int kFlagBits = 5;

using jv::env::put_bits;

template <size_t N>
uint32_t get_bits(const VlWide<N>& wide, int lo, int width) {
  uint32_t value = 0;
  for (int bit = 0; bit < width; ++bit) value |= ((wide[(lo + bit) / 32] >> ((lo + bit) % 32)) & 1u) << bit;
  return value;
}

template <typename T>
uint32_t get_bits(const T& word, int lo, int width) {
  return static_cast<uint32_t>((static_cast<uint64_t>(word) >> lo) & ((uint64_t{1} << width) - 1));
}

class VerilatedCluster : public Dut {
 public:
  explicit VerilatedCluster(uint64_t seed) : dut_(seed, g_argc, g_argv) {}

  void apply(const Drive& in) override {
    Vjv_cluster& t = dut_.top();
    t.rst_n = in.rst_n;
    t.issue_wr_en = 0;
    t.trap_ack = 0;
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      put_bits(t.issue_wr_en, ctx, 1, in.wr_en[ctx]);
      put_bits(t.issue_op, kOpBits * ctx, kOpBits, in.op[ctx]);
      put_bits(t.issue_base, kBaseBits * ctx, kBaseBits, in.base[ctx]);
      put_bits(t.issue_stride, kStrideBits * ctx, kStrideBits, in.stride[ctx]);
      put_bits(t.trap_ack, ctx, 1, in.trap_ack[ctx]);
    }
    jv::env::apply_memory_ports(t, in.axi, in.walk, in.apb);
  }

  void eval() override { dut_.eval(); }

  void sample(Sample* out) override {
    const Vjv_cluster& t = dut_.top();
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      out->afull[ctx] = get_bits(t.issue_afull, ctx, 1);
      out->trap_valid[ctx] = get_bits(t.trap_valid, ctx, 1);
      out->trap_cause[ctx] = get_bits(t.trap_cause, kCauseBits * ctx, kCauseBits);
      out->trap_tag[ctx] = get_bits(t.trap_tag, kTagBits * ctx, kTagBits);
      out->trap_element[ctx] = get_bits(t.trap_element, kElementBits * ctx, kElementBits);
      out->trap_flags[ctx] = get_bits(t.trap_flags, kFlagBits * ctx, kFlagBits);
      out->retire_valid[ctx] = get_bits(t.retire_valid, ctx, 1);
      out->retire_tag[ctx] = get_bits(t.retire_tag, kTagBits * ctx, kTagBits);
      out->retire_flags[ctx] = get_bits(t.retire_flags, kFlagBits * ctx, kFlagBits);
    }
    jv::env::sample_memory_ports(t, &out->axi, &out->walk, &out->apb);
    out->irq = t.irq;
  }

  void clock() override { dut_.clock(); }
  uint64_t assertion_errors() override { return dut_.errors(); }

 private:
  jv::env::VerilatedTop<Vjv_cluster> dut_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(uint64_t seed) { return std::make_unique<VerilatedCluster>(seed); }

void command_args(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
}

}  // namespace cltb

// bound monitors of the ports between the blocks, called at every clock edge outside reset

void jv_cluster_top_edge(int wr_en, int mark, int load_valid, int load_ready, const svBitVecVal* load_data, int load_ctx,
                         int load_last, int load_user, int check_valid, int check_ready, int check_mask, int check_ctx,
                         int store_valid, int store_ready, int store_ctx, int index_valid, int index_ready,
                         int index_ctx, int index_last, int index_void, int credit) {
  cltb::Inner& edge = cltb::inner_edge();
  edge.top_seen = true;
  edge.wr_en = static_cast<unsigned>(wr_en);
  edge.mark = static_cast<unsigned>(mark);
  edge.load = load_valid && load_ready;
  for (int word = 0; word < jv::env::kBeatWords; ++word) edge.load_data.word[word] = load_data[word];
  edge.load_ctx = load_ctx;
  edge.load_last = load_last != 0;
  edge.load_user = static_cast<uint32_t>(load_user);
  edge.check = check_valid && check_ready;
  edge.check_mask = static_cast<uint32_t>(check_mask);
  edge.check_ctx = check_ctx;
  edge.store = store_valid && store_ready;
  edge.store_ctx = store_ctx;
  edge.index = index_valid && index_ready;
  edge.index_ctx = index_ctx;
  edge.index_last = index_last != 0;
  edge.index_void = index_void != 0;
  edge.credit = static_cast<unsigned>(credit);
}

void jv_cluster_lsu_edge(int wr_en, int full, int afull) {
  cltb::Inner& edge = cltb::inner_edge();
  edge.lsu_seen = true;
  edge.req_wr_en = static_cast<unsigned>(wr_en);
  edge.req_full = static_cast<unsigned>(full);
  edge.req_afull = static_cast<unsigned>(afull);
}
