#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "lsu_bench.h"
#include "test_main.h"

namespace lsutb {
namespace {

// address space of every test: private pages of each context, a few read-only pages that all
// contexts share, a write-only page and a hole
constexpr uint64_t kDataVpn = 0x100;
constexpr int kDataPages = 16;
constexpr uint64_t kReadOnlyVpn = 0x110;
constexpr uint64_t kWriteOnlyVpn = 0x112;
constexpr uint64_t kHoleVpn = 0x113;
constexpr uint64_t kSharedVpn = 0x200;
constexpr int kSharedPages = 4;
constexpr uint64_t kSharedPpn = 0x30000;
constexpr uint64_t kPage = jv::lsu::kPageBytes;

using Outcome = jv::env::TestOutcome;


void standard_space(Bench& bench) {
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    auto& table = bench.model().table(ctx);
    for (int page = 0; page < kDataPages; ++page) table.map(kDataVpn + page, private_ppn(ctx, kDataVpn + page), true, true);
    table.map(kReadOnlyVpn, private_ppn(ctx, kReadOnlyVpn), true, false);
    table.map(kReadOnlyVpn + 1, private_ppn(ctx, kReadOnlyVpn + 1), true, false);
    table.map(kWriteOnlyVpn, private_ppn(ctx, kWriteOnlyVpn), false, true);
    for (int page = 0; page < kSharedPages; ++page) table.map(kSharedVpn + page, kSharedPpn + page, true, false);
  }
}

struct Mix {
  double p_store = 0.45;
  double p_unit = 0.4;
  double p_strided = 0.3;
  double p_word = 0.5;
  double p_misalign = 0.02;
  double p_outside = 0.05;    // base in the read-only, write-only or hole pages
  double p_shared = 0.1;      // loads of the shared pages
  double p_dropped = 0.02;
  double p_illegal = 0.01;
  double p_other = 0.15;
  double p_other_trap = 0.05;
};

int32_t random_stride(Rng& rng, int bytes) {
  static const int32_t kStrides[] = {0, 2, 4, -2, -4, 6, 8, 32, 36, 64, -64, 128, 200, 1024, 4096, -4096};
  int32_t stride = kStrides[rng.below(static_cast<int>(sizeof(kStrides) / sizeof(kStrides[0])))];
  if (bytes == 4) stride = stride / 2 * 2 * (rng.chance(0.5) ? 2 : 1);
  return stride;
}

MemOp random_op(Rng& rng, const Mix& mix) {
  const Kind kind = rng.chance(mix.p_store) ? Kind::kStore : Kind::kLoad;
  const double roll = static_cast<double>(rng.below(1000)) / 1000.0;
  const Mode mode = roll < mix.p_unit ? Mode::kUnit : roll < mix.p_unit + mix.p_strided ? Mode::kStrided : Mode::kIndexed;
  const bool word = mode != Mode::kUnit && rng.chance(mix.p_word);
  const int bytes = word ? 4 : 2;

  uint64_t vpn = kDataVpn + rng.below(kDataPages);
  if (kind == Kind::kLoad && rng.chance(mix.p_shared)) vpn = kSharedVpn + rng.below(kSharedPages);
  if (rng.chance(mix.p_outside)) vpn = kReadOnlyVpn + rng.below(4);
  uint64_t offset = static_cast<uint64_t>(rng.below(static_cast<int>(kPage))) & ~uint64_t(bytes - 1);
  if (mode == Mode::kUnit && rng.chance(0.2)) offset = kPage - 2 * rng.range(1, 31);
  if (rng.chance(mix.p_misalign)) offset |= 1;
  const uint64_t base = vpn * kPage + offset;

  MemOp op;
  if (mode == Mode::kUnit) {
    op = unit_op(kind, base);
  } else if (mode == Mode::kStrided) {
    op = strided_op(kind, word, base, random_stride(rng, bytes));
  } else {
    std::vector<uint32_t> index(32);
    const int span = rng.chance(0.5) ? 256 : 3 * static_cast<int>(kPage);
    for (auto& value : index) {
      value = static_cast<uint32_t>(rng.below(span)) & ~uint32_t(bytes - 1);
      if (rng.chance(mix.p_misalign / 4)) value |= 1;
    }
    op = indexed_op(kind, word, vpn * kPage, index);
  }
  random_data(rng, &op);
  return op;
}

void random_script(Bench& bench, int ctx, int count, const Mix& mix) {
  Rng& rng = bench.rng();
  for (int n = 0; n < count; ++n) {
    ScriptOp sop;
    if (rng.chance(mix.p_other)) {
      sop.memory = false;
      sop.other_latency = rng.range(1, 30);
      sop.other_trap = rng.chance(mix.p_other_trap);
    } else {
      sop.op = random_op(rng, mix);
      if (rng.chance(mix.p_dropped)) sop.fate = Fate::kDropped;
      if (rng.chance(mix.p_illegal)) sop.fate = Fate::kIllegal;
    }
    bench.script(ctx).push_back(sop);
  }
}

ScriptOp memory_op(const MemOp& op, int64_t at = -1) {
  ScriptOp sop;
  sop.op = op;
  sop.at = at;
  return sop;
}

ScriptOp held_op() {
  ScriptOp sop;
  sop.memory = false;
  sop.held = true;
  return sop;
}

std::string summary(const Bench& bench) {
  const Stats& stats = bench.stats();
  char text[400];
  std::snprintf(text, sizeof(text),
                "  cycles %lld, loads checked %lld, stores retired %lld, traps %lld, dead ops %lld, walks %lld/%lld, "
                "reads %lld, writes %lld, read errors %lld, write errors %lld, void packets %lld, bytes compared %lld, "
                "resets %lld",
                (long long)bench.cycle(), (long long)stats.loads_checked, (long long)stats.stores_retired,
                (long long)stats.traps, (long long)stats.dead_ops, (long long)stats.walks_port[0],
                (long long)stats.walks_port[1], (long long)stats.ar_count, (long long)stats.aw_count,
                (long long)stats.read_errors, (long long)stats.write_errors, (long long)stats.void_packets,
                (long long)stats.bytes_compared, (long long)stats.resets);
  return text;
}

Outcome finish(Bench& bench, bool extra = true, const std::string& why = "") {
  Outcome outcome;
  outcome.pass = bench.errors() == 0 && extra;
  outcome.note = summary(bench);
  if (!extra) outcome.note += "\n  not met: " + why;
  return outcome;
}

Cfg base_cfg(const std::string& name, uint64_t seed) {
  Cfg cfg;
  cfg.name = name;
  cfg.seed = seed;
  return cfg;
}

// random mixes

Outcome random_mix(uint64_t seed, bool errors, double p_reset, const Mix& mix, int ops) {
  Cfg cfg = base_cfg("random", seed);
  cfg.p_reset = p_reset;
  cfg.apb_after_reset = p_reset > 0;
  Bench bench(cfg);
  standard_space(bench);
  if (errors) {
    Rng& rng = bench.rng();
    for (int n = 0; n < 200; ++n) {
      const int ctx = rng.below(kCtx);
      const uint64_t pa = private_ppn(ctx, kDataVpn + rng.below(kDataPages)) * kPage + 32 * rng.below(128);
      if (rng.chance(0.5)) {
        bench.poison_read(pa);
      } else {
        bench.poison_write(pa);
      }
    }
  }
  for (int ctx = 0; ctx < kCtx; ++ctx) random_script(bench, ctx, ops, mix);
  bench.run();
  bool covered = bench.stats().loads_checked > 0 && bench.stats().stores_retired > 0 && bench.stats().traps > 0;
  if (errors) covered &= bench.stats().read_errors > 0 && bench.stats().write_errors > 0;
  if (p_reset > 0) covered &= bench.stats().resets > 1 && bench.stats().apb_probes > 1;
  return finish(bench, covered, "scenario not reached (loads, stores, traps, errors or resets)");
}

// heavy backpressure on every channel and stream
Outcome backpressure(uint64_t seed) {
  Cfg cfg = base_cfg("backpressure", seed);
  cfg.p_load_ready = 0.3;
  cfg.memory.p_arready = 0.3;
  cfg.memory.p_awready = 0.3;
  cfg.memory.p_wready = 0.3;
  cfg.walker.p_ready = 0.3;
  cfg.p_index_beat = 0.4;
  cfg.p_store_beat = 0.5;
  cfg.memory.p_interleave = 0.8;
  Bench bench(cfg);
  standard_space(bench);
  Mix mix;
  for (int ctx = 0; ctx < kCtx; ++ctx) random_script(bench, ctx, 150, mix);
  bench.run();
  return finish(bench, bench.stats().loads_checked > 0 && bench.stats().stores_retired > 0, "no load or store");
}

// two contexts store and load alternate halfwords of the same physical blocks, so every write
// must keep to its strobes
Outcome shared_block(uint64_t seed) {
  Cfg cfg = base_cfg("shared block", seed);
  cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  const uint64_t vpn = 0x300;
  for (int ctx = 0; ctx < 2; ++ctx) {
    bench.model().table(ctx).map(vpn + ctx, 0x35000, true, true);
    const uint64_t base = (vpn + ctx) * kPage + 2 * ctx;
    for (int n = 0; n < 80; ++n) {
      const uint64_t at = base + 128 * rng.below(16);
      MemOp st = strided_op(Kind::kStore, false, at, 4);
      random_data(rng, &st);
      bench.script(ctx).push_back(memory_op(st));
      bench.script(ctx).push_back(memory_op(strided_op(Kind::kLoad, false, base + 128 * rng.below(16), 4)));
    }
  }
  bench.run();
  return finish(bench, bench.stats().loads_checked >= 100, "loads not checked");
}

// faults at every element position of one mode and size

enum class FaultKind { kUnmapped, kPermission, kMisaligned, kReadError };

Outcome fault_positions(uint64_t seed, Mode mode, bool word) {
  Cfg cfg = base_cfg("faults", seed);
  cfg.pause_in_trap = true;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  const int count = mode != Mode::kUnit && word ? 16 : 32;
  const int bytes = mode != Mode::kUnit && word ? 4 : 2;
  uint64_t trial_vpn = 0x4000;
  int trials = 0;

  for (Kind kind : {Kind::kLoad, Kind::kStore}) {
    for (FaultKind fault : {FaultKind::kUnmapped, FaultKind::kPermission, FaultKind::kMisaligned, FaultKind::kReadError}) {
      if (fault == FaultKind::kReadError && kind == Kind::kStore) continue;
      for (int position = 0; position < count; ++position) {
        if (fault == FaultKind::kMisaligned && mode == Mode::kUnit && position > 0) continue;
        if (fault == FaultKind::kMisaligned && mode == Mode::kStrided && position > 1) continue;
        const int ctx = trials % kCtx;
        auto& table = bench.model().table(ctx);
        const uint64_t first = trial_vpn;
        trial_vpn += 40;
        ++trials;
        MemOp op;
        if (mode == Mode::kUnit) {
          // element `position` opens the second page
          const uint64_t base = (first + 1) * kPage - 2 * position;
          op = unit_op(kind, fault == FaultKind::kMisaligned ? base + 1 : base);
          table.map(first, private_ppn(ctx, first), true, true);
          const bool mapped = fault != FaultKind::kUnmapped;
          const bool allowed = fault != FaultKind::kPermission;
          if (mapped)
            table.map(first + 1, private_ppn(ctx, first + 1), kind == Kind::kLoad ? allowed : true,
                      kind == Kind::kStore ? allowed : true);
          if (fault == FaultKind::kReadError) bench.poison_read(private_ppn(ctx, first + 1) * kPage);
          if (position == 0 && fault != FaultKind::kMisaligned) op.base = (first + 1) * kPage;
        } else {
          // one page per element, so every element can fault alone
          std::vector<uint32_t> index(32);
          for (int e = 0; e < count; ++e) {
            const uint64_t vpn = first + e;
            const bool here = e == position;
            const bool mapped = !(here && fault == FaultKind::kUnmapped);
            const bool allowed = !(here && fault == FaultKind::kPermission);
            if (mapped)
              table.map(vpn, private_ppn(ctx, vpn), kind == Kind::kLoad ? allowed : true,
                        kind == Kind::kStore ? allowed : true);
            if (here && fault == FaultKind::kReadError) bench.poison_read(private_ppn(ctx, vpn) * kPage + 0x40);
            index[e] = static_cast<uint32_t>(e * kPage + 0x40 + (here && fault == FaultKind::kMisaligned ? bytes / 2 : 0));
          }
          if (mode == Mode::kIndexed) {
            op = indexed_op(kind, word, first * kPage, index);
          } else if (fault == FaultKind::kMisaligned) {
            // only element 1 of an odd stride or element 0 of an odd base can be misaligned alone
            op = position == 0 ? strided_op(kind, word, first * kPage + 0x41, static_cast<int32_t>(kPage) - 1)
                               : strided_op(kind, word, first * kPage + 0x40, static_cast<int32_t>(kPage) + bytes / 2);
          } else {
            op = strided_op(kind, word, first * kPage + 0x40, static_cast<int32_t>(kPage));
          }
        }
        random_data(rng, &op);
        ScriptOp faulting = memory_op(op);
        faulting.after_previous = true;
        bench.script(ctx).push_back(faulting);
        MemOp clean = unit_op(kind, (kDataVpn + rng.below(kDataPages)) * kPage + 64 * rng.below(60));
        random_data(rng, &clean);
        ScriptOp after = memory_op(clean);
        after.after_previous = true;
        bench.script(ctx).push_back(after);
      }
    }
  }
  bench.run();
  return finish(bench, bench.stats().traps >= trials, "fewer traps than faulting ops");
}

// design-review rows

// L1: a faulting STS followed by STs, with walks of random latency
Outcome faulting_sts_then_st(uint64_t seed) {
  Cfg cfg = base_cfg("L1", seed);
  cfg.walker.latency_min = 5;
  cfg.walker.latency_max = 80;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  for (int round = 0; round < 24; ++round) {
    const int ctx = round % 2;
    const uint64_t first = 0x2000 + 40 * static_cast<uint64_t>(round);
    auto& table = bench.model().table(ctx);
    for (int e = 0; e < 32; ++e) {
      if (e != 3) table.map(first + e, private_ppn(ctx, first + e), true, true);
    }
    MemOp sts = strided_op(Kind::kStore, round % 4 >= 2, first * kPage + 0x80, static_cast<int32_t>(kPage));
    random_data(rng, &sts);
    bench.script(ctx).push_back(memory_op(sts));
    for (int n = 0; n < 6; ++n) {
      // some behind the faulting STS are squashed, the others are written after the trap
      MemOp st = unit_op(Kind::kStore, (kDataVpn + rng.below(kDataPages)) * kPage + 2 * rng.below(2040));
      random_data(rng, &st);
      bench.script(ctx).push_back(memory_op(st));
      if (n % 2 == 1) bench.script(ctx).push_back(memory_op(unit_op(Kind::kLoad, st.base)));
    }
  }
  Mix mix;
  mix.p_other_trap = 0.0;
  random_script(bench, 2, 150, mix);
  random_script(bench, 3, 150, mix);
  bench.run();
  return finish(bench, bench.stats().traps >= 24 && bench.stats().stores_retired >= 24,
                "too few traps or retired stores");
}

// L3: the store-write walk of a retired STS and a younger load's walk, answered in reverse
Outcome walks_reordered(uint64_t seed) {
  Cfg cfg = base_cfg("L3", seed);
  cfg.walker.reverse = true;
  cfg.ctx_on[1] = cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  cfg.walker.latency_min = 20;
  cfg.walker.latency_max = 20;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  int64_t release = 600;
  for (int round = 0; round < 6; ++round) {
    const uint64_t store_vpn = 0x3000 + 0x100 * static_cast<uint64_t>(round);
    const uint64_t load_vpn = store_vpn + 0x80;
    auto& table = bench.model().table(0);
    // the two pages are permuted so that a swapped answer is visible, the load's page read only
    table.map(store_vpn, private_ppn(0, load_vpn), true, true);
    table.map(load_vpn, private_ppn(0, store_vpn), true, false);
    bench.script(0).push_back(held_op());
    MemOp sts = strided_op(Kind::kStore, false, store_vpn * kPage + 0x100, 2);
    random_data(rng, &sts);
    bench.script(0).push_back(memory_op(sts));
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, load_vpn * kPage + 0x100), release));
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, store_vpn * kPage + 0x100), release));

    // the STS has been checked; its entry is invalidated so that its write walks again
    bench.hooks.push_back([release](Bench& b) {
      if (b.cycle() == release - 100 && b.apb_idle()) b.apb_start(true, kRegTlbInval, 0x1);
      if (b.cycle() == release) b.release_held(0, false);
    });
    release += 600;
  }
  bench.run();
  return finish(bench, bench.stats().walks_port[1] > 0 && bench.stats().reversed_walks > 0,
                "no store-write walk, or no walk answered ahead of an older one of its context");
}

