#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "cluster_bench.h"
#include "jv_regs.h"
#include "test_main.h"

namespace cltb {
namespace {

// every context's address space: private data pages spread over physical memory, a read-only
// page shared by all contexts, a write-only page, a hole, its index area and its dump page
constexpr uint64_t kPage = jv::lsu::kPageBytes;
constexpr uint64_t kDataVpn = 0x100;
constexpr int kDataPages = 16;
constexpr uint64_t kReadOnlyVpn = 0x200;
constexpr uint64_t kWriteOnlyVpn = 0x201;
constexpr uint64_t kHoleVpn = 0x300;
constexpr uint64_t kIndexVpn = 0x400;
constexpr int kIndexPages = 16;
constexpr uint64_t kDumpVpn = 0x500;
constexpr uint64_t kSharedPpn = 0x10000;
constexpr uint64_t kData = kDataVpn * kPage;
constexpr int kIndexSets = kIndexPages * 32;  // 128-byte index sets in the index area
constexpr int kDataRegs = 24;                 // v0..v23 carry data, v24..v31 indices

using Outcome = jv::env::TestOutcome;

uint64_t private_ppn(int ctx, uint64_t vpn) { return data_ppn(ctx, vpn); }

void standard_space(Bench& bench, uint64_t seed) {
  fill_page(bench, kSharedPpn, seed);
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    for (int page = 0; page < kDataPages; ++page) {
      const uint64_t ppn = private_ppn(ctx, kDataVpn + page);
      bench.map(ctx, kDataVpn + page, ppn, true, true);
      fill_page(bench, ppn, seed + 17 * ctx + page);
    }
    bench.map(ctx, kReadOnlyVpn, kSharedPpn, true, false);
    bench.map(ctx, kWriteOnlyVpn, private_ppn(ctx, kWriteOnlyVpn), false, true);
    for (int page = 0; page < kIndexPages; ++page)
      bench.map(ctx, kIndexVpn + page, private_ppn(ctx, kIndexVpn + page), true, false);
    bench.map(ctx, kDumpVpn, private_ppn(ctx, kDumpVpn), true, true);
  }
}

// the scripts of one context: index registers placed through the index area
class Writer {
 public:
  Writer(Bench& bench, int ctx) : bench_(bench), ctx_(ctx) {}

  // loads 16 indices into register reg from a fresh index set
  void set_index(unsigned reg, const uint32_t* index, bool after_previous = false) {
    const int set = next_set_++ % kIndexSets;
    const uint64_t va = kIndexVpn * kPage + 128 * static_cast<uint64_t>(set);
    const jv::lsu::Mapping* mapping = bench_.model().table(ctx_).find(va / kPage);
    const uint64_t pa = (mapping->ppn * kPage) | (va % kPage);
    for (int i = 0; i < 16; ++i) {
      for (int b = 0; b < 4; ++b) bench_.preload(pa + 4 * i + b, static_cast<uint8_t>(index[i] >> (8 * b)));
    }
    ClusterOp load = op_ld(reg, va);
    load.after_previous = after_previous;
    bench_.push(ctx_, load);
  }

  // LDX or STX with its indices loaded just before it; vb is v24 (.W) or v26:v27 (.H). The loads
  // wait for the older ops, so that no trap can squash them and leave the LDX or STX other indices
  void indexed(Kind kind, bool word, unsigned reg, uint64_t base, const uint32_t* index) {
    const unsigned vb = word ? 24 : 26;
    set_index(vb, index, true);
    if (!word) set_index(vb + 1, index + 16);
    bench_.push(ctx_, kind == Kind::kLoad ? op_ldx(word, reg, vb, base, index) : op_stx(word, reg, vb, base, index));
  }

  void fill_registers() {
    for (unsigned reg = 0; reg < kDataRegs; ++reg) bench_.push(ctx_, op_ld(reg, kData + 64 * (reg + 8)));
  }

  void dump() {
    for (unsigned reg = 0; reg < 32; ++reg) bench_.push(ctx_, op_st(reg, kDumpVpn * kPage + 64 * reg));
  }

