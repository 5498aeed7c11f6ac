#include "tb_env.h"

using namespace tb;

namespace {

const unsigned kRoundingModes[6] = {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM, RM_DYN};

// fp32 words with exponent fields 100 to 150, about one in ten with 254, so that many convert and FMA sources are
// predicted to overflow while few results do
Vec512 port_data(Rng& r) {
  Vec512 v;
  for (int i = 0; i < 16; i++) {
    unsigned exponent = r.chance(0.1) ? 254u : unsigned(r.range(100, 150));
    unsigned sign = r.below(2);
    v.w[i] = sign << 31 | exponent << 23 | unsigned(r.next() & 0x7fffff);
  }
  return v;
}

// fp32 words whose two halves are also bf16 values with fields 100 to 150, so that no product overflows in
// either format
Vec512 operand_data(Rng& r) {
  Vec512 v;
  for (int i = 0; i < 16; i++) {
    unsigned half[2];
    for (unsigned& h : half) h = r.below(2) << 15 | unsigned(r.range(100, 150)) << 7 | r.below(128);
    v.w[i] = half[1] << 16 | half[0];
  }
  return v;
}

// one ST in eight, otherwise CVT.N or an FMA op in equal parts
ScriptOp port_op(Rng& r) {
  unsigned rm = kRoundingModes[r.below(6)];
  if (r.below(8) == 0) return store(r.below(32));
  if (r.below(2)) {
    unsigned vd = r.below(32);
    unsigned va = 2 * r.below(16);
    return cvt_n(vd, va, rm);
  }
  if (r.below(2)) {
    unsigned vd = r.below(32), va = r.below(32), vb = r.below(32), vc = r.below(32);
    return fma_vv(vd, va, vb, vc, rm);
  }
  unsigned vd = 2 * r.below(16), va = r.below(32), vb = r.below(32), vc = 2 * r.below(16);
  return fmaw_vv(vd, va, vb, vc, rm);
}

// convert sources as above, with about one word in twelve at or above 0x7F7F8000 in magnitude, which overflows
// bf16 under RNE, RMM and one of RUP and RDN, so that convert contexts trap often
Vec512 cvt_source_data(Rng& r) {
  Vec512 v = port_data(r);
  for (uint32_t& word : v.w)
    if (r.chance(0.08)) word = (word & 0x80000000u) | 0x7f7f8000u | unsigned(r.below(0x8000));
  return v;
}

// registers of the split stimulus: product operands, accumulators, convert sources written only by loads, so
// that every convert reads the register file, and convert results. FMA operands and convert sources are taken
// from banks 0 and 1, so that most FMA ops meet the converts' banks.
constexpr unsigned kOperands = 0;
constexpr unsigned kAccumulators = 8;
constexpr unsigned kCvtSources = 16;
constexpr unsigned kCvtResults = 24;

// a register of a group of eight that sits in bank 0 or 1, where the convert sources are too
unsigned low_bank(Rng& r, unsigned base) {
  unsigned i = r.below(4);
  return base + (i & 1) + 4 * (i >> 1);
}

ScriptOp loaded(ScriptOp s, const Vec512& data) {
  s.has_data = true;
  s.data = data;
  return s;
}

// an STX or LDX whose index register is any register, an odd pair base being illegal for the .H forms
ScriptOp indexed_op(Rng& r, bool is_store, unsigned reg) {
  bool pair = r.below(2);
  unsigned opcode = is_store ? (pair ? OPC_STX_H : OPC_STX_W) : (pair ? OPC_LDX_H : OPC_LDX_W);
  unsigned vb = pair ? 2 * r.below(16) : r.below(32);
  return mem_op(opcode, reg, vb);
}

// trap-enabled FMA stream on accumulators with fields of 254, so every op is predicted and marked; one op in
// sixteen takes an accumulator as a product operand and mostly overflows
ScriptOp fma_context_op(Rng& r) {
  unsigned rm = kRoundingModes[r.below(6)];
  unsigned pick = r.below(16);
  if (pick < 2) return store(r.below(32));
  if (pick == 2) return indexed_op(r, true, r.below(32));
  if (pick == 3) {
    ScriptOp s = indexed_op(r, false, low_bank(r, kOperands));
    return loaded(s, operand_data(r));
  }
  unsigned va = low_bank(r, kOperands), vb = low_bank(r, kOperands);
  if (r.below(16) == 0) {
    unsigned vd = low_bank(r, kAccumulators), big = low_bank(r, kAccumulators), vc = low_bank(r, kAccumulators);
    return fma_vv(vd, big, vb, vc, rm);
  }
  if (r.below(2)) {
    unsigned vd = low_bank(r, kAccumulators), vc = low_bank(r, kAccumulators);
    return fma_vv(vd, va, vb, vc, rm);
  }
  unsigned vd = kAccumulators + 4 * r.below(2), vc = kAccumulators + 4 * r.below(2);
  return fmaw_vv(vd, va, vb, vc, rm);
}

// CVT.N stream from loaded pairs that are mostly predicted to overflow, with loads that refresh them, stores,
// indexed ops and FMA ops of ordinary data that keep the slot busy
ScriptOp cvt_context_op(Rng& r) {
  unsigned rm = kRoundingModes[r.below(6)];
  unsigned pick = r.below(32);
  if (pick < 4) return store(r.below(32));
  if (pick == 4) return indexed_op(r, true, r.below(32));
  if (pick == 5) {
    ScriptOp s = indexed_op(r, false, low_bank(r, kCvtSources));
    return loaded(s, cvt_source_data(r));
  }
  if (pick == 6) {
    unsigned vd = low_bank(r, kCvtSources);
    return load(vd, cvt_source_data(r));
  }
  if (pick < 11) {
    // all three sources in one bank, so the op holds the slot for three read cycles
    unsigned bank = r.below(2);
    unsigned vd = low_bank(r, kAccumulators), va = kOperands + bank + 4 * r.below(2);
    unsigned vb = kOperands + bank + 4 * r.below(2), vc = kAccumulators + bank + 4 * r.below(2);
    return fma_vv(vd, va, vb, vc, rm);
  }
  unsigned vd = low_bank(r, kCvtResults), va = kCvtSources + 4 * r.below(2);
  return cvt_n(vd, va, rm);
}

struct PortCase {
  unsigned weight[4];
  int ops;     // per core
  bool split;  // FMA contexts and convert contexts with their own register sets, and memory ops
  unsigned fma_contexts;  // split: the FMA contexts, or 0 for every other context from the seed on
};

// random registers give most ops bank conflicts, for which the trap-latency bound has stated misses and tests of
// its own, so these runs check data, flags and trap records only
void run_port_case(Env& e, const PortCase& k) {
  Rng r(mix_hash(e.seed, k.split ? 0x9018 : 0x9017));
  e.check_trap_latency = false;
  bool fma_role[kCtx];
  for (int c = 0; c < kCtx; c++) {
    fma_role[c] = k.split && (k.fma_contexts ? (k.fma_contexts >> c) & 1 : (c + e.seed) % 2 == 0);
    e.set_ctrl(c, k.weight[c], true, RM_RNE);
    e.core[c].cfg.write_prob = k.split ? 1.0 : 0.5 + 0.5 * double(r.below(101)) / 100.0;
    e.core[c].cfg.see_delay = 0;
    e.core[c].cfg.ack_delay_min = 0;
    e.core[c].cfg.ack_delay_max = 5;
    for (int reg = 0; reg < kArchRegs; reg++) {
      bool operand = k.split && (reg < int(kAccumulators) || (!fma_role[c] && reg < int(kCvtSources)));
      bool source = k.split && reg >= int(kCvtSources) && reg < int(kCvtResults);
      e.push(c, load(unsigned(reg), operand ? operand_data(r) : source ? cvt_source_data(r) : port_data(r)));
    }
  }
  e.drain();

  int64_t start = e.cycle;
  for (int c = 0; c < kCtx; c++) {
    int ops = fma_role[c] ? k.ops / 2 : k.ops;
    for (int i = 0; i < ops; i++)
      e.push(c, !k.split ? port_op(r) : fma_role[c] ? fma_context_op(r) : cvt_context_op(r));
  }
  e.drain();
  e.measure("weights %u:%u:%u:%u, ops from cycle %lld to %lld; write probability %.2f %.2f %.2f %.2f", k.weight[0],
            k.weight[1], k.weight[2], k.weight[3], (long long)start, (long long)e.cycle, e.core[0].cfg.write_prob,
            e.core[1 % kCtx].cfg.write_prob, e.core[2 % kCtx].cfg.write_prob, e.core[3 % kCtx].cfg.write_prob);
  int64_t traps = 0;
  for (int c = 0; c < kCtx; c++) traps += e.traps[c];
  e.measure("traps %lld, committed words compared with the model %lld", (long long)traps,
            (long long)e.committed_words);
  e.measure("urgent convert groups %lld, %lld of them beside another context's waiting oldest FMA op on their bank; "
            "FMA ops oldest for eight cycles before their first group %lld",
            (long long)e.urgent_cvt_groups, (long long)e.urgent_cvt_meets, (long long)e.urgent_fma_ops);
  if (traps == 0) e.error("no trap was taken, so no convert op was urgent");
  if (k.split) {
    if (e.urgent_cvt_groups == 0 || e.urgent_fma_ops == 0)
      e.error("no urgent convert group or no FMA op oldest for eight cycles");
    if (e.index_checked == 0) e.error("no indexed op retired with its packet compared");
  }
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, k.weight[c], false, RM_RNE);
  e.dump_regs();
  e.final_checks();
}

// a due FMA op and an urgent convert group of another context that read one bank half in one cycle
void test_read_port_share(Env& e) { run_port_case(e, {{1, 1, 1, 1}, 2000, false, 0}); }

void test_read_port_share_4211(Env& e) { run_port_case(e, {{4, 2, 1, 1}, 2000, false, 0}); }

// urgent FMA ops of trap-enabled contexts against urgent CVT.N groups, store reads and index reads of the others
void test_read_port_urgent_fma(Env& e) { run_port_case(e, {{1, 1, 1, 1}, 1000, true, 0}); }

void test_read_port_urgent_fma_4211(Env& e) { run_port_case(e, {{4, 2, 1, 1}, 1000, true, 0xc}); }

const TestRegistrar kPortTests[] = {
    {"read_port_share", test_read_port_share},
    {"read_port_share_4211", test_read_port_share_4211},
    {"read_port_urgent_fma", test_read_port_urgent_fma},
    {"read_port_urgent_fma_4211", test_read_port_urgent_fma_4211},
};

}  // namespace