// L4: page-crossing unit-stride stores onto non-adjacent physical pages, then loads of each part
Outcome page_cross_store_load(uint64_t seed) {
  Cfg cfg = base_cfg("L4", seed);
  cfg.memory.write_latency_min = 40;
  cfg.memory.write_latency_max = 90;
  cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  for (int round = 0; round < 40; ++round) {
    const int ctx = round % 2;
    const uint64_t first = 0x6000 + 2 * static_cast<uint64_t>(round);
    // the second page lies below the first in physical memory
    bench.model().table(ctx).map(first, 0x50000 + 0x100 * static_cast<uint64_t>(round) + 0x80, true, true);
    bench.model().table(ctx).map(first + 1, 0x50000 + 0x100 * static_cast<uint64_t>(round), true, true);
    const uint64_t base = (first + 1) * kPage - 2 * rng.range(1, 31);
    MemOp st = round % 3 == 2 ? strided_op(Kind::kStore, false, base, 4) : unit_op(Kind::kStore, base);
    random_data(rng, &st);
    bench.script(ctx).push_back(memory_op(st));
    bench.script(ctx).push_back(memory_op(unit_op(Kind::kLoad, (first + 1) * kPage)));
    bench.script(ctx).push_back(memory_op(unit_op(Kind::kLoad, (first + 1) * kPage - 64)));
    bench.script(ctx).push_back(memory_op(strided_op(Kind::kLoad, false, base - 2, 2)));
  }
  bench.run();
  return finish(bench, bench.stats().loads_checked >= 120, "loads not checked");
}