 private:
  Bench& bench_;
  int ctx_;
  int next_set_ = 0;
};

std::string summary(Bench& bench) {
  const Stats& s = bench.stats();
  char text[512];
  std::snprintf(text, sizeof(text),
                "  cycles %lld, retires %lld, traps %lld (memory %lld, illegal %lld), loads checked %lld, stores "
                "retired %lld, dead ops %lld, lost ops %lld, resets %lld, reads %lld, writes %lld, walks %lld, "
                "reversed walks %lld, index packets %lld (void %lld), traps mid-packet %lld, bytes compared %lld",
                (long long)bench.cycle(), (long long)s.retires, (long long)s.traps, (long long)s.memory_traps,
                (long long)s.illegal_traps, (long long)s.loads_checked, (long long)s.stores_retired,
                (long long)s.dead_ops, (long long)s.lost_ops, (long long)s.resets, (long long)bench.memory().reads,
                (long long)bench.memory().writes, (long long)bench.walker().requests,
                (long long)bench.walker().reversed, (long long)s.index_packets, (long long)s.void_packets,
                (long long)s.squashed_mid_packet, (long long)s.bytes_compared);
  return text;
}

Outcome finish(Bench& bench, bool covered, const std::string& why) {
  bench.final_checks();
  Outcome outcome;
  outcome.pass = bench.errors() == 0 && covered;
  outcome.note = summary(bench);
  if (!covered) outcome.note += "\n  scenario not reached: " + why;
  return outcome;
}

// random traffic

struct Mix {
  int ops = 250;
  double p_store = 0.45;
  double p_unit = 0.4;
  double p_strided = 0.3;
  double p_word = 0.5;
  double p_misalign = 0.02;
  double p_outside = 0.04;  // base in the read-only, write-only or hole page
  double p_illegal = 0.01;
  double p_mov = 0.1;
  int hot_pages = 3;        // loads and stores overlap on the first pages of the window
};

int32_t random_stride(tb::Rng& rng, int bytes) {
  switch (rng.below(5)) {
    case 0: return 0;
    case 1: return -bytes * rng.range(1, 8);
    case 2: return bytes * rng.range(1, 4);
    case 3: return 32 * rng.range(1, 4);
    default: return bytes * rng.range(16, 70);
  }
}

void random_traffic(Bench& bench, Writer& writer, int ctx, tb::Rng& rng, const Mix& mix) {
  for (int n = 0; n < mix.ops; ++n) {
    if (rng.chance(mix.p_illegal)) {
      bench.push(ctx, op_illegal());
      continue;
    }
    if (rng.chance(mix.p_mov)) {
      bench.push(ctx, op_mov(rng.below(kDataRegs), rng.below(kDataRegs)));
      continue;
    }
    const Kind kind = rng.chance(mix.p_store) ? Kind::kStore : Kind::kLoad;
    const unsigned reg = kind == Kind::kStore ? rng.below(32) : rng.below(kDataRegs);
    const bool word = rng.chance(mix.p_word);
    const int bytes = word ? 4 : 2;
    uint64_t base = kData + kPage * rng.below(mix.hot_pages) + static_cast<uint64_t>(bytes) * rng.below(4096 / bytes);
    if (rng.chance(mix.p_outside)) {
      const uint64_t pages[] = {kReadOnlyVpn, kWriteOnlyVpn, kHoleVpn};
      base = pages[rng.below(3)] * kPage + static_cast<uint64_t>(bytes) * rng.below(512);
    }
    if (rng.chance(mix.p_misalign)) base += 1;
    const double pick = static_cast<double>(rng.below(1000)) / 1000.0;
    if (pick < mix.p_unit) {
      bench.push(ctx, kind == Kind::kLoad ? op_ld(reg, base) : op_st(reg, base));
    } else if (pick < mix.p_unit + mix.p_strided) {
      const int32_t stride = random_stride(rng, bytes);
      bench.push(ctx, kind == Kind::kLoad ? op_lds(word, reg, base, stride) : op_sts(word, reg, base, stride));
    } else {
      uint32_t index[32];
      for (auto& value : index) value = static_cast<uint32_t>(bytes * rng.below(2048 / bytes) + kPage * rng.below(2));
      if (rng.chance(mix.p_misalign)) index[rng.below(word ? 16 : 32)] |= 1;
      writer.indexed(kind, word, reg, base & ~uint64_t{kPage - 1}, index);
    }
  }
}

// one standard random run of all four contexts
Outcome random_run(uint64_t seed, const Mix& mix, const std::function<void(Bench&)>& tweak, const char* why,
                   const std::function<bool(Bench&)>& covered) {
  Cfg cfg;
  cfg.seed = seed;
  Bench bench(cfg);
  if (tweak) tweak(bench);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0xA11));
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    Writer writer(bench, ctx);
    writer.fill_registers();
    random_traffic(bench, writer, ctx, rng, mix);
    writer.dump();
  }
  bench.run();
  return finish(bench, covered(bench), why);
}

Outcome cluster_smoke(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  Bench bench(cfg);
  standard_space(bench, seed);
  Writer writer(bench, 0);
  writer.fill_registers();
  bench.push(0, op_st(1, kData + 0x40));
  bench.push(0, op_ld(2, kData + 0x40));
  bench.push(0, op_lds(true, 3, kData + 0x100, 68));
  bench.push(0, op_sts(false, 4, kData + 0x800, -6));
  uint32_t index[32];
  for (int i = 0; i < 32; ++i) index[i] = static_cast<uint32_t>(0x1000 + 96 * i);
  writer.indexed(Kind::kLoad, true, 5, kData, index);
  writer.indexed(Kind::kStore, false, 6, kData, index);
  writer.dump();
  bench.run();
  return finish(bench, bench.stats().loads_checked > 0 && bench.stats().stores_retired > 0, "no load or store");
}

// ops that only the vector unit sees: moves and illegal ops in every context
Outcome cluster_vector_ops(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  Bench bench(cfg);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0x70B));
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    for (int n = 0; n < 200; ++n) bench.push(ctx, rng.chance(0.05) ? op_illegal() : op_mov(rng.below(32), rng.below(32)));
  }
  bench.run();
  return finish(bench, bench.stats().illegal_traps > 4 && bench.stats().retires > 400, "moves retired and illegal traps");
}

Outcome lsu_random_mix(uint64_t seed) {
  Mix mix;
  return random_run(seed, mix, nullptr, "loads, stores and memory and illegal traps in every context", [](Bench& b) {
    return b.stats().loads_checked > 100 && b.stats().stores_retired > 100 && b.stats().memory_traps > 0 &&
           b.stats().illegal_traps > 0;
  });
}

Outcome cluster_misaligned(uint64_t seed) {
  Mix mix;
  mix.p_misalign = 0.25;
  return random_run(seed, mix, nullptr, "misalignment traps",
                    [](Bench& b) { return b.stats().memory_traps > 10 && b.stats().loads_checked > 20; });
}

// errors: 32-byte blocks that answer reads or writes with SLVERR or DECERR
Outcome cluster_errors(uint64_t seed) {
  Mix mix;
  mix.p_outside = 0.0;
  mix.p_illegal = 0.0;
  return random_run(
      seed, mix,
      [seed](Bench& bench) {
        tb::Rng rng(tb::mix_hash(seed, 0xE77));
        for (int ctx = 0; ctx < kCtx; ++ctx) {
          for (int n = 0; n < 6; ++n) {
            const uint64_t vpn = kDataVpn + rng.below(3);
            const uint64_t block = (private_ppn(ctx, vpn) * kPage) + 32 * rng.below(128);
            if (n % 2) {
              bench.poison_write(block);
            } else {
              bench.poison_read(block);
            }
          }
        }
        bench.irq_expected_at_end = true;
      },
      "read errors trapping and write errors reported",
      [](Bench& b) { return b.memory().read_errors > 0 && b.memory().write_errors > 0 && b.stats().memory_traps > 0; });
}

