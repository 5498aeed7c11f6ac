#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <vector>

#if __has_include("Vjv_top__Dpi.h")
#include "Vjv_top__Dpi.h"
#endif
#include "jv_regs.h"
#include "tb_env.h"
#include "verilated.h"
#include "verilated_cov.h"

using namespace tb;

// called from the final block of the cover-point checker; generate instances are kept apart
void jv_cov_write(const char* file) {
#if VM_COVERAGE
  VerilatedCovContext* coverage = Verilated::threadContextp()->coveragep();
  coverage->forcePerInstance(true);
  coverage->write(file);
#else
  fprintf(stderr, "%%Error: %s not written, the model was built without coverage\n", file);
#endif
}

namespace {

const unsigned kModes[6] = {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM, RM_DYN};

void init_regs(Env& e, int c) {
  for (int r = 0; r < kArchRegs; r++) e.push(c, load(unsigned(r), gen_vec(e.rng, PROF_NORMAL)));
}

// a move stream that writes bank 0 and reads bank 1
void bank0_moves(Env& e, int c, int count) {
  for (int i = 0; i < count; i++) e.push(c, mov(unsigned(4 * (i % 8)), unsigned(4 * ((i + 3) % 8) + 1)));
}

// bf16 and fp32 operands near 2^64, so that every product lies in [2^128, 1.5 x 2^128)
uint16_t big_bf16(Rng& r) { return uint16_t((r.below(2) << 15) | (191u << 7) | r.below(26)); }

uint32_t big_f32(Rng& r) { return (uint32_t(r.below(2)) << 31) | (191u << 23) | r.below(0x1a0000); }

// an addend of the opposite sign with magnitude in [1.75 x 2^127, max], so the fused sum stays finite
uint32_t cancelling_addend(bool product_negative, Rng& r) {
  return (product_negative ? 0u : 0x80000000u) | (254u << 23) | (0x600000u + r.below(0x200000));
}

bool bf16_negative(uint16_t x) { return (x >> 15) != 0; }

// products beyond the fp32 range whose fused sums are finite, in every op and rounding mode
void test_cov_product_overflow(Env& e) {
  init_regs(e, 0);
  e.drain();
  for (int trial = 0; trial < 12; trial++) {
    unsigned rm = kModes[trial % 6];
    e.set_ctrl(0, 1, true, kModes[(trial + 2) % 5]);
    Vec512 a, b, c0, c1, fa, fb, fc;
    for (int i = 0; i < 32; i++) {
      a.set_bf16(i, big_bf16(e.rng));
      b.set_bf16(i, big_bf16(e.rng));
    }
    uint16_t scalar = big_bf16(e.rng);
    Vec512 vf_c0, vf_c1;
    for (int i = 0; i < 16; i++) {
      c0.w[i] = cancelling_addend(bf16_negative(a.bf16(i)) != bf16_negative(b.bf16(i)), e.rng);
      c1.w[i] = cancelling_addend(bf16_negative(a.bf16(16 + i)) != bf16_negative(b.bf16(16 + i)), e.rng);
      vf_c0.w[i] = cancelling_addend(bf16_negative(a.bf16(i)) != bf16_negative(scalar), e.rng);
      vf_c1.w[i] = cancelling_addend(bf16_negative(a.bf16(16 + i)) != bf16_negative(scalar), e.rng);
      fa.w[i] = big_f32(e.rng);
      fb.w[i] = big_f32(e.rng);
      fc.w[i] = cancelling_addend(((fa.w[i] ^ fb.w[i]) >> 31) != 0, e.rng);
    }
    e.push(0, load(2, a));
    e.push(0, load(3, b));
    e.push(0, load(4, c0));
    e.push(0, load(5, c1));
    e.push(0, load(6, vf_c0));
    e.push(0, load(7, vf_c1));
    e.push(0, load(8, fa));
    e.push(0, load(9, fb));
    e.push(0, load(10, fc));
    e.push(0, fmaw_vv(12, 2, 3, 4, rm));
    e.push(0, fmaw_vf(14, 2, scalar, 6, rm));
    e.push(0, fma_vv(16, 8, 9, 10, rm));
    e.push(0, cvt_n(18, 12, rm));
    e.push(0, store(12));
    e.push(0, store(13));
    e.push(0, store(14));
    e.push(0, store(16));
    e.drain();
  }
  e.measure("overflow traps %lld", (long long)e.traps[0]);
  if (e.traps[0] != 0) e.error("a finite fused sum of an out-of-range product raised OF and trapped");
  e.set_ctrl(0, 1, false, RM_RNE);
  e.dump_regs(1);
  e.final_checks();
}

// load writes held off by a move stream on their bank, so a context's landing area fills
void test_cov_load_backpressure(Env& e) {
  init_regs(e, 0);
  init_regs(e, 1);
  e.drain();
  e.load_gap_prob = 0.0;
  bank0_moves(e, 0, 800);
  e.run(40);
  int64_t before = e.ld_done_count[1];
  for (int i = 0; i < 48; i++) e.push(1, load(unsigned(4 * (i % 8)), gen_vec(e.rng, PROF_NORMAL)));
  e.run_until([&] { return e.ld_done_count[1] >= before + 96; }, 6000, "the loads under the move stream");
  e.measure("load stream stall worst %d cycles, load beat to register write worst %d cycles", e.load_stall_worst,
            e.load_latency_worst);
  if (e.load_stall_worst == 0) e.error("the load stream never stalled, so no landing area filled");
  e.drain();
  e.dump_regs(3);
  e.final_checks();
}

// store reads of a bank that a move stream reads every cycle
void test_cov_store_starvation(Env& e) {
  init_regs(e, 0);
  init_regs(e, 1);
  e.drain();
  bank0_moves(e, 0, 600);
  e.run(40);
  for (int i = 0; i < 24; i++) e.push(1, store(unsigned(4 * (i % 8) + 1)));
  e.run_until([&] { return e.core[1].script.empty() && e.rob_count(1) == 0; }, 4000, "the stores under the move stream");
  bool during = !e.core[0].script.empty();
  e.measure("24 stores done %s the move stream ended", during ? "before" : "after");
  if (!during) e.error("the stores finished only after the move stream, so their reads were starved");
  e.drain();
  e.dump_regs(3);
  e.final_checks();
}

// back-to-back stores whose older store cannot commit while a younger convert result waits
void test_cov_store_pair(Env& e) {
  for (int c = 0; c < 3; c++) init_regs(e, c);
  e.drain();
  bank0_moves(e, 0, 400);
  for (int i = 0; i < 200; i++) {
    unsigned acc = unsigned(4 * (i % 4));
    e.push(1, fmaw_vv(acc, 18u + 4u * unsigned(i % 2), 19u + 4u * unsigned(i % 2), acc));
  }
  e.run(30);
  for (int i = 0; i < 40; i++) {
    e.push(2, store(unsigned(4 * (i % 8) + 1)));
    e.push(2, store(unsigned(4 * ((i + 1) % 8) + 3)));
    e.push(2, mov(unsigned(16 + 4 * (i % 4)), unsigned(2 + 4 * (i % 4))));
    e.push(2, mov(unsigned(18 + 4 * (i % 3)), unsigned(3 + 4 * (i % 4))));
  }
  e.drain();
  e.dump_regs(7);
  e.final_checks();
}

// W1C of ERROR while a stream of loads with TLAST on the wrong beat keeps raising the error
void test_cov_error_clear(Env& e) {
  init_regs(e, 2);
  e.drain();
  const uint32_t error_reg = JV_CTX_REG(2, JV_REG_ERROR);
  e.load_gap_prob = 0.0;
  for (int i = 0; i < 40; i++) {
    ScriptOp l = load(unsigned(i % 32), gen_vec(e.rng, PROF_NORMAL));
    l.wrong_last = true;
    e.push(2, l);
  }
  int clears = 0;
  e.run_until(
      [&] {
        if (e.apb_idle()) {
          e.apb_write(error_reg, JV_ERROR_LDPROTO);
          clears++;
        }
        return e.core[2].script.empty() && e.loads_owed(2) == 0;
      },
      4000, "the loads with TLAST on the wrong beat");
  e.drain();
  e.measure("wrong-TLAST beats %lld, clears written during them %d", (long long)e.ldproto_beats[2], clears);
  if (e.ldproto_beats[2] == 0) e.error("no beat had TLAST on the wrong beat");
  e.apb_write_wait(error_reg, JV_ERROR_MASK);
  uint32_t after = e.apb_read_wait(error_reg);
  if (after != 0) e.error("ERROR is %08x after a clear with no new error, expected 0", after);
  e.dump_regs(4);
  e.final_checks();
}

// per-op latency of an FMA stream at its share, with the move flood of another context on the bank
// its results go to, or with that context idle
std::vector<int64_t> paced_latencies(Env& e, bool flood) {
  static const unsigned dest[4] = {16, 20, 24, 28};
  static const unsigned source[4] = {26, 27, 30, 31};
  const int ops = 80;
  const int period = 8;
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0x7a1));
  init_regs(e, 0);
  init_regs(e, 1);
  e.drain();
  int64_t start = e.cycle + 40;
  if (flood)
    for (int i = 0; i < 1500; i++) e.push(0, mov(dest[i % 4], source[(i / 4) % 4]));
  for (int i = 0; i < ops; i++) {
    unsigned acc = unsigned(4 * (i % 4));
    ScriptOp op = fmaw_vv(acc, 18u + 4u * unsigned(i % 2), 19u + 4u * unsigned(i % 2), acc);
    op.at = start + int64_t(period) * i;
    e.push(1, op);
  }
  e.retire_cycles[1].clear();
  int64_t late = e.late_writes;
  e.run_until([&] { return e.retire_cycles[1].size() >= size_t(ops); }, 40000, "the paced FMA stream");
  if (e.late_writes != late) e.error("an op of the paced stream could not be written in its planned cycle");
  std::vector<int64_t> latency;
  for (size_t i = 0; i < e.retire_cycles[1].size() && i < size_t(ops); i++)
    latency.push_back(e.retire_cycles[1][i] - (start + int64_t(period) * int64_t(i)));
  e.core[0].script.clear();
  e.drain();
  e.dump_regs(3);
  e.final_checks();
  return latency;
}