// L5: a trap in the middle of an LDX.H packet while the context's index credit is short
Outcome trap_mid_index_packet(uint64_t seed) {
  Cfg cfg = base_cfg("L5", seed);
  cfg.walker.latency_min = 30;
  cfg.walker.latency_max = 60;
  cfg.p_index_start = 1.0;
  cfg.p_index_beat = 1.0;
  cfg.pause_in_trap = true;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  for (int round = 0; round < 12; ++round) {
    const uint64_t vpn = 0x7000 + 0x40 * static_cast<uint64_t>(round);
    for (int n = 0; n < 4; ++n) bench.model().table(0).map(vpn + n, private_ppn(0, vpn + n), true, true);
    std::vector<uint32_t> index(32);
    for (auto& value : index) value = static_cast<uint32_t>(rng.below(4 * static_cast<int>(kPage))) & ~3u;
    // the LDX.W holds two rows across its walks, so the LDX.H waits for credit; the held op is
    // the oldest and traps once the LDX.H packet is half sent
    ScriptOp held = held_op();
    held.after_previous = true;
    bench.script(0).push_back(held);
    bench.script(0).push_back(memory_op(indexed_op(Kind::kLoad, true, vpn * kPage, index)));
    bench.script(0).push_back(memory_op(indexed_op(Kind::kLoad, false, vpn * kPage, index)));

    // the ops after the trap must find their own indices
    ScriptOp after = memory_op(indexed_op(Kind::kLoad, true, vpn * kPage + 0x10, index));
    after.after_previous = true;
    bench.script(0).push_back(after);
    bench.script(0).push_back(memory_op(indexed_op(Kind::kLoad, false, vpn * kPage + 0x20, index)));
    MemOp stx = indexed_op(Kind::kStore, round % 2 == 0, vpn * kPage + 0x40, index);
    random_data(rng, &stx);
    bench.script(0).push_back(memory_op(stx));
    bench.script(0).push_back(memory_op(indexed_op(Kind::kLoad, false, vpn * kPage + 0x40, index)));
  }
  // the held op traps once the LDX.H packet behind it has sent two of its four beats
  bench.hooks.push_back([](Bench& b) {
    if (b.index_beats_sent(0) == 2) b.release_held(0, true);
  });
  Mix mix;
  random_script(bench, 1, 100, mix);
  random_script(bench, 2, 100, mix);
  random_script(bench, 3, 100, mix);
  bench.run();
  const uint32_t error = bench.apb_read(context_reg(0, kRegError));
  char text[120];
  std::snprintf(text, sizeof(text), "traps in the middle of a packet %lld (at least 12 expected), ERROR of context 0 %#x",
                (long long)bench.stats().squashed_mid_packet, error);
  Outcome outcome = finish(bench, bench.stats().squashed_mid_packet >= 12 && (error & kErrorIndex) == 0, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// write error responses of every context, and a write-port lookup that lost its permission
Outcome write_errors(uint64_t seed) {
  Cfg cfg = base_cfg("write errors", seed);
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  for (int ctx = 1; ctx < kCtx; ++ctx) {
    for (int n = 0; n < 3; ++n) bench.poison_write(private_ppn(ctx, kDataVpn + 2 * n) * kPage + 0x100 * (n + 1));
    for (int n = 0; n < 40; ++n) {
      MemOp st = n % 3 == 0 ? strided_op(Kind::kStore, false, (kDataVpn + rng.below(6)) * kPage + 0x80 * rng.below(30), 16)
                            : unit_op(Kind::kStore, (kDataVpn + rng.below(6)) * kPage + 0x40 * rng.below(62));
      random_data(rng, &st);
      bench.script(ctx).push_back(memory_op(st));
      if (n % 4 == 3) bench.script(ctx).push_back(memory_op(unit_op(Kind::kLoad, st.base)));
    }
  }

  // context 0: an STS whose page loses its write permission between check and write
  const uint64_t vpn = 0x9000;
  bench.model().table(0).map(vpn, private_ppn(0, vpn), true, true);
  bench.model().table(0).map(vpn + 1, private_ppn(0, vpn + 1), true, true);
  bench.script(0).push_back(held_op());
  MemOp sts = strided_op(Kind::kStore, false, vpn * kPage + 0xFC0, 4);
  random_data(rng, &sts);
  bench.script(0).push_back(memory_op(sts));
  bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, (vpn + 1) * kPage)));
  bench.hooks.push_back([vpn](Bench& b) {
    if (b.cycle() == 400) {
      b.model().table(0).map(vpn, private_ppn(0, vpn), true, false);
      b.apb_start(true, kRegTlbInval, 0x1);
    }
    if (b.cycle() == 420) b.release_held(0, false);
  });
  bench.run();

  // irq follows IRQ_ENABLE, a write with no strobe changes nothing, W1C clears the bits
  bool irq_ok = bench.out().irq;
  bench.apb_start(true, kRegIrqEnable, 0, 0);
  while (!bench.apb_idle()) bench.step();
  bench.step();
  irq_ok &= bench.out().irq && bench.apb_read(kRegIrqEnable) == 0xF;
  bench.apb_write(kRegIrqEnable, 0);
  bench.step();
  irq_ok &= !bench.out().irq;
  bench.apb_write(kRegIrqEnable, 0xF);
  bench.step();
  irq_ok &= bench.out().irq;
  for (int ctx = 0; ctx < kCtx; ++ctx) bench.apb_write(context_reg(ctx, kRegError), 0x1F);
  bench.step();
  bool cleared = !bench.out().irq;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    cleared &= bench.apb_read(context_reg(ctx, kRegError)) == 0;
    cleared &= (bench.apb_read(context_reg(ctx, kRegStoreErrorInfo)) & kStoreErrorValid) == 0;
  }
  return finish(bench, bench.stats().write_errors > 0 && cleared && irq_ok,
                "no write error, irq not following IRQ_ENABLE, or the bits did not clear");
}