// write errors, the store-error record, irq and the W1C that clears them
Outcome cluster_write_error_clear(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  Bench bench(cfg);
  standard_space(bench, seed);
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    Writer writer(bench, ctx);
    writer.fill_registers();
    bench.poison_write(private_ppn(ctx, kDataVpn + 1) * kPage + 0x40);
    bench.push(ctx, op_st(3, kData + kPage + 0x40));
    bench.push(ctx, op_st(4, kData + kPage + 0x80));
    writer.dump();
  }
  bench.irq_expected_at_end = true;
  bench.run();
  bench.final_checks();
  bool irq_high = bench.out().irq;
  for (int ctx = 0; ctx < kCtx; ++ctx) bench.lsu_error_w1c(ctx, JV_LSU_ERROR_WRITE);
  bench.step();
  bench.step();
  const bool irq_low = !bench.out().irq;
  bench.irq_expected_at_end = false;
  Outcome outcome = finish(bench, irq_high && irq_low && bench.memory().write_errors >= 4,
                           "irq high with write errors and low after their W1C");
  return outcome;
}

// faults at every element position of every mode and size

enum class Cause { kHole, kPermission, kReadError, kMisaligned };

struct FaultTrial {
  Kind kind;
  Cause cause;
  int position;
};

Outcome faults(uint64_t seed, Mode mode, bool word) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.p_write = 0.8;
  Bench bench(cfg);
  standard_space(bench, seed);
  const int count = mode == Mode::kUnit ? 32 : (word ? 16 : 32);
  std::vector<FaultTrial> trials;
  for (Kind kind : {Kind::kLoad, Kind::kStore}) {
    for (int position = 0; position < count; ++position) {
      trials.push_back({kind, Cause::kHole, position});
      trials.push_back({kind, Cause::kPermission, position});
      if (kind == Kind::kLoad) trials.push_back({kind, Cause::kReadError, position});
      const bool misaligned_here = mode == Mode::kIndexed || position < (mode == Mode::kStrided ? 2 : 1);
      if (misaligned_here) trials.push_back({kind, Cause::kMisaligned, position});
    }
  }

  // the trials are spread over the contexts; read errors go to poisoned blocks of page 5 and up
  std::vector<Writer> writers;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    writers.emplace_back(bench, ctx);
    writers[ctx].fill_registers();
  }
  int poisoned[kCtx] = {};
  for (size_t n = 0; n < trials.size(); ++n) {
    const FaultTrial& trial = trials[n];
    const int ctx = static_cast<int>(n % kCtx);
    Writer& writer = writers[ctx];
    const unsigned reg = static_cast<unsigned>(n % kDataRegs);
    const int p = trial.position;
    // the page whose start element p reaches: the hole, or a page without the permission
    const uint64_t bad_vpn =
        trial.cause == Cause::kHole ? kHoleVpn : (trial.kind == Kind::kLoad ? kWriteOnlyVpn : kReadOnlyVpn);
    uint64_t base = 0;
    int32_t stride = 0;
    uint32_t index[32];
    for (int i = 0; i < 32; ++i) index[i] = static_cast<uint32_t>(64 * i + 0x2000);
    uint64_t poison_va = 0;
    if (trial.cause == Cause::kReadError) {
      // one poisoned block per page, so that the elements below it read clean blocks
      const int k = poisoned[ctx]++;
      poison_va = kData + kPage * (5 + k) + 0x800;
      const uint64_t pa = private_ppn(ctx, poison_va / kPage) * kPage + poison_va % kPage;
      bench.poison_read(pa);
    }
    if (mode == Mode::kUnit) {
      if (trial.cause == Cause::kMisaligned) {
        base = kData + 0x201;
      } else if (trial.cause == Cause::kReadError) {
        base = poison_va - 2 * p;
      } else {
        base = bad_vpn * kPage - 2 * p;
      }
    } else if (mode == Mode::kStrided) {
      stride = 64;
      if (trial.cause == Cause::kMisaligned) {
        base = kData + 0x400 + (p == 0 ? 1 : 0);
        stride = p == 0 ? 64 : 64 + 1;
      } else if (trial.cause == Cause::kReadError) {
        base = poison_va - static_cast<uint64_t>(64) * p;
      } else {
        base = bad_vpn * kPage - static_cast<uint64_t>(64) * p;
      }
    } else {
      base = kData;
      if (trial.cause == Cause::kMisaligned) {
        index[p] |= 1;
      } else if (trial.cause == Cause::kReadError) {
        index[p] = static_cast<uint32_t>(poison_va - kData);
      } else {
        index[p] = static_cast<uint32_t>(bad_vpn * kPage - kData + 0x80);
      }
    }
    // every faulting op is written alone, and a clean op of the same kind follows its trap
    if (mode == Mode::kUnit) {
      ClusterOp op = trial.kind == Kind::kLoad ? op_ld(reg, base) : op_st(reg, base);
      op.after_previous = true;
      bench.push(ctx, op);
    } else if (mode == Mode::kStrided) {
      ClusterOp op = trial.kind == Kind::kLoad ? op_lds(word, reg, base, stride) : op_sts(word, reg, base, stride);
      op.after_previous = true;
      bench.push(ctx, op);
    } else {
      writer.indexed(trial.kind, word, reg, base, index);
    }
    ClusterOp clean = trial.kind == Kind::kLoad ? op_ld(reg, kData + 64 * (n % 60)) : op_st(reg, kData + 64 * (n % 60));
    clean.after_previous = true;
    bench.push(ctx, clean);
  }
  for (auto& writer : writers) writer.dump();

  // the pages just below the hole and the other bad pages hold elements below the fault
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    bench.map(ctx, kHoleVpn - 1, private_ppn(ctx, kHoleVpn - 1), true, true);
    bench.map(ctx, kReadOnlyVpn - 1, private_ppn(ctx, kReadOnlyVpn - 1), true, true);
  }
  bench.run();
  char why[96];
  std::snprintf(why, sizeof(why), "a memory trap for each of the %zu faulting ops", trials.size());
  return finish(bench, bench.stats().memory_traps == static_cast<int64_t>(trials.size()), why);
}

