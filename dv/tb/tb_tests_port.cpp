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

// a due FMA op and an urgent convert group of another context that read one bank half in one cycle
void test_read_port_share(Env& e) {
  Rng r(mix_hash(e.seed, 0x9017));
  // random registers give most ops bank conflicts, for which the trap-latency bound has stated misses and tests of
  // its own, so this run checks data, flags and trap records only
  e.check_trap_latency = false;
  for (int c = 0; c < kCtx; c++) {
    e.set_ctrl(c, 1, true, RM_RNE);
    e.core[c].cfg.write_prob = 0.5 + 0.5 * double(r.below(101)) / 100.0;
    e.core[c].cfg.see_delay = 0;
    e.core[c].cfg.ack_delay_min = 0;
    e.core[c].cfg.ack_delay_max = 5;
    for (int reg = 0; reg < kArchRegs; reg++) e.push(c, load(unsigned(reg), port_data(r)));
  }
  e.drain();
  int64_t start = e.cycle;
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < 2000; i++) e.push(c, port_op(r));
  e.drain();
  e.measure("2,000 ops per context from cycle %lld to %lld; write probability %.2f %.2f %.2f %.2f", (long long)start,
            (long long)e.cycle, e.core[0].cfg.write_prob, e.core[1 % kCtx].cfg.write_prob,
            e.core[2 % kCtx].cfg.write_prob, e.core[3 % kCtx].cfg.write_prob);
  int64_t traps = 0;
  for (int c = 0; c < kCtx; c++) traps += e.traps[c];
  e.measure("traps %lld, committed words compared with the model %lld", (long long)traps,
            (long long)e.committed_words);
  if (traps == 0) e.error("no trap was taken, so no convert op was urgent");
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, 1, false, RM_RNE);
  e.dump_regs();
  e.final_checks();
}

const TestRegistrar kPortTests[] = {
    {"read_port_share", test_read_port_share},
};

}  // namespace