// an invalidation while a walk of the context is in flight: the walk serves its access only
Outcome invalidate_walk(uint64_t seed) {
  Cfg cfg = base_cfg("invalidate", seed);
  cfg.walker.latency_min = 100;
  cfg.walker.latency_max = 100;
  cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  for (int round = 0; round < 8; ++round) {
    const int64_t start = 400 + 1000 * round;
    const uint64_t vpn = 0xA000 + 4 * static_cast<uint64_t>(round);
    const uint64_t other = vpn + 2;
    const bool page_only = round % 2 == 1;
    bench.model().table(0).map(vpn, 0x60000 + 2 * static_cast<uint64_t>(round), true, true);
    bench.model().table(0).map(other, private_ppn(0, other), true, true);
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, other * kPage), start - 300));
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, vpn * kPage), start));
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, vpn * kPage + 0x40), start + 400));
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, other * kPage + 0x40), start + 400));
    auto changed_at = std::make_shared<int64_t>(-1);
    bench.hooks.push_back([start, vpn, round, page_only, changed_at](Bench& b) {
      if (*changed_at < 0 && b.cycle() > start && b.walk_in_flight(0, vpn) && b.apb_idle()) {
        *changed_at = b.cycle();
        b.model().table(0).map(vpn, 0x60001 + 2 * static_cast<uint64_t>(round), true, true);
        if (page_only) {
          b.apb_start(true, kRegTlbInvalVpnLo, static_cast<uint32_t>(vpn));
        } else {
          b.apb_start(true, kRegTlbInval, 0x1);
        }
      }
      if (page_only && *changed_at >= 0 && b.cycle() == *changed_at + 3) b.apb_start(true, kRegTlbInval, kTlbInvalPage | 0x1);
    });
  }
  bench.script(1).push_back(memory_op(unit_op(Kind::kLoad, kDataVpn * kPage)));
  bench.run();
  bench.apb_write(kRegTlbInvalVpnHi, 0xA);
  const bool registers_ok = bench.apb_read(kRegTlbInvalVpnHi) == 0xA && bench.apb_read(kRegTlbInval) == 0;

  // each changed page walked twice, the page beside it once per whole-context invalidation
  int changed = 0;
  int kept = 0;
  for (const auto& walk : bench.walk_log) {
    if (walk.first != 0 || walk.second < 0xA000 || walk.second >= 0xA000 + 32) continue;
    ++((walk.second & 2) ? kept : changed);
  }
  char text[96];
  std::snprintf(text, sizeof(text), "walks of the remapped pages %d (16 expected), of the pages beside them %d (12)",
                changed, kept);
  Outcome outcome = finish(bench, changed == 16 && kept == 12 && registers_ok, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// a core that breaks the issue contract, stray index and store beats: error bits, nothing lost
Outcome protocol_errors(uint64_t seed) {
  Cfg cfg = base_cfg("protocol errors", seed);
  cfg.break_contract = true;
  cfg.index_hold_until[1] = 400;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  std::vector<uint32_t> index(32);
  for (auto& value : index) value = static_cast<uint32_t>(rng.below(2 * static_cast<int>(kPage))) & ~1u;
  bench.script(1).push_back(memory_op(indexed_op(Kind::kLoad, false, kDataVpn * kPage, index)));
  for (int n = 0; n < 14; ++n) bench.script(1).push_back(memory_op(unit_op(Kind::kLoad, (kDataVpn + 1) * kPage + 64 * n)));
  bench.inject_index_beat(2, true, false);
  bench.inject_index_beat(2, false, true);
  bench.inject_store_beats(3);
  Mix mix;
  mix.p_unit = 1.0;
  random_script(bench, 0, 60, mix);
  bench.cfg().p_write = 1.0;
  bench.run();
  return finish(bench);
}

// protocol-model counterexamples

// counterexample 1: an ST and an LD of the same block picked in consecutive cycles; the load must
// find the store's range and wait for its write
Outcome hazard_back_to_back(uint64_t seed) {
  Cfg cfg = base_cfg("hazard back to back", seed);
  cfg.p_write = 1.0;
  cfg.memory.write_latency_min = 30;
  cfg.memory.write_latency_max = 60;
  cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  constexpr int kRounds = 32;
  for (int round = 0; round < kRounds; ++round) {
    const int64_t start = 400 + 400 * round;
    const uint64_t page = (kDataVpn + round % kDataPages) * kPage;
    const uint64_t base = page + 0x80 * (1 + round % 24) + (round % 2 ? 2 * (round % 16) : 0);
    // a load of the page first, so that both ops hit in the TLB
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, page + 0xF80), start - 300));
    MemOp st = round % 4 == 3 ? strided_op(Kind::kStore, true, base, 4) : unit_op(Kind::kStore, base);
    random_data(rng, &st);
    bench.script(0).push_back(memory_op(st, start));
    MemOp ld;
    switch (round % 4) {
      case 0: ld = unit_op(Kind::kLoad, base); break;
      case 1: ld = unit_op(Kind::kLoad, base + 32); break;
      case 2: ld = strided_op(Kind::kLoad, false, base + 16, 2); break;
      default: ld = unit_op(Kind::kLoad, base); break;
    }
    bench.script(0).push_back(memory_op(ld, start + 1));
  }
  // context 1 competes for the pick in the second half
  for (int n = 0; n < 200; ++n)
    bench.script(1).push_back(memory_op(unit_op(Kind::kLoad, (kDataVpn + n % 4) * kPage + 64 * (n % 64)),
                                        n == 0 ? 400 + 400 * kRounds / 2 : -1));
  bench.run();
  const uint32_t hazard = bench.apb_read(context_reg(0, 0x24));
  char text[120];
  std::snprintf(text, sizeof(text), "HAZARD_CYCLES of context 0 %u, at least one per round (%d) expected", hazard,
                kRounds);
  Outcome outcome = finish(bench, hazard >= static_cast<uint32_t>(kRounds) && bench.stats().loads_checked >= 2 * kRounds, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// counterexample 2: the cancel of a trap meets the check of a squashed ST; a pending entry left
// behind would stop the context's stores after sixteen rounds
Outcome trap_in_store_check_cycle(uint64_t seed) {
  Cfg cfg = base_cfg("trap in store check cycle", seed);
  cfg.p_write = 1.0;
  cfg.pause_in_trap = true;
  cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  for (int page = 0; page < 4; ++page)
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, (kDataVpn + page) * kPage)));
  constexpr int kRounds = 42;
  for (int round = 0; round < kRounds; ++round) {
    const int64_t start = 400 + 300 * round;
    const uint64_t base = (kDataVpn + round % 4) * kPage + 0x40 * (1 + round % 60);
    ScriptOp held = held_op();
    held.after_previous = true;
    held.at = start - 10;
    bench.script(0).push_back(held);
    MemOp st = unit_op(Kind::kStore, base);
    random_data(rng, &st);
    bench.script(0).push_back(memory_op(st, start));
    // trap_valid rises from the ST's write cycle to three cycles after its check (pick + 3)
    const int64_t rise = start + round % 7;
    bench.hooks.push_back([rise](Bench& b) {
      if (b.cycle() == rise) b.release_held(0, true);
    });
    // after the trap, stores and a load of the same block
    for (int n = 0; n < 2; ++n) {
      MemOp again = unit_op(Kind::kStore, base);
      random_data(rng, &again);
      ScriptOp sop = memory_op(again);
      sop.after_previous = n == 0;
      bench.script(0).push_back(sop);
    }
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, base)));
  }
  Mix mix;
  mix.p_other_trap = 0.0;
  random_script(bench, 1, 150, mix);
  bench.run();
  return finish(bench, bench.stats().traps >= kRounds && bench.stats().stores_retired >= 2 * kRounds,
                "too few traps or retired stores");
}