// L4: a unit-stride store across a page boundary onto a lower physical page, then loads of each part
Outcome lsu_page_cross_store_load(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.memory.write_latency_min = 40;
  cfg.memory.write_latency_max = 90;
  Bench bench(cfg);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0x4C4));
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    // page 9 maps below page 8 and not next to it
    bench.map(ctx, kDataVpn + 9, private_ppn(ctx, kDataVpn + 8) - 7, true, true);
    Writer writer(bench, ctx);
    writer.fill_registers();
    for (int n = 0; n < 24; ++n) {
      const uint64_t cross = kData + 9 * kPage;
      const uint64_t base = cross - 2 * static_cast<uint64_t>(rng.range(1, 31));
      const unsigned reg = rng.below(kDataRegs);
      bench.push(ctx, n % 3 == 2 ? op_sts(rng.chance(0.5), reg, cross - 64, 8) : op_st(reg, base));
      bench.push(ctx, op_ld((reg + 1) % kDataRegs, base));
      bench.push(ctx, op_ld((reg + 2) % kDataRegs, cross));
      bench.push(ctx, op_ld((reg + 3) % kDataRegs, cross - 64));
      bench.push(ctx, op_lds(false, (reg + 4) % kDataRegs, cross - 32, 2));
    }
    writer.dump();
  }
  bench.run();
  return finish(bench, bench.stats().loads_checked >= 4 * 24 * 4, "loads of both parts checked");
}

// L1: a faulting STS followed by STs, walks of random latency
Outcome lsu_faulting_sts_then_st(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.walker.latency_min = 5;
  cfg.walker.latency_max = 80;
  Bench bench(cfg);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0x511));
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    Writer writer(bench, ctx);
    writer.fill_registers();
    for (int n = 0; n < 24; ++n) {
      // element 3 of the STS lands on the hole
      // each STS waits for the trap of the one before, and the STs behind it are written at once
      ClusterOp faulting = op_sts(rng.chance(0.5), rng.below(kDataRegs), kHoleVpn * kPage - 3 * 512, 512);
      faulting.after_previous = true;
      bench.push(ctx, faulting);
      for (int k = 0; k < 3; ++k) {
        const uint64_t base = kData + kPage * rng.below(4) + 64 * rng.below(64);
        bench.push(ctx, op_st(rng.below(kDataRegs), base));
        bench.push(ctx, op_ld(rng.below(kDataRegs), base));
      }
    }
    writer.dump();
  }
  for (int ctx = 0; ctx < kCtx; ++ctx) bench.map(ctx, kHoleVpn - 1, private_ppn(ctx, kHoleVpn - 1), true, true);
  bench.run();
  return finish(bench, bench.stats().memory_traps >= 24 && bench.stats().stores_retired >= 24,
                "faulting STS traps and later stores retired");
}

// protocol-model counterexample 1: an ST and an LD of the same block written back to back, so
// that access generation picks them in consecutive cycles
Outcome lsu_hazard_store_load_back_to_back(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.p_write = 1.0;
  cfg.memory.write_latency_min = 30;
  cfg.memory.write_latency_max = 60;
  Bench bench(cfg);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0xB2B));
  constexpr int kRounds = 24;
  for (int ctx = 0; ctx < 2; ++ctx) {
    Writer writer(bench, ctx);
    writer.fill_registers();
    for (int n = 0; n < kRounds; ++n) {
      const uint64_t base = kData + kPage * (n % 4) + 64 * rng.below(62) + (n % 2 ? 2 * rng.below(16) : 0);
      ClusterOp st = op_st(rng.below(kDataRegs), base);
      st.after_previous = true;
      bench.push(ctx, st);
      const unsigned reg = rng.below(kDataRegs);
      bench.push(ctx, n % 3 == 2 ? op_lds(false, reg, base + 16, 2) : op_ld(reg, base + 32 * (n % 2)));
    }
    writer.dump();
  }
  bench.run();
  uint32_t hazard[2];
  for (int ctx = 0; ctx < 2; ++ctx) hazard[ctx] = bench.apb_read(JV_LSU_CTX_REG(ctx, JV_LSU_REG_HAZARD_CYCLES));
  Outcome outcome = finish(bench, hazard[0] >= kRounds && hazard[1] >= kRounds, "HAZARD_CYCLES below one per round");
  char text[120];
  std::snprintf(text, sizeof(text), "\n  HAZARD_CYCLES %u and %u, at least %d each expected", hazard[0], hazard[1], kRounds);
  outcome.note += text;
  return outcome;
}