// a move flood whose sources sit in the banks of the FMA stream's va and vb, and whose results go to the
// bank of its accumulators
void test_cov_convert_flood(Env& e) {
  std::vector<int64_t> idle = paced_latencies(e, false);
  std::vector<int64_t> flood = paced_latencies(e, true);
  int64_t idle_worst = idle.empty() ? 0 : *std::max_element(idle.begin(), idle.end());
  int64_t flood_worst = flood.empty() ? 0 : *std::max_element(flood.begin(), flood.end());
  e.measure("write to retire of the paced FMA stream: worst %lld cycles alone, %lld under the move flood",
            (long long)idle_worst, (long long)flood_worst);
  if (idle.size() != flood.size() || idle.empty()) e.error("the paced stream did not retire in both runs");
  if (flood_worst > idle_worst + 8)
    e.error("the move flood of another context delayed an op at its share by %lld cycles, more than 8",
            (long long)(flood_worst - idle_worst));
}

// a move flood that reads the operand banks of one FMAW stream and a load stream that writes bank 0, while a
// second FMAW stream on banks 2 and 3 keeps the credit replenishing, so the held-off context's credit saturates
void test_cov_bank_pressure(Env& e) {
  static const unsigned dest[4] = {16, 20, 24, 28};
  static const unsigned source[4] = {26, 27, 30, 31};
  for (int c = 0; c < kCtx; c++) init_regs(e, c);
  e.drain();
  e.load_gap_prob = 0.0;
  for (int i = 0; i < 1200; i++) e.push(0, mov(dest[i % 4], source[(i / 4) % 4]));
  for (int i = 0; i < 150; i++) {
    unsigned acc = unsigned(4 * (i % 4));
    e.push(1, fmaw_vv(acc, 18u + 4u * unsigned(i % 2), 19u + 4u * unsigned(i % 2), acc));
  }
  for (int i = 0; i < 600; i++) {
    unsigned acc = unsigned(2 + 4 * (i % 4));
    e.push(2, fmaw_vv(acc, 16u + 4u * unsigned(i % 2), 17u + 4u * unsigned(i % 2), acc));
  }
  for (int i = 0; i < 120; i++) e.push(3, load(unsigned(4 * (i % 8)), gen_vec(e.rng, PROF_NORMAL)));
  e.drain();
  e.measure("FMA slots: ctx 1 %lld, ctx 2 %lld; load beat to register write worst %d cycles",
            (long long)e.fma_slots[1], (long long)e.fma_slots[2], e.load_latency_worst);
  if (e.retired[1] == 0 || e.retired[2] == 0 || e.retired[3] == 0) e.error("a stream retired nothing");
  e.dump_regs();
  e.final_checks();
}

TestRegistrar register_product_overflow("cov_product_overflow", test_cov_product_overflow);
TestRegistrar register_load_backpressure("cov_load_backpressure", test_cov_load_backpressure);
TestRegistrar register_store_starvation("cov_store_starvation", test_cov_store_starvation);
TestRegistrar register_store_pair("cov_store_pair", test_cov_store_pair);
TestRegistrar register_error_clear("cov_error_clear", test_cov_error_clear);
TestRegistrar register_convert_flood("cov_convert_flood", test_cov_convert_flood);
TestRegistrar register_bank_pressure("cov_bank_pressure", test_cov_bank_pressure);

}  // namespace