// counterexample 3: a faulting ST, the core acknowledges in the first cycle of the trap record
// and writes an op in the next cycle, which is live
Outcome trap_ack_early_then_op(uint64_t seed) {
  Cfg cfg = base_cfg("trap ack early", seed);
  cfg.p_write = 1.0;
  cfg.trap_window_max = 0;
  cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  constexpr int kRounds = 24;
  for (int round = 0; round < kRounds; ++round) {
    const uint64_t page = (kDataVpn + round % kDataPages) * kPage;
    MemOp faulting = unit_op(Kind::kStore, kHoleVpn * kPage + 0x40 * (round % 60));
    random_data(rng, &faulting);
    ScriptOp first = memory_op(faulting);
    first.after_previous = true;
    bench.script(0).push_back(first);

    std::vector<uint32_t> index(32);
    for (auto& value : index) value = static_cast<uint32_t>(rng.below(2 * static_cast<int>(kPage))) & ~3u;
    MemOp st = round % 3 == 1 ? indexed_op(Kind::kStore, true, page, index) : unit_op(Kind::kStore, page + 0x40 * rng.below(60));
    random_data(rng, &st);
    MemOp ldx = indexed_op(Kind::kLoad, round % 2 == 0, page, index);
    // the op written in the cycle after the acknowledge, then the others behind it
    ScriptOp next = memory_op(round % 2 == 0 ? ldx : st);
    next.after_previous = true;
    bench.script(0).push_back(next);
    bench.script(0).push_back(memory_op(round % 2 == 0 ? st : ldx));
    bench.script(0).push_back(memory_op(st.mode == Mode::kUnit ? unit_op(Kind::kLoad, st.base) : ldx));
  }
  Mix mix;
  mix.p_other_trap = 0.0;
  random_script(bench, 1, 100, mix);
  bench.run();
  return finish(bench, bench.stats().traps >= kRounds && bench.stats().loads_checked >= 2 * kRounds,
                "too few traps or checked loads");
}

// design-review rows L6 to L11