// protocol-model counterexample 3: a faulting ST, an acknowledge in the first cycle of the trap
// record, and an LDX or ST written in the next cycle, which is live
Outcome lsu_trap_ack_early_then_op(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.p_write = 1.0;
  cfg.ack_delay_max = 0;
  Bench bench(cfg);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0xACE));
  constexpr int kRounds = 16;
  for (int ctx = 0; ctx < 2; ++ctx) {
    Writer writer(bench, ctx);
    writer.fill_registers();
    for (int n = 0; n < kRounds; ++n) {
      uint32_t index[32];
      for (auto& value : index) value = static_cast<uint32_t>(4 * rng.below(512) + kPage * rng.below(2));
      // the index register is loaded before the trap, so the LDX needs nothing written after it
      writer.set_index(24, index, true);
      ClusterOp faulting = op_st(rng.below(kDataRegs), kHoleVpn * kPage + 64 * rng.below(60));
      faulting.after_previous = true;
      bench.push(ctx, faulting);
      const uint64_t page = kData + kPage * (n % 4);
      const uint64_t base = page + 64 * rng.below(60);
      ClusterOp ldx = op_ldx(true, rng.below(kDataRegs), 24, page, index);
      ClusterOp st = op_st(rng.below(kDataRegs), base);
      ClusterOp next = n % 2 == 0 ? ldx : st;
      next.after_previous = true;
      bench.push(ctx, next);
      bench.push(ctx, n % 2 == 0 ? st : ldx);
      bench.push(ctx, op_ld(rng.below(kDataRegs), base));
    }
    writer.dump();
  }
  bench.run();
  return finish(bench, bench.stats().memory_traps >= 2 * kRounds, "a memory trap per round");
}

// L3: a write-port walk of a retired STS and an access-port walk of a younger load of one context,
// answered youngest first, on swapped physical pages
Outcome lsu_walk_reorder(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.walker.reverse = true;
  cfg.walker.latency_min = 20;
  cfg.walker.latency_max = 20;
  Bench bench(cfg);
  standard_space(bench, seed);
  const uint64_t page_a = kDataVpn + 10;
  const uint64_t page_b = kDataVpn + 11;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    bench.map(ctx, page_a, private_ppn(ctx, page_b), true, true);
    bench.map(ctx, page_b, private_ppn(ctx, page_a), true, true);
  }
  Writer writer(bench, 0);
  writer.fill_registers();
  for (int n = 0; n < 40; ++n) {
    bench.push(0, op_sts(n % 2 == 0, n % kDataRegs, page_a * kPage + 8 * n, 64));
    bench.push(0, op_ld((n + 5) % kDataRegs, page_b * kPage + 64 * n));
    bench.push(0, op_ld((n + 6) % kDataRegs, page_a * kPage + 8 * n));
  }
  writer.dump();

  // the whole context is invalidated now and then, so that the stores' writes miss on the write port
  bench.hooks.push_back([](Bench& b) {
    if (b.cycle() % 37 == 0 && b.apb_idle()) b.apb_start(true, kLsuWindow + JV_LSU_REG_TLB_INVAL, 0x1);
  });
  bench.run();
  bench.hooks.clear();
  return finish(bench, bench.walker().requests_port[1] > 0 && bench.walker().reversed > 0,
                "write-port walks and walks answered youngest first");
}

// invalidation while a walk of the page is in flight: the walk serves its load with the old page,
// and the loads written after the invalidation see the new one
Outcome cluster_invalidate_walk(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.walker.latency_min = 100;
  cfg.walker.latency_max = 100;
  cfg.walker.p_ready = 1.0;
  Bench bench(cfg);
  standard_space(bench, seed);
  const uint64_t vpn = kDataVpn + 12;
  Writer writer(bench, 0);
  writer.fill_registers();
  bench.push(0, op_ld(1, vpn * kPage + 0x40));
  int phase = 0;
  int64_t resume = -1;
  int trials = 0;
  const uint32_t inval_page = kLsuWindow + JV_LSU_REG_TLB_INVAL;
  bench.hooks.push_back([&](Bench& b) {
    const bool page_only = trials % 2 == 1;
    switch (phase) {
      case 0:
        if (!b.walker().in_flight(0, vpn) || !b.apb_idle()) break;
        b.map(0, vpn, private_ppn(0, kDataVpn + 13 + (trials % 2)), true, true);
        if (page_only) {
          b.apb_start(true, kLsuWindow + JV_LSU_REG_TLB_INVAL_VPN_LO, static_cast<uint32_t>(vpn));
          phase = 10;
        } else {
          b.apb_start(true, inval_page, 0x1);
          phase = 1;
        }
        break;
      case 10:
        if (b.apb_idle()) {
          b.apb_start(true, kLsuWindow + JV_LSU_REG_TLB_INVAL_VPN_HI, 0);
          phase = 11;
        }
        break;
      case 11:
        if (b.apb_idle()) {
          b.apb_start(true, inval_page, 0x1 | JV_LSU_TLB_INVAL_PAGE);
          phase = 1;
        }
        break;
      case 1:
        if (b.apb_idle()) {
          resume = b.cycle() + 2;
          phase = 2;
        }
        break;
      case 2:
        if (b.cycle() < resume) break;
        ++trials;
        b.push(0, op_ld(2, vpn * kPage + 0x40));
        b.push(0, op_ld(3, vpn * kPage + 0x80));
        b.push(0, op_st(2, vpn * kPage + 0x100));
        b.push(0, op_ld(4, vpn * kPage + 0x100));
        phase = 3;
        break;
      case 3:
        if (!b.idle()) break;
        if (trials >= 6) {
          phase = 5;
        } else {
          // the new page is in the TLB now, so it is invalidated before the next walk is provoked
          b.apb_start(true, inval_page, 0x1);
          phase = 4;
        }
        break;
      case 4:
        if (b.apb_idle()) {
          resume = b.cycle() + 2;
          phase = 6;
        }
        break;
      case 6:
        if (b.cycle() < resume) break;
        b.push(0, op_ld(1, vpn * kPage + 0x40 + 64 * trials));
        phase = 0;
        break;
      default:
        break;
    }
  });
  bench.run();
  while (phase != 5 && bench.cycle() < cfg.max_cycles) bench.step();
  writer.dump();
  bench.drain(200000);
  return finish(bench, trials >= 6, "six invalidations during walks");
}