// L6: retired stores whose write-port lookup finds no mapping; each frees its rows, range and
// entry, and a load of the same physical bytes behind it completes
Outcome write_lookup_fault(uint64_t seed) {
  Cfg cfg = base_cfg("L6", seed);
  cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  constexpr int kRounds = 21;
  for (int round = 0; round < kRounds; ++round) {
    const int64_t start = 400 + 800 * static_cast<int64_t>(round);
    const uint64_t vpn = 0x5000 + 16 * static_cast<uint64_t>(round);
    const uint64_t alias = vpn + 8;
    auto& table = bench.model().table(0);
    for (uint64_t page = 0; page < 2; ++page) {
      table.map(vpn + page, private_ppn(0, vpn + page), true, true);
      table.map(alias + page, private_ppn(0, vpn + page), true, true);
    }
    MemOp st;
    uint64_t lost = vpn + 1;
    uint64_t load_at = (alias + 1) * kPage;
    if (round % 3 == 0) {
      st = unit_op(Kind::kStore, vpn * kPage + 0x100);
      lost = vpn;
      load_at = alias * kPage + 0x100;
    } else if (round % 3 == 1) {
      // elements 16 and up lie on the page that is lost, so the first accesses are written
      st = strided_op(Kind::kStore, false, vpn * kPage + 0x800, 128);
    } else {
      std::vector<uint32_t> index(32);
      for (int e = 0; e < 16; ++e) index[e] = static_cast<uint32_t>(0x800 + 0x100 * e);
      st = indexed_op(Kind::kStore, true, vpn * kPage, index);
    }
    random_data(rng, &st);
    ScriptOp held = held_op();
    held.after_previous = true;
    held.at = start - 20;
    bench.script(0).push_back(held);
    bench.script(0).push_back(memory_op(st, start));
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, load_at)));
    bench.hooks.push_back([start, lost](Bench& b) {
      if (b.cycle() == start + 300) {
        b.model().table(0).unmap(lost);
        b.apb_start(true, kRegTlbInval, 0x1);
      }
      if (b.cycle() == start + 360) b.release_held(0, false);
    });
  }
  Mix mix;
  mix.p_other_trap = 0.0;
  random_script(bench, 1, 120, mix);
  bench.run();
  const uint32_t error = bench.apb_read(context_reg(0, kRegError));
  char text[120];
  std::snprintf(text, sizeof(text), "%d stores with a failed write lookup, ERROR of context 0 %#x", kRounds, error);
  Outcome outcome = finish(bench, (error & kErrorWriteLookup) != 0 && bench.stats().loads_checked >= kRounds, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// L7: a walk of a load that dies at a trap answers after the kill; the handler remaps the page
// (and invalidates) or maps a page that had none, and the restarted load must use the new tables
Outcome inval_after_dead_walk(uint64_t seed) {
  Cfg cfg = base_cfg("L7", seed);
  cfg.walker.latency_min = 60;
  cfg.walker.latency_max = 60;
  cfg.pause_in_trap = true;
  cfg.ctx_on[1] = cfg.ctx_on[2] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  constexpr int kRounds = 12;
  for (int round = 0; round < kRounds; ++round) {
    const int64_t start = 400 + 600 * static_cast<int64_t>(round);
    const uint64_t vpn = 0xB000 + 4 * static_cast<uint64_t>(round);
    const bool remap = round % 2 == 0;
    if (remap) bench.model().table(0).map(vpn, 0x61000 + 2 * static_cast<uint64_t>(round), true, true);
    ScriptOp held = held_op();
    held.after_previous = true;
    held.at = start - 10;
    bench.script(0).push_back(held);
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, vpn * kPage + 0x40), start));
    ScriptOp again = memory_op(unit_op(Kind::kLoad, vpn * kPage + 0x40), start + 300);
    again.after_previous = true;
    bench.script(0).push_back(again);
    auto trapped = std::make_shared<bool>(false);
    bench.hooks.push_back([start, vpn, round, remap, trapped](Bench& b) {
      if (!*trapped && b.cycle() > start && b.cycle() < start + 40 && b.walk_in_flight(0, vpn)) {
        *trapped = true;
        b.release_held(0, true);
      }
      if (b.cycle() == start + 150) {
        b.model().table(0).map(vpn, 0x61001 + 2 * static_cast<uint64_t>(round), true, true);
        if (remap) b.apb_start(true, kRegTlbInval, 0x1);
      }
    });
  }
  bench.run();
  int walks = 0;
  int rounds_ok = 0;
  for (int round = 0; round < kRounds; ++round) {
    int count = 0;
    for (const auto& walk : bench.walk_log) count += walk.first == 0 && walk.second == 0xB000 + 4 * static_cast<uint64_t>(round);
    walks += count;
    rounds_ok += count == 2;
  }
  char text[140];
  std::snprintf(text, sizeof(text), "access-port walks of the remapped pages %d (%d expected, two per round), rounds right %d of %d",
                walks, 2 * kRounds, rounds_ok, kRounds);
  Outcome outcome = finish(bench, rounds_ok == kRounds && bench.stats().traps >= kRounds, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// L8: index packets sent while their op waits in the request queue behind a long strided load
Outcome index_packet_early(uint64_t seed) {
  Cfg cfg = base_cfg("L8", seed);
  cfg.walker.latency_min = 30;
  cfg.walker.latency_max = 30;
  cfg.p_write = 1.0;
  cfg.p_index_start = 1.0;
  cfg.p_index_beat = 1.0;
  cfg.ctx_on[0] = cfg.ctx_on[1] = cfg.ctx_on[3] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();
  constexpr int kRounds = 8;
  std::vector<int64_t> starts;
  for (int round = 0; round < kRounds; ++round) {
    const int64_t start = 400 + 1500 * static_cast<int64_t>(round);
    // the first op after reset is written at once, whatever its cycle
    starts.push_back(round == 0 ? 0 : start);
    const uint64_t first = 0xC000 + 32 * static_cast<uint64_t>(round);
    for (int page = 0; page < 16; ++page) bench.model().table(2).map(first + page, private_ppn(2, first + page), true, true);
    std::vector<uint32_t> index(32);
    for (auto& value : index) value = static_cast<uint32_t>(rng.below(2 * static_cast<int>(kPage))) & ~3u;
    // sixteen elements on sixteen pages that all miss
    ScriptOp lds = memory_op(strided_op(Kind::kLoad, true, first * kPage + 0x20, static_cast<int32_t>(kPage)), start);
    lds.after_previous = true;
    bench.script(2).push_back(lds);
    bench.script(2).push_back(memory_op(unit_op(Kind::kLoad, (kDataVpn + 3) * kPage + 0x40 * round)));
    bench.script(2).push_back(memory_op(indexed_op(Kind::kLoad, true, kDataVpn * kPage, index)));
    MemOp stx = indexed_op(Kind::kStore, round % 2 == 0, (kDataVpn + 4) * kPage, index);
    random_data(rng, &stx);
    bench.script(2).push_back(memory_op(stx));
    bench.script(2).push_back(memory_op(indexed_op(Kind::kLoad, false, (kDataVpn + 4) * kPage, index)));
    if (round % 2 == 1) {
      // a vector-unit op that traps with the LDX behind the strided load; its packet may be void
      ScriptOp trapping = held_op();
      bench.script(2).push_back(trapping);
      bench.script(2).push_back(memory_op(indexed_op(Kind::kLoad, true, kDataVpn * kPage, index)));
      bench.script(2).push_back(memory_op(indexed_op(Kind::kLoad, false, kDataVpn * kPage, index)));
      bench.hooks.push_back([start](Bench& b) {
        if (b.cycle() == start + 40) b.release_held(2, true);
      });
    }
  }
  bench.run();

  // every round's first LDX packet completes before the strided load ahead of it has delivered
  int early = 0;
  std::string late;
  for (int round = 0; round < kRounds; ++round) {
    int64_t first_beat = -1;
    for (size_t n = 0; n < bench.load_beat_cycles.size(); ++n) {
      if (bench.load_beat_ctx[n] == 2 && bench.load_beat_cycles[n] >= starts[round]) {
        first_beat = bench.load_beat_cycles[n];
        break;
      }
    }
    bool found = false;
    int64_t first_packet = -1;
    for (const auto& packet : bench.index_packet_log) {
      if (packet.first != 2 || packet.second < starts[round]) continue;
      found |= packet.second < first_beat;
      if (first_packet < 0) first_packet = packet.second;
    }
    early += found;
    if (!found)
      late += " " + std::to_string(round) + " (start " + std::to_string(starts[round]) + ", first beat " +
              std::to_string(first_beat) + ", first packet " + std::to_string(first_packet) + ")";
  }
  const uint32_t error = bench.apb_read(context_reg(2, kRegError));
  char text[240];
  std::snprintf(text, sizeof(text), "rounds with a packet ahead of its op %d of %d (not:%s), ERROR of context 2 %#x",
                early, kRounds, late.c_str(), error);
  Outcome outcome = finish(bench, early == kRounds && (error & kErrorIndex) == 0, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// L11: failed write lookups of two contexts while write error responses of a third arrive every cycle
Outcome store_error_burst(uint64_t seed) {
  Cfg cfg = base_cfg("L11", seed);
  cfg.memory.fixed_latency = true;
  cfg.memory.p_arready = 1.0;
  cfg.memory.p_awready = 1.0;
  cfg.memory.p_wready = 1.0;
  cfg.p_write = 1.0;
  cfg.p_store_issue = 1.0;
  cfg.p_store_beat = 1.0;
  cfg.retire_delay_max = 0;
  cfg.walker.latency_min = 10;
  cfg.walker.latency_max = 10;
  cfg.walker.p_ready = 1.0;
  cfg.ctx_on[0] = false;
  Bench bench(cfg);
  standard_space(bench);
  Rng& rng = bench.rng();

  // context 1: twelve STS.W of stride 64, every block answering with an error
  for (int ctx = 1; ctx < kCtx; ++ctx) {
    ScriptOp held = held_op();
    held.at = 40;
    bench.script(ctx).push_back(held);
  }
  for (int n = 0; n < 12; ++n) {
    const uint64_t vpn = kDataVpn + 5 + n / 4;
    const uint64_t base = vpn * kPage + 0x400 * (n % 4);
    for (int e = 0; e < 16; ++e) bench.poison_write(private_ppn(1, vpn) * kPage + 0x400 * (n % 4) + 64 * e);
    MemOp sts = strided_op(Kind::kStore, true, base, 64);
    random_data(rng, &sts);
    bench.script(1).push_back(memory_op(sts));
  }

  // contexts 2 and 3: one store each, whose page loses its mapping before the store retires
  const uint64_t lost = 0xD000;
  for (int ctx = 2; ctx < kCtx; ++ctx) {
    bench.model().table(ctx).map(lost, private_ppn(ctx, lost), true, true);
    MemOp st = unit_op(Kind::kStore, lost * kPage + 0x40);
    random_data(rng, &st);
    bench.script(ctx).push_back(memory_op(st));
  }
  const int64_t release = 300;
  const int64_t offset = 30 + static_cast<int64_t>(seed % 8) * 6 + rng.below(6);
  bench.hooks.push_back([lost, release, offset](Bench& b) {
    if (b.cycle() == release - 100) {
      b.model().table(2).unmap(lost);
      b.model().table(3).unmap(lost);
      b.apb_start(true, kRegTlbInval, 0xC);
    }
    if (b.cycle() == release) b.release_held(1, false);
    if (b.cycle() == release + offset) b.release_held(2, false);
    if (b.cycle() == release + offset + 1) b.release_held(3, false);
  });
  bench.run();
  uint32_t error[kCtx];
  for (int ctx = 0; ctx < kCtx; ++ctx) error[ctx] = bench.apb_read(context_reg(ctx, kRegError));
  char text[160];
  std::snprintf(text, sizeof(text), "ERROR %#x %#x %#x (write error, lookup, lookup expected), write errors %lld",
                error[1], error[2], error[3], (long long)bench.stats().write_errors);
  const bool pass = (error[1] & kErrorWrite) != 0 && (error[2] & kErrorWriteLookup) != 0 &&
                    (error[3] & kErrorWriteLookup) != 0 && bench.stats().write_errors >= 150;
  Outcome outcome = finish(bench, pass, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// targets, with the fixed 24-cycle memory

double rate_over(const std::vector<int64_t>& cycles, size_t first, size_t last) {
  if (last >= cycles.size() || last <= first) return 0.0;
  return static_cast<double>(last - first + 1) / static_cast<double>(cycles[last] - cycles[first] + 1);
}

Cfg target_cfg(const std::string& name, uint64_t seed) {
  Cfg cfg = base_cfg(name, seed);
  cfg.memory.fixed_latency = true;
  cfg.p_write = 1.0;
  cfg.p_load_ready = 1.0;
  cfg.p_check_ready = 1.0;
  cfg.p_index_start = 1.0;
  cfg.p_index_beat = 1.0;
  cfg.p_store_issue = 1.0;
  cfg.p_store_beat = 1.0;
  cfg.retire_delay_max = 0;
  cfg.memory.p_arready = 1.0;
  cfg.memory.p_awready = 1.0;
  cfg.memory.p_wready = 1.0;
  cfg.walker.p_ready = 1.0;
  cfg.walker.latency_min = 10;
  cfg.walker.latency_max = 10;
  cfg.memory.p_interleave = 0.0;
  for (bool& on : cfg.ctx_on) on = false;
  cfg.ctx_on[0] = true;
  return cfg;
}

constexpr int kWarmOps = 16;
constexpr int kMeasuredOps = 1000;

Outcome load_rate(uint64_t seed) {
  Bench bench(target_cfg("load rate", seed));
  standard_space(bench);
  for (int n = 0; n < kWarmOps + kMeasuredOps; ++n)
    bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, (kDataVpn + n % 4) * kPage + 64 * (n % 64))));
  bench.run();
  const double rate = rate_over(bench.load_beat_cycles, 2 * kWarmOps, 2 * (kWarmOps + kMeasuredOps) - 1);
  char text[96];
  std::snprintf(text, sizeof(text), "unit-stride load stream %.3f beats per cycle, target 0.9", rate);
  Outcome outcome = finish(bench, rate >= 0.9, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// L2: unit-stride store stream on the write channel, with peak pending stores
Outcome store_rate(uint64_t seed) {
  Bench bench(target_cfg("store rate", seed));
  standard_space(bench);
  for (int n = 0; n < kWarmOps + kMeasuredOps; ++n) {
    MemOp st = unit_op(Kind::kStore, (kDataVpn + n % 4) * kPage + 64 * (n % 64));
    random_data(bench.rng(), &st);
    bench.script(0).push_back(memory_op(st));
  }
  bench.run();
  const double rate = rate_over(bench.memory().w_beat_cycles, 2 * kWarmOps, 2 * (kWarmOps + kMeasuredOps) - 1);

  // a pending entry lives from the pick, three cycles before the check, to the last write response
  const auto& lifetimes = bench.store_lifetimes;
  int64_t longest = 0;
  double mean = 0.0;
  for (int64_t lifetime : lifetimes) {
    longest = std::max(longest, lifetime + 3);
    mean += static_cast<double>(lifetime + 3);
  }
  if (!lifetimes.empty()) mean /= static_cast<double>(lifetimes.size());
  char text[240];
  std::snprintf(text, sizeof(text),
                "unit-stride store stream %.3f W beats per cycle, target 0.9; pending-entry lifetime mean %.1f, "
                "longest %lld cycles over %zu stores; peak pending stores %lld",
                rate, mean, (long long)longest, lifetimes.size(), (long long)bench.stats().max_pending_stores);
  Outcome outcome = finish(bench, rate >= 0.9, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// one access per cycle for strided and indexed ops, four 2-byte elements per access
Outcome strided_rate(uint64_t seed) {
  Bench bench(target_cfg("strided rate", seed));
  standard_space(bench);
  const int64_t gap = 400;
  struct Case {
    MemOp op;
    int accesses;
    int elements;
  };
  std::vector<uint32_t> spread(32);
  for (int i = 0; i < 32; ++i) spread[i] = static_cast<uint32_t>(64 * ((i * 7) % 32));
  std::vector<Case> cases = {
      {strided_op(Kind::kLoad, false, kDataVpn * kPage, 32), 32, 1},
      {strided_op(Kind::kLoad, false, kDataVpn * kPage + 0x800, -36), 32, 1},
      {strided_op(Kind::kLoad, true, kDataVpn * kPage, 64), 16, 1},
      {indexed_op(Kind::kLoad, false, kDataVpn * kPage, spread), 32, 1},
      {strided_op(Kind::kLoad, false, kDataVpn * kPage + 0x40, 2), 8, 4},
  };
  // a warm-up load of the page, then each case alone
  bench.script(0).push_back(memory_op(unit_op(Kind::kLoad, kDataVpn * kPage)));
  for (size_t k = 0; k < cases.size(); ++k) bench.script(0).push_back(memory_op(cases[k].op, gap * (k + 1)));
  bench.run();

  bool pass = true;
  std::string text;
  for (size_t k = 0; k < cases.size(); ++k) {
    std::vector<int64_t> cycles;
    std::vector<int> elements;
    for (size_t n = 0; n < bench.memory().ar_cycles.size(); ++n) {
      if (bench.memory().ar_cycles[n] >= gap * static_cast<int64_t>(k + 1) && bench.memory().ar_cycles[n] < gap * static_cast<int64_t>(k + 2)) {
        cycles.push_back(bench.memory().ar_cycles[n]);
        if (n < bench.ar_elements.size()) elements.push_back(bench.ar_elements[n]);
      }
    }
    const bool count_ok = static_cast<int>(cycles.size()) == cases[k].accesses;
    const bool back_to_back = !cycles.empty() && cycles.back() - cycles.front() + 1 == static_cast<int64_t>(cycles.size());
    bool elements_ok = static_cast<int>(elements.size()) == cases[k].accesses;
    for (int count : elements) elements_ok &= count == cases[k].elements;
    char line[128];
    std::snprintf(line, sizeof(line), "case %zu: %zu reads over %lld cycles, model %d reads of %d elements\n  ", k,
                  cycles.size(), cycles.empty() ? 0LL : (long long)(cycles.back() - cycles.front() + 1),
                  cases[k].accesses, cases[k].elements);
    text += line;
    pass &= count_ok && back_to_back && elements_ok;
  }
  Outcome outcome = finish(bench, pass, text);
  outcome.note += "\n  " + text;
  return outcome;
}

// four contexts streaming unit-stride loads: every 1,024-cycle window within 25 +- 2 points
Outcome fair_share(uint64_t seed) {
  Cfg cfg = target_cfg("fair share", seed);
  for (bool& on : cfg.ctx_on) on = true;
  Bench bench(cfg);
  standard_space(bench);
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    for (int n = 0; n < 2000; ++n)
      bench.script(ctx).push_back(memory_op(unit_op(Kind::kLoad, (kDataVpn + n % 4) * kPage + 64 * (n % 64))));
  }
  bench.run();

  // windows from the first cycle all four deliver to the first cycle one has finished
  int64_t start = 0;
  int64_t end = INT64_MAX;
  for (int ctx = 0; ctx < kCtx; ++ctx) {
    int64_t first = -1;
    int64_t last = -1;
    for (size_t n = 0; n < bench.load_beat_cycles.size(); ++n) {
      if (bench.load_beat_ctx[n] != ctx) continue;
      if (first < 0) first = bench.load_beat_cycles[n];
      last = bench.load_beat_cycles[n];
    }
    start = std::max(start, first + 200);
    end = std::min(end, last);
  }
  int windows = 0;
  double worst = 0.0;
  bool pass = true;
  for (int64_t from = start; from + 1024 <= end; from += 1024) {
    int64_t count[kCtx] = {};
    int64_t total = 0;
    for (size_t n = 0; n < bench.load_beat_cycles.size(); ++n) {
      if (bench.load_beat_cycles[n] < from || bench.load_beat_cycles[n] >= from + 1024) continue;
      ++count[bench.load_beat_ctx[n]];
      ++total;
    }
    for (int ctx = 0; ctx < kCtx; ++ctx) {
      const double share = total ? 100.0 * static_cast<double>(count[ctx]) / static_cast<double>(total) : 0.0;
      worst = std::max(worst, std::abs(share - 25.0));
      pass &= share >= 23.0 && share <= 27.0;
    }
    ++windows;
  }
  char text[128];
  std::snprintf(text, sizeof(text), "%d windows of 1,024 cycles, largest deviation from 25%% %.2f points, bound 2",
                windows, worst);
  Outcome outcome = finish(bench, pass && windows >= 4, text);
  outcome.note += std::string("\n  ") + text;
  return outcome;
}

// contexts 1 to 3 keep 90% of their load-beat rate while context 0 floods
double streaming_rate(uint64_t seed, int flood, int* errors) {
  Cfg cfg = target_cfg("isolation", seed);
  for (bool& on : cfg.ctx_on) on = true;
  cfg.walker.latency_min = 40;
  cfg.walker.latency_max = 40;
  cfg.p_reset = 0.0;
  if (flood == 3) cfg.trap_window_max = 0;
  Bench bench(cfg);
  standard_space(bench);
  for (int ctx = 1; ctx < kCtx; ++ctx) {
    for (int n = 0; n < 600; ++n)
      bench.script(ctx).push_back(memory_op(unit_op(Kind::kLoad, (kDataVpn + n % 4) * kPage + 64 * (n % 64))));
  }
  Rng rng(seed + 7);
  for (int n = 0; flood != 0 && n < 400; ++n) {
    if (flood == 3) {
      // LDX.W whose element 0 has no mapping; every op traps and the handler acknowledges at once
      std::vector<uint32_t> index(32);
      index[0] = static_cast<uint32_t>((0x20000 - kDataVpn) * kPage + 64 * (n % 64));
      for (int i = 1; i < 16; ++i) index[i] = static_cast<uint32_t>(64 * i + 4 * (n % 16));
      bench.script(0).push_back(memory_op(indexed_op(Kind::kLoad, true, kDataVpn * kPage, index)));
    } else if (flood == 1) {
      // indexed loads whose elements all miss the TLB or fault
      std::vector<uint32_t> index(32);
      for (int i = 0; i < 32; ++i) index[i] = static_cast<uint32_t>((n * 32 + i) * kPage);
      const uint64_t base = 0x10000 * kPage;
      for (int i = 0; i < 32; ++i) {
        const uint64_t vpn = 0x10000 + static_cast<uint64_t>(n * 32 + i);
        if (rng.chance(0.5)) bench.model().table(0).map(vpn, private_ppn(0, vpn), true, true);
      }
      bench.script(0).push_back(memory_op(indexed_op(Kind::kLoad, false, base, index)));
    } else {
      MemOp sts = strided_op(Kind::kStore, rng.chance(0.5), (kDataVpn + 8 + n % 8) * kPage + 4 * rng.below(64), 36);
      random_data(rng, &sts);
      bench.script(0).push_back(memory_op(sts));
    }
  }
  bench.run();
  int64_t first = INT64_MAX;
  int64_t last = 0;
  int64_t beats = 0;
  for (size_t n = 0; n < bench.load_beat_cycles.size(); ++n) {
    if (bench.load_beat_ctx[n] == 0) continue;
    first = std::min(first, bench.load_beat_cycles[n]);
    last = std::max(last, bench.load_beat_cycles[n]);
    ++beats;
  }
  if (errors) *errors += bench.errors();
  if (beats == 0) return -1.0;
  return static_cast<double>(beats) / static_cast<double>(last - first + 1);
}

Outcome isolation(uint64_t seed) {
  int errors = 0;
  const double alone = streaming_rate(seed, 0, &errors);
  const double indexed = streaming_rate(seed, 1, &errors);
  const double strided = streaming_rate(seed, 2, &errors);
  const double trapping = streaming_rate(seed, 3, &errors);
  Outcome outcome;
  char text[320];
  std::snprintf(text, sizeof(text),
                "contexts 1 to 3: %.3f beats per cycle alone, %.3f (ratio %.3f) under indexed loads that miss or fault, "
                "%.3f (ratio %.3f) under strided stores, %.3f (ratio %.3f) under LDX.W that trap at element 0 with "
                "an acknowledge at once, target 0.9",
                alone, indexed, alone > 0 ? indexed / alone : 0.0, strided, alone > 0 ? strided / alone : 0.0, trapping,
                alone > 0 ? trapping / alone : 0.0);
  outcome.pass = errors == 0 && alone > 0 && indexed >= 0.9 * alone && strided >= 0.9 * alone && trapping >= 0.9 * alone;
  outcome.note = std::string("  ") + text;
  if (errors != 0) outcome.note += "\n  " + std::to_string(errors) + " errors in the four runs' own checks";
  if (alone < 0 || indexed < 0 || strided < 0 || trapping < 0) outcome.note += "\n  a run delivered no beat";
  return outcome;
}

// a reset in mid-traffic, with an access on every port in the first cycle after it
Outcome reset_traffic(uint64_t seed) {
  Mix mix;
  return random_mix(seed, false, 0.004, mix, 150);
}

jv::env::TestRegistry registry() {
  jv::env::TestRegistry tests;
  Mix mix;
  tests["lsu_random_mix"] = [mix](uint64_t seed) { return random_mix(seed, false, 0.0, mix, 250); };
  tests["lsu_random_errors"] = [mix](uint64_t seed) { return random_mix(seed, true, 0.0, mix, 250); };
  Mix misaligned = mix;
  misaligned.p_misalign = 0.25;
  tests["lsu_misaligned"] = [misaligned](uint64_t seed) { return random_mix(seed, false, 0.0, misaligned, 150); };
  tests["lsu_reset_traffic"] = reset_traffic;
  tests["lsu_backpressure"] = backpressure;
  tests["lsu_shared_block"] = shared_block;
  tests["lsu_faults_unit"] = [](uint64_t seed) { return fault_positions(seed, Mode::kUnit, false); };
  tests["lsu_faults_strided_h"] = [](uint64_t seed) { return fault_positions(seed, Mode::kStrided, false); };
  tests["lsu_faults_strided_w"] = [](uint64_t seed) { return fault_positions(seed, Mode::kStrided, true); };
  tests["lsu_faults_indexed_h"] = [](uint64_t seed) { return fault_positions(seed, Mode::kIndexed, false); };
  tests["lsu_faults_indexed_w"] = [](uint64_t seed) { return fault_positions(seed, Mode::kIndexed, true); };
  tests["lsu_faulting_sts_then_st"] = faulting_sts_then_st;
  tests["target_lsu_store_stream"] = store_rate;
  tests["lsu_walk_reorder"] = walks_reordered;
  tests["lsu_write_errors"] = write_errors;
  tests["lsu_invalidate_walk"] = invalidate_walk;
  tests["lsu_protocol_errors"] = protocol_errors;
  tests["lsu_page_cross_store_load"] = page_cross_store_load;
  tests["lsu_trap_mid_index_packet"] = trap_mid_index_packet;
  tests["target_lsu_load_stream"] = load_rate;
  tests["target_lsu_strided"] = strided_rate;
  tests["target_lsu_share"] = fair_share;
  tests["target_lsu_isolation"] = isolation;
  tests["lsu_hazard_store_load_back_to_back"] = hazard_back_to_back;
  tests["lsu_trap_in_store_check_cycle"] = trap_in_store_check_cycle;
  tests["lsu_trap_ack_early_then_op"] = trap_ack_early_then_op;
  tests["lsu_write_lookup_fault"] = write_lookup_fault;
  tests["lsu_inval_after_dead_walk"] = inval_after_dead_walk;
  tests["lsu_index_packet_early"] = index_packet_early;
  tests["lsu_store_error_burst"] = store_error_burst;
  return tests;
}

}  // namespace
}  // namespace lsutb

int main(int argc, char** argv) {
  return jv::env::test_main(argc, argv, lsutb::registry());
}