// overflow of jv_lsu's request queue by a core that breaks the issue contract
Outcome cluster_contract_break(uint64_t seed) {
  Mix mix;
  mix.ops = 200;
  mix.p_illegal = 0;
  mix.p_outside = 0;
  mix.p_misalign = 0;
  mix.p_unit = 0.5;
  mix.p_strided = 0.5;  // no indexed op, whose index loads could be lost
  return random_run(
      seed, mix,
      [](Bench& bench) {
        bench.cfg().walker.latency_min = 150;
        bench.cfg().walker.latency_max = 250;
        bench.walker().cfg().latency_min = 150;
        bench.walker().cfg().latency_max = 250;
        bench.core(1).cfg.break_contract = true;
        bench.core(1).cfg.write_prob = 1.0;
        bench.irq_expected_at_end = true;  // request overflow of context 1 under the reset IRQ_ENABLE
      },
      "ops of context 1 lost to a full request queue", [](Bench& b) { return b.stats().lost_ops > 0; });
}

// resets in mid-traffic, each followed by a write on every issue port and an APB read in the first cycle
Outcome cluster_reset_traffic(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  Bench bench(cfg);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0x5E7));
  Mix mix;
  mix.ops = 120;
  auto traffic = [&](Bench& b, bool first_cycle) {
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      Writer writer(b, ctx);
      if (first_cycle) {
        ClusterOp first = op_ld(0, kData + 0x40 * ctx);
        first.script.force = true;
        first.script.at = b.cycle();
        b.push(ctx, first);
      }
      writer.fill_registers();
      random_traffic(b, writer, ctx, rng, mix);
    }
  };
  traffic(bench, false);

  // resets come with a walk, a burst, an index packet or store data in flight, in turn
  int resets = 0;
  int64_t last_reset = 0;
  bench.reset_now = [&](Bench& b) {
    if (resets >= 8 || b.cycle() < last_reset + 400) return false;
    bool hit = false;
    switch (resets % 4) {
      case 0: hit = b.walks_busy(); break;
      case 1: hit = b.memory_busy(); break;
      case 2:
        for (int ctx = 0; ctx < kCtx; ++ctx) hit |= b.index_beats_in_flight(ctx) > 0;
        break;
      default: hit = b.last_store_beat() == b.cycle() - 1; break;
    }
    if (!hit) return false;
    ++resets;
    last_reset = b.cycle();
    return true;
  };
  bench.after_reset = [&](Bench& b) { traffic(b, true); };
  bench.run();
  for (int ctx = 0; ctx < kCtx; ++ctx) Writer(bench, ctx).dump();
  bench.drain(200000);
  const Stats& s = bench.stats();
  return finish(bench, resets == 8 && s.first_cycle_writes >= 4 * 8 && s.apb_first_cycle >= 9,
                "eight resets with every kind of traffic in flight, each with first-cycle accesses");
}

// L5: a trap in the middle of an LDX.H packet that waited for credit held by an LDX.W
Outcome lsu_trap_mid_index_packet(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.p_write = 1.0;
  Bench bench(cfg);
  standard_space(bench, seed);
  tb::Rng rng(tb::mix_hash(seed, 0x1D5));
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    Writer writer(bench, ctx);
    writer.fill_registers();
    uint32_t index[32];
    for (int n = 0; n < 40; ++n) {
      for (int i = 0; i < 32; ++i) index[i] = static_cast<uint32_t>(2 * rng.below(4096));
      writer.set_index(26, index, true);
      writer.set_index(27, index + 16);
      uint32_t faulting[16];
      for (int i = 0; i < 16; ++i) faulting[i] = static_cast<uint32_t>(4 * rng.below(1024));
      faulting[0] |= 1;  // element 0 misaligned, so the LDX.W traps without a walk
      writer.set_index(24, faulting);
      for (int k = rng.below(6); k > 0; --k) bench.push(ctx, op_mov(rng.below(kDataRegs), rng.below(kDataRegs)));
      bench.push(ctx, op_ldx(true, rng.below(kDataRegs), 24, kData, faulting));
      bench.push(ctx, op_ldx(false, rng.below(kDataRegs), 26, kData, index));
      bench.push(ctx, op_stx(false, rng.below(kDataRegs), 26, kData, index));
      bench.push(ctx, op_ldx(false, rng.below(kDataRegs), 26, kData, index));
    }
    writer.dump();
  }
  bench.run();
  return finish(bench, bench.stats().squashed_mid_packet >= 4, "traps with an index packet of the context half sent");
}

// targets

double rate_between(const std::vector<int64_t>& cycles, size_t first, size_t last) {
  if (last >= cycles.size() || last <= first) return 0.0;
  return static_cast<double>(last - first + 1) / static_cast<double>(cycles[last] - cycles[first] + 1);
}

Cfg target_cfg(uint64_t seed) {
  Cfg cfg;
  cfg.seed = seed;
  cfg.p_write = 1.0;
  cfg.memory.fixed_latency = true;
  cfg.memory.p_arready = cfg.memory.p_awready = cfg.memory.p_wready = 1.0;
  cfg.memory.p_interleave = 0.0;
  cfg.walker.p_ready = 1.0;
  cfg.walker.latency_min = cfg.walker.latency_max = 10;
  return cfg;
}

// the 16 data pages in turn, so that every access after the first 16 hits the TLB
uint64_t stream_address(int n) { return kData + kPage * (n % kDataPages) + 64 * ((n / kDataPages) % 64); }

Outcome target_lsu_load_stream(uint64_t seed) {
  constexpr int kWarm = 100;
  constexpr int kMeasured = 1000;
  Bench bench(target_cfg(seed));
  standard_space(bench, seed);
  for (int n = 0; n < kWarm + kMeasured; ++n) bench.push(0, op_ld(n % kDataRegs, stream_address(n)));
  bench.run();
  const double rate = rate_between(bench.load_beat_cycles[0], 2 * kWarm, 2 * (kWarm + kMeasured) - 1);
  char text[128];
  std::snprintf(text, sizeof(text), "load stream %.3f beats per cycle over %d LDs (target 0.9)", rate, kMeasured);
  Outcome outcome = finish(bench, rate >= 0.9, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

Outcome target_lsu_store_stream(uint64_t seed) {
  constexpr int kWarm = 100;
  constexpr int kMeasured = 1000;
  Bench bench(target_cfg(seed));
  standard_space(bench, seed);
  Writer writer(bench, 0);
  writer.fill_registers();
  for (int n = 0; n < kWarm + kMeasured; ++n) bench.push(0, op_st(n % kDataRegs, stream_address(n)));
  bench.run();
  const auto& w = bench.memory().w_beat_cycles;
  const double rate = rate_between(w, 2 * kWarm, 2 * (kWarm + kMeasured) - 1);
  char text[160];
  std::snprintf(text, sizeof(text), "store stream %.3f W beats per cycle over %d STs (target 0.9), peak %lld stores pending",
                rate, kMeasured, (long long)bench.stats().peak_pending_stores);
  Outcome outcome = finish(bench, rate >= 0.9, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// one op alone on an idle unit with its pages in the TLB; returns the cycles of its reads
std::vector<int64_t> lone_reads(Bench& bench, const ClusterOp& op) {
  bench.drain(20000);
  const size_t first = bench.memory().ar_cycles.size();
  bench.push(0, op);
  bench.drain(20000);
  return std::vector<int64_t>(bench.memory().ar_cycles.begin() + static_cast<long>(first), bench.memory().ar_cycles.end());
}

Outcome target_lsu_strided(uint64_t seed) {
  Bench bench(target_cfg(seed));
  standard_space(bench, seed);
  bench.reset(4);
  for (int page = 0; page < 4; ++page) bench.push(0, op_ld(0, kData + kPage * page));
  uint32_t index[32];
  for (int i = 0; i < 32; ++i) index[i] = static_cast<uint32_t>(96 * i);
  Writer writer(bench, 0);
  writer.set_index(24, index);
  bench.drain(20000);

  bool pass = true;
  std::string text;
  auto report = [&](const char* what, const std::vector<int64_t>& reads, size_t count) {
    const bool consecutive =
        !reads.empty() && reads.size() == count && reads.back() - reads.front() + 1 == static_cast<int64_t>(count);
    char line[160];
    std::snprintf(line, sizeof(line), "\n  %s: %zu reads over %lld cycles (want %zu in %zu)", what, reads.size(),
                  reads.empty() ? 0LL : (long long)(reads.back() - reads.front() + 1), count, count);
    text += line;
    pass &= consecutive;
  };
  report("LDS.H stride 64", lone_reads(bench, op_lds(false, 1, kData, 64)), 32);
  report("LDS.H stride 32", lone_reads(bench, op_lds(false, 2, kData + kPage, 32)), 32);
  report("LDS.W stride 128", lone_reads(bench, op_lds(true, 3, kData + 2 * kPage, 128)), 16);
  report("LDS.H stride 2", lone_reads(bench, op_lds(false, 4, kData + 3 * kPage, 2)), 8);
  report("LDX.W indices 96 apart", lone_reads(bench, op_ldx(true, 5, 24, kData, index)), 16);
  bench.drain(20000);
  Outcome outcome = finish(bench, pass, "one access per cycle" + text);
  outcome.note += text;
  return outcome;
}

// load beats of each context in every 1,024-cycle window
Outcome target_lsu_share(uint64_t seed) {
  constexpr int kOps = 1500;
  Bench bench(target_cfg(seed));
  standard_space(bench, seed);
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    for (int n = 0; n < kOps; ++n) bench.push(ctx, op_ld(n % kDataRegs, stream_address(n)));
  }
  bench.run();
  int64_t start = 0;
  int64_t end = INT64_MAX;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    if (bench.load_beat_cycles[ctx].empty()) return finish(bench, false, "a context got no load beat");
    start = std::max(start, bench.load_beat_cycles[ctx].front());
    end = std::min(end, bench.load_beat_cycles[ctx].back());
  }
  double worst = 0.0;
  int windows = 0;
  for (int64_t from = start + 1024; from + 1024 <= end; from += 64) {
    int64_t beats[kCtx] = {};
    int64_t total = 0;
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      for (int64_t cycle : bench.load_beat_cycles[ctx]) beats[ctx] += cycle >= from && cycle < from + 1024;
      total += beats[ctx];
    }
    ++windows;
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      const double share = total ? 100.0 * static_cast<double>(beats[ctx]) / static_cast<double>(total) : 0.0;
      worst = std::max(worst, std::abs(share - 25.0));
    }
  }
  char text[160];
  std::snprintf(text, sizeof(text), "worst share %.2f points from 25%% over %d windows (bound 2)", worst, windows);
  Outcome outcome = finish(bench, windows > 0 && worst <= 2.0, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// contexts 1 to 3 stream LDs while context 0 is idle, floods faulting LDX or floods STS
void isolation_run(uint64_t seed, int flood, double rates[kCtx], int* errors, std::string* note) {
  constexpr int kOps = 600;
  Bench bench(target_cfg(seed));
  standard_space(bench, seed);
  for (int ctx = 1; ctx < kCtx; ++ctx) {
    for (int n = 0; n < kOps; ++n) bench.push(ctx, op_ld(n % kDataRegs, stream_address(n)));
  }
  Writer writer(bench, 0);
  uint32_t index[32];
  for (int i = 0; i < 16; ++i) index[i] = static_cast<uint32_t>(kPage * (16 + i) + 64 * i);
  if (flood == 1) {
    writer.set_index(24, index);
    for (int n = 0; n < 3000; ++n) bench.push(0, op_ldx(true, n % kDataRegs, 24, kHoleVpn * kPage, index));
  } else if (flood == 2) {
    writer.fill_registers();
    for (int n = 0; n < 3000; ++n) bench.push(0, op_sts(n % 2 == 0, n % kDataRegs, kData + 64 * (n % 16), 256));
  } else if (flood == 3) {
    // element 0 on the hole, the others on mapped data pages
    uint32_t mapped[32] = {};
    mapped[0] = static_cast<uint32_t>(kHoleVpn * kPage - kData);
    for (int i = 1; i < 16; ++i) mapped[i] = static_cast<uint32_t>(64 * i);
    writer.set_index(24, mapped);
    for (int n = 0; n < 3000; ++n) bench.push(0, op_ldx(true, n % kDataRegs, 24, kData, mapped));
  }
  bench.core(0).cfg.ack_delay_max = flood == 3 ? 0 : 2;

  // context 0 keeps flooding until contexts 1 to 3 are done
  bench.hooks.push_back([](Bench& b) {
    bool others = false;
    for (int ctx = 1; ctx < kCtx; ++ctx) others |= !b.core(ctx).script.empty();
    if (!others) b.clear_scripts();
  });
  bench.run();
  bench.final_checks();
  for (int ctx = 1; ctx < kCtx; ++ctx) {
    const auto& beats = bench.load_beat_cycles[ctx];
    rates[ctx] = beats.size() > 200 ? rate_between(beats, 100, beats.size() - 1) : 0.0;
  }
  *errors += bench.errors();
  *note += summary(bench) + "\n";
}

Outcome target_lsu_isolation(uint64_t seed) {
  double idle[kCtx] = {};
  double faulting[kCtx] = {};
  double stores[kCtx] = {};
  double trapping[kCtx] = {};
  int errors = 0;
  std::string note;
  isolation_run(seed, 0, idle, &errors, &note);
  isolation_run(seed, 1, faulting, &errors, &note);
  isolation_run(seed, 2, stores, &errors, &note);
  isolation_run(seed, 3, trapping, &errors, &note);
  bool pass = errors == 0;
  for (int ctx = 1; ctx < kCtx; ++ctx) {
    char line[240];
    std::snprintf(line, sizeof(line),
                  "  ctx %d: %.4f beats per cycle alone, %.1f%% of it beside faulting LDX, %.1f%% beside STS, %.1f%% "
                  "beside LDX.W trapping at element 0 with an acknowledge at once (bound 90%%)\n",
                  ctx, idle[ctx], idle[ctx] > 0 ? 100.0 * faulting[ctx] / idle[ctx] : 0.0,
                  idle[ctx] > 0 ? 100.0 * stores[ctx] / idle[ctx] : 0.0,
                  idle[ctx] > 0 ? 100.0 * trapping[ctx] / idle[ctx] : 0.0);
    note += line;
    pass &= idle[ctx] > 0 && faulting[ctx] >= 0.9 * idle[ctx] && stores[ctx] >= 0.9 * idle[ctx] &&
            trapping[ctx] >= 0.9 * idle[ctx];
  }
  Outcome outcome;
  outcome.pass = pass;
  outcome.note = note;
  return outcome;
}

jv::env::TestRegistry registry() {
  return {
      {"cluster_smoke", cluster_smoke},
      {"cluster_vector_ops", cluster_vector_ops},
      {"lsu_random_mix", lsu_random_mix},
      {"cluster_misaligned", cluster_misaligned},
      {"cluster_errors", cluster_errors},
      {"cluster_write_error_clear", cluster_write_error_clear},
      {"cluster_faults_unit", [](uint64_t s) { return faults(s, Mode::kUnit, false); }},
      {"cluster_faults_strided_h", [](uint64_t s) { return faults(s, Mode::kStrided, false); }},
      {"cluster_faults_strided_w", [](uint64_t s) { return faults(s, Mode::kStrided, true); }},
      {"cluster_faults_indexed_h", [](uint64_t s) { return faults(s, Mode::kIndexed, false); }},
      {"cluster_faults_indexed_w", [](uint64_t s) { return faults(s, Mode::kIndexed, true); }},
      {"lsu_page_cross_store_load", lsu_page_cross_store_load},
      {"lsu_faulting_sts_then_st", lsu_faulting_sts_then_st},
      {"lsu_walk_reorder", lsu_walk_reorder},
      {"cluster_invalidate_walk", cluster_invalidate_walk},
      {"cluster_contract_break", cluster_contract_break},
      {"cluster_reset_traffic", cluster_reset_traffic},
      {"lsu_trap_mid_index_packet", lsu_trap_mid_index_packet},
      {"target_lsu_load_stream", target_lsu_load_stream},
      {"target_lsu_store_stream", target_lsu_store_stream},
      {"target_lsu_strided", target_lsu_strided},
      {"target_lsu_share", target_lsu_share},
      {"target_lsu_isolation", target_lsu_isolation},
      {"lsu_hazard_store_load_back_to_back", lsu_hazard_store_load_back_to_back},
      {"lsu_trap_ack_early_then_op", lsu_trap_ack_early_then_op},
  };
}

}  // namespace
}  // namespace cltb

int main(int argc, char** argv) {
  // the contract assertion is off for the context whose core breaks the contract on purpose
  static const std::map<std::string, std::string> kPlusargs = {
      {"cluster_contract_break", "+jv_contract_off=2"},
  };
  static std::vector<std::string> words(argv, argv + argc);
  for (int n = 1; n < argc; ++n) {
    const std::string arg = argv[n];
    if (arg.rfind("+test=", 0) != 0) continue;
    auto it = kPlusargs.find(arg.substr(6));
    if (it != kPlusargs.end()) words.push_back(it->second);
  }
  static std::vector<char*> args;
  for (auto& word : words) args.push_back(&word[0]);
  cltb::command_args(static_cast<int>(args.size()), args.data());
  return jv::env::test_main(argc, argv, cltb::registry());
}
