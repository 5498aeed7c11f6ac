#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "Vjv_top.h"
#include "jv_regs.h"
#include "tb_env.h"

using namespace tb;

namespace {

const unsigned kAllModes[6] = {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM, RM_DYN};
const unsigned kCtxMask = (1u << kCtx) - 1u;

// port values in reset and in the first cycle after it, and no APB wait state
struct PortProbe {
  Env* env = nullptr;
  int reset_run = 0;
  int64_t reset_cycles = 0;
  int64_t first_cycles = 0;
  int64_t apb_accesses = 0;
  int64_t trap_rise[kCtx];
  unsigned trap_valid = 0;
  int64_t load_accept = -1;  // last cycle with a load beat taken
  int load_accept_ctx = 0;
  int64_t load_stall_cycles = 0;
  int64_t store_stall_cycles = 0;
  int64_t store_stall_run = 0;
  bool store_valid = false;
  bool store_ready = false;
  bool apb_setup = false;  // psel without penable this cycle
  int64_t load_stall_run = 0;

  PortProbe() {
    for (int c = 0; c < kCtx; c++) trap_rise[c] = -1;
  }

  void sample() {
    Env& e = *env;
    Vjv_top* t = e.dut();
    if (!e.rst_n()) {
      reset_run++;
      reset_cycles++;
      if ((t->issue_afull & kCtxMask) != kCtxMask) e.error("issue_afull %x in reset", unsigned(t->issue_afull));
      if (t->s_axis_load_tready) e.error("s_axis_load_tready high in reset");
      if (t->m_axis_store_tvalid) e.error("m_axis_store_tvalid high in reset");
      if (t->s_apb_pready) e.error("s_apb_pready high in reset");
      if (reset_run >= 2 && (t->trap_valid || t->retire_valid || t->trap_cause || t->trap_tag || t->trap_element ||
                             t->trap_flags || t->retire_tag || t->retire_flags))
        e.error("trap or retire port not zero in reset cycle %d", reset_run);
      trap_valid = 0;
      store_valid = false;
      store_stall_run = 0;
      load_stall_run = 0;
      apb_setup = false;
      return;
    }
    reset_run = 0;

    if (e.cycle == e.reset_end()) {
      first_cycles++;
      if (!t->s_axis_load_tready) e.error("s_axis_load_tready low in the first cycle after reset");
      if (t->issue_afull & kCtxMask) e.error("issue_afull %x in the first cycle after reset", unsigned(t->issue_afull));
    }
    if (t->s_apb_psel && t->s_apb_penable) {
      apb_accesses++;
      if (!t->s_apb_pready) e.error("APB access phase to %03x with s_apb_pready low", unsigned(t->s_apb_paddr));
    }
    apb_setup = t->s_apb_psel && !t->s_apb_penable;

    unsigned tv = t->trap_valid & kCtxMask;
    for (int c = 0; c < kCtx; c++)
      if (((tv >> c) & 1) && !((trap_valid >> c) & 1)) trap_rise[c] = e.cycle;
    trap_valid = tv;

    if (t->s_axis_load_tvalid && t->s_axis_load_tready) {
      load_accept = e.cycle;
      load_accept_ctx = t->s_axis_load_tid;
    }
    if (t->s_axis_load_tvalid && !t->s_axis_load_tready) {
      load_stall_cycles++;
      load_stall_run++;
    } else {
      load_stall_run = 0;
    }
    store_valid = t->m_axis_store_tvalid;
    store_ready = t->m_axis_store_tready;
    if (store_valid && !store_ready) {
      store_stall_cycles++;
      store_stall_run++;
    } else {
      store_stall_run = 0;
    }
  }
};

std::shared_ptr<PortProbe> install_probe(Env& e) {
  auto probe = std::make_shared<PortProbe>();
  probe->env = &e;
  e.on_sample = [probe] { probe->sample(); };
  return probe;
}

// bursty TREADY of the store stream, bursty TVALID gaps of the load stream and per-context load holds
struct Streams {
  int store_left = 0;
  double store_ready = 1.0;
  int load_left = 0;
  double load_gap = 0.0;
  int hold_left[kCtx] = {};
  double hold_rate = 0.002;
  int64_t long_stalls = 0;

  void tick(Env& e, Rng& r) {
    if (--store_left <= 0) {
      unsigned pick = r.below(10);
      if (pick < 4) {
        store_ready = 1.0;
        store_left = r.range(5, 60);
      } else if (pick < 7) {
        store_ready = 0.0;
        store_left = r.range(5, 60);
      } else if (pick < 9) {
        store_ready = 0.2 + 0.1 * r.below(6);
        store_left = r.range(20, 100);
      } else {
        store_ready = 0.0;
        store_left = r.range(100, 400);
        long_stalls++;
      }
    }
    if (--load_left <= 0) {
      unsigned pick = r.below(10);
      if (pick < 4) {
        load_gap = 0.0;
        load_left = r.range(5, 80);
      } else if (pick < 7) {
        load_gap = 1.0;
        load_left = r.range(5, 60);
      } else if (pick < 9) {
        load_gap = 0.5;
        load_left = r.range(20, 100);
      } else {
        load_gap = 1.0;
        load_left = r.range(100, 300);
      }
    }
    for (int c = 0; c < kCtx; c++) {
      if (hold_left[c] > 0)
        hold_left[c]--;
      else if (r.chance(hold_rate))
        hold_left[c] = r.range(20, 300);
      e.load_hold[c] = hold_left[c] > 0;
    }
    e.store_ready_prob = store_ready;
    e.load_gap_prob = load_gap;
  }

  // settings that always make progress, for the drains the environment runs itself
  void calm(Env& e) {
    for (int c = 0; c < kCtx; c++) {
      hold_left[c] = 0;
      e.load_hold[c] = false;
    }
    store_left = load_left = 0;
    e.store_ready_prob = 0.7;
    e.load_gap_prob = 0.2;
  }
};

// op mix: cumulative percentages of FMAW.VV, FMAW.VF, FMA.VV, CVT.N, CVT.W, MOV, LD (ST is the rest)
struct OpMix {
  unsigned edge[7];
  double big;      // LD with data near the fp32 maximum
  double fault;    // LD with an element fault
  double illegal;
};

const OpMix kStressMix = {{20, 28, 36, 50, 56, 62, 84}, 0.06, 0.03, 0.01};
const OpMix kQuietMix = {{22, 30, 38, 52, 59, 66, 85}, 0.0, 0.0, 0.0};

ScriptOp stress_op(Rng& r, const OpMix& mix) {
  auto any = [&] { return r.below(32); };
  auto even = [&] { return 2 * r.below(16); };
  unsigned rm = kAllModes[r.below(6)];
  unsigned pick = r.below(100);
  ScriptOp s;
  if (pick < mix.edge[0]) {
    s = fmaw_vv(even(), any(), any(), even(), rm);
  } else if (pick < mix.edge[1]) {
    s = fmaw_vf(even(), any(), gen_bf16(r, r.chance(0.85) ? PROF_NORMAL : PROF_WIDE), even(), rm);
  } else if (pick < mix.edge[2]) {
    s = fma_vv(any(), any(), any(), any(), rm);
  } else if (pick < mix.edge[3]) {
    s = cvt_n(any(), even(), rm);
  } else if (pick < mix.edge[4]) {
    s = cvt_w(even(), any());
  } else if (pick < mix.edge[5]) {
    s = mov(any(), any());
  } else if (pick < mix.edge[6]) {
    Profile p = r.chance(mix.big) ? PROF_BIG : r.chance(0.05) ? PROF_WIDE : r.chance(0.03) ? PROF_TINY : PROF_NORMAL;
    s = load(any(), gen_vec(r, p));
    if (r.chance(mix.fault)) {
      s.fault[r.below(2)] = uint16_t(1u << r.below(16));
      if (r.chance(0.3)) s.fault[r.below(2)] |= uint16_t(r.next());
    }
    if (r.chance(0.01)) s.wrong_last = true;
  } else {
    s = store(any());
  }
  if (r.chance(mix.illegal)) {
    switch (r.below(3)) {
      case 0:
        s.op.opcode = 16 + r.below(16);
        break;
      case 1:
        s.op.rm = 5 + r.below(2);
        break;
      default:
        s = cvt_n(any(), 2 * r.below(16) + 1);
        break;
    }
  }
  return s;
}

void init_regs(Env& e, Rng& r, int c) {
  for (int reg = 0; reg < kArchRegs; reg++) e.push(c, load(unsigned(reg), gen_vec(r, PROF_NORMAL)));
}

void random_cores(Env& e, Rng& r) {
  for (int c = 0; c < kCtx; c++) {
    CoreConfig& k = e.core[c].cfg;
    k.write_prob = 0.3 + 0.7 * double(r.below(100)) / 100.0;
    k.see_delay = r.range(0, 2);
    k.ack_delay_min = 0;
    k.ack_delay_max = r.range(0, 12);
    k.manual_ack = false;
    k.replay = r.chance(0.3);
  }
}

// a move stream that writes bank 0 in one context and a burst of loads to bank 0 in another, placed next in both
// scripts, so the load writes wait, the landing area fills and TREADY drops
void pressure_burst(Env& e, Rng& r, int flood_ctx, int load_ctx) {
  auto& flood = e.core[flood_ctx].script;
  auto& loads = e.core[load_ctx].script;
  for (int i = 299; i >= 0; i--) flood.push_front(mov(unsigned(4 * (i % 8)), unsigned(4 * ((i + 3) % 8) + 1)));
  for (int i = 0; i < 40; i++) loads.push_front(load(unsigned(4 * (i % 8)), gen_vec(r, PROF_NORMAL)));
}

// steps with the streams and the apb agent until done() or the limit; false at the limit
bool run_with(Env& e, Rng& r, Streams& streams, const std::function<void()>& each, const std::function<bool()>& done,
              int64_t limit) {
  int64_t stop = e.cycle + limit;
  while (!done()) {
    if (e.cycle >= stop) return false;
    streams.tick(e, r);
    if (each) each();
    e.step();
  }
  return true;
}

// counter reads: exact where the testbench counts the same events, otherwise monotonic and at most one a cycle
struct CounterCheck {
  Env* env = nullptr;
  PortProbe* probe = nullptr;
  struct Seen {
    uint32_t value = 0;
    int64_t cycle = -1;
    int64_t epoch = -1;
  };
  std::map<uint32_t, Seen> seen;
  int64_t reads = 0;
  int64_t exact = 0;

  void check(uint32_t addr, uint32_t value, int64_t when) {
    Env& e = *env;
    reads++;
    int c = int((addr - JV_CTX_BASE) / JV_CTX_STRIDE);
    uint32_t offset = (addr - JV_CTX_BASE) % JV_CTX_STRIDE;
    Seen& s = seen[addr];
    int64_t epoch = e.reset_end();
    if (s.epoch == epoch) {
      if (value < s.value || int64_t(value - s.value) > when - s.cycle)
        e.error("ctx %d counter %02x read %u at %lld after %u at %lld", c, offset, value, (long long)when, s.value,
                (long long)s.cycle);
    } else if (int64_t(value) > when - epoch) {
      e.error("ctx %d counter %02x read %u %lld cycles after reset", c, offset, value, (long long)(when - epoch));
    }
    s.value = value;
    s.cycle = when;
    s.epoch = epoch;

    switch (offset) {
      case JV_REG_TRAP_COUNT: {
        int64_t lo = e.traps[c];
        int64_t hi = lo + (probe->trap_rise[c] == when ? 1 : 0);
        exact++;
        if (value < lo || value > hi)
          e.error("ctx %d: TRAP_COUNT %u, expected %lld (record rising now %d)", c, value, (long long)lo,
                  int(hi > lo));
        break;
      }
      case JV_REG_OPS_ACCEPTED:
        exact++;
        if (value < e.accepted[c] || value > e.accepted[c] + e.ambiguous[c])
          e.error("ctx %d: OPS_ACCEPTED %u, expected %lld to %lld", c, value, (long long)e.accepted[c],
                  (long long)(e.accepted[c] + e.ambiguous[c]));
        break;
      case JV_REG_OPS_DISCARDED:
        exact++;
        if (value < e.discarded[c] || value > e.discarded[c] + e.ambiguous[c])
          e.error("ctx %d: OPS_DISCARDED %u, expected %lld to %lld", c, value, (long long)e.discarded[c],
                  (long long)(e.discarded[c] + e.ambiguous[c]));
        break;
      case JV_REG_AFULL_CYCLES: {
        int64_t want = e.afull_cycles[c] - (e.afull(c) ? 1 : 0);
        exact++;
        if (value != uint32_t(want)) e.error("ctx %d: AFULL_CYCLES %u, expected %lld", c, value, (long long)want);
        break;
      }
      default:
        break;
    }
  }
};

// unmapped addresses that a partial decode would take for a real register, and unaligned ones
const uint32_t kHoles[] = {0x008, 0x00c, 0x010, 0x040, 0x0fc, 0x100 + 0x34, 0x100 + 0x30, 0x100 + 0x3c, 0x140 + 0x38,
                           0x180 + 0x38, 0x1c0 + 0x3c, 0x200, 0x204, 0x208, 0x240, 0x300, 0x304, 0x400, 0x500,
                           0x800, 0x900, 0xd00, 0xffc, 0x001, 0x006, 0x101, 0x102, 0x103, 0x105, 0x146, 0x1c9};

const uint32_t kCounters[] = {JV_REG_TRAP_COUNT, JV_REG_OPS_ACCEPTED, JV_REG_OPS_DISCARDED, JV_REG_FMA_SLOTS,
                              JV_REG_CVT_GROUPS, JV_REG_AFULL_CYCLES,  JV_REG_FMA_LOST};

// one transfer at a time: configuration writes, register and counter reads, read-only and unmapped writes
struct ApbTraffic {
  Env* env = nullptr;
  Rng* rng = nullptr;
  CounterCheck* counters = nullptr;
  double rate = 0.05;
  bool config = true;  // CTRL writes of weight, trap enable and rounding mode
  int64_t ctrl_writes = 0, weight_writes = 0, counter_reads = 0, read_only_writes = 0, hole_accesses = 0;
  int64_t alias_reads = 0;
  std::vector<std::pair<uint32_t, bool>> follow;  // registers to read next, and whether each is a counter

  void counter_read(uint32_t addr) {
    counter_reads++;
    CounterCheck* check = counters;
    env->apb_read(addr, [check, addr](uint32_t v, bool, int64_t when) { check->check(addr, v, when); });
  }

  void tick() {
    Env& e = *env;
    Rng& r = *rng;
    if (!e.apb_idle() || !e.rst_n() || !r.chance(rate)) return;

    // a queued transfer would go ahead of the first-cycle transfer after a reset, so reads that follow wait here
    if (!follow.empty()) {
      alias_reads++;
      if (follow.back().second)
        counter_read(follow.back().first);
      else
        e.apb_read(follow.back().first);
      follow.pop_back();
      return;
    }
    int c = int(r.below(kCtx));
    unsigned pick = r.below(100);
    if (pick < 18 && config) {
      unsigned weight = r.below(16);
      unsigned rm = r.below(8);
      bool trap = r.chance(0.5);
      unsigned strb = r.chance(0.7) ? 0xf : r.below(16);
      ctrl_writes++;
      if (strb & 1) weight_writes++;
      e.apb_write(JV_CTX_REG(c, JV_REG_CTRL),
                  (weight << JV_CTRL_WEIGHT_SHIFT) | (trap ? JV_CTRL_TRAP_EN_MASK : 0) | (rm << JV_CTRL_RM_SHIFT) |
                      uint32_t(r.next() & 0xfff8fef0u),
                  strb);
    } else if (pick < 45) {
      counter_read(JV_CTX_REG(c, kCounters[r.below(7)]));
    } else if (pick < 55) {
      static const uint32_t regs[] = {JV_REG_CTRL, JV_REG_FLAGS, JV_REG_ERROR, JV_REG_TRAP_INFO};
      e.apb_read(JV_CTX_REG(c, regs[r.below(4)]));
    } else if (pick < 60) {
      e.apb_read(r.chance(0.5) ? JV_REG_STATUS : JV_REG_ID);
    } else if (pick < 66) {
      e.apb_write(JV_CTX_REG(c, JV_REG_FLAGS), r.below(32), r.chance(0.8) ? 0xf : r.below(16));
    } else if (pick < 70) {
      e.apb_write(JV_CTX_REG(c, JV_REG_ERROR), r.below(4), 0xf);
    } else if (pick < 82) {
      // read-only: ignored without an error, so the counter reads after it stay consistent
      read_only_writes++;
      uint32_t data = r.chance(0.5) ? 0u : 0xffffffffu;
      unsigned which = r.below(10);
      uint32_t addr = which < 7 ? JV_CTX_REG(c, kCounters[which])
                    : which == 7 ? JV_CTX_REG(c, JV_REG_TRAP_INFO)
                    : which == 8 ? uint32_t(JV_REG_ID) : uint32_t(JV_REG_STATUS);
      e.apb_write(addr, data);
      if (which < 7) follow.push_back({addr, true});
    } else {
      hole_accesses++;
      uint32_t addr = kHoles[r.below(sizeof kHoles / sizeof kHoles[0])];
      // the environment checks PSLVERR and the zero read data of every access
      if (r.chance(0.6)) {
        e.apb_write(addr, r.chance(0.5) ? 0xffffffffu : 0x0004f10fu, 0xf);

        // a partial decode would have hit the register of the same offset in some context block
        uint32_t offset = addr & 0x3c;
        if (offset <= JV_REG_ERROR) follow.push_back({JV_CTX_REG(int((addr >> 6) & 3), offset), false});
      } else {
        e.apb_read(addr);
      }
    }
  }
};

const char* kResetPoints[] = {"a load beat taken in the cycle before",
                              "a load beat taken two cycles before",
                              "a load beat taken three cycles before",
                              "between the two beats of a load",
                              "a load beat valid and not taken",
                              "a store beat stalled for one cycle",
                              "a store beat stalled for four cycles",
                              "between the two beats of a stalled store packet",
                              "a store beat taken in the cycle before",
                              "a trap record rising in the cycle before",
                              "a trap record pending for three cycles",
                              "a trap record acknowledged in the cycle before",
                              "a trap record acknowledged in the first reset cycle",
                              "an APB setup phase in the cycle before",
                              "an APB write held in its access phase through reset",
                              "a random cycle"};
const int kResetPointCount = int(sizeof kResetPoints / sizeof kResetPoints[0]);

enum { POINT_TRAP_FIRST = 9, POINT_ACK_BEFORE = 11, POINT_ACK_IN_RESET = 12, POINT_TRAP_LAST = 12,
       POINT_APB_HELD = 14, POINT_RANDOM = 15 };

// whether the cycle just run is the reset point; the reset starts in the next cycle
bool at_point(Env& e, const PortProbe& p, int point, int trap_ctx) {
  switch (point) {
    case 0:
      return p.load_accept == e.cycle - 1;
    case 1:
      return p.load_accept == e.cycle - 2;
    case 2:
      return p.load_accept == e.cycle - 3;
    case 3:
      return p.load_accept == e.cycle - 1 && e.beats_owed(p.load_accept_ctx) % 2 == 1;
    case 4:
      return p.load_stall_run > 0;
    case 5:
      return p.store_stall_run == 1;
    case 6:
      return p.store_stall_run == 4;
    case 7:
      return e.store_mid_packet() && p.store_stall_run > 0;
    case 8:
      return p.store_valid && p.store_ready;
    case 9:
      return p.trap_rise[trap_ctx] == e.cycle - 1;
    case 10:
      return e.trap_valid(trap_ctx) && p.trap_rise[trap_ctx] == e.cycle - 3;
    case 11:
    case 12:
      return e.trap_valid(trap_ctx) && p.trap_rise[trap_ctx] <= e.cycle - 2;
    case 13:
    case 14:
      return p.apb_setup;
    default:
      return false;
  }
}

// resets the block, then an access on every port in the first cycle after the reset
struct ResetDriver {
  Env* env = nullptr;
  Rng* rng = nullptr;
  PortProbe* probe = nullptr;
  int shortest = 3;  // reset cycles
  int longest = 5;
  int count = 0;
  int loads_checked = 0;
  int apb_checked = 0;

  void reset_now(const char* where, const std::function<void()>& in_reset) {
    Env& e = *env;
    Rng& r = *rng;
    count++;
    int length = r.range(shortest, longest);
    e.measure("reset %d of %d cycles at cycle %lld after %s", count, length, (long long)e.cycle, where);

    // the first-cycle APB transfer has its setup phase in the last reset cycle
    e.apb_start_in_reset = true;
    int ctx = int(r.below(kCtx));
    int* completed = &apb_checked;
    auto first_cycle = [&e, completed](const char* what) {
      return [&e, completed, what](uint32_t, bool, int64_t when) {
        if (when != e.reset_end())
          e.error("the %s set up in reset completed %lld cycles after it", what, (long long)(when - e.reset_end()));
        else
          (*completed)++;
      };
    };
    switch (count % 5) {
      case 0:
        e.apb_read(JV_REG_ID, first_cycle("ID read"));
        break;
      case 1:
        e.apb_read(JV_REG_STATUS, [&e, completed](uint32_t v, bool, int64_t when) {
          if (v != JV_STATUS_RESET) e.error("STATUS %08x in the first cycle after reset, expected %08x", v, JV_STATUS_RESET);
          if (when == e.reset_end()) (*completed)++;
        });
        break;
      case 2: {
        uint32_t offset = r.chance(0.5) ? kCounters[r.below(7)] : uint32_t(JV_REG_TRAP_INFO);
        e.apb_read(JV_CTX_REG(ctx, offset), [&e, completed, offset](uint32_t v, bool, int64_t when) {
          if (v != 0) e.error("register %02x reads %08x in the first cycle after reset, expected 0", offset, v);
          if (when == e.reset_end()) (*completed)++;
        });
        break;
      }
      case 3:
        e.apb_write(JV_CTX_REG(ctx, JV_REG_CTRL),
                    unsigned(r.range(1, 15)) | JV_CTRL_TRAP_EN_MASK | (r.below(5) << JV_CTRL_RM_SHIFT));
        e.apb_read(JV_CTX_REG(ctx, JV_REG_CTRL));
        break;
      default:
        e.apb_read(JV_CTX_REG(ctx, JV_REG_CTRL), first_cycle("CTRL read"));
        break;
    }

    e.on_drive = [&e, in_reset] {
      if (!e.rst_n() && in_reset) in_reset();
    };
    e.reset(length);
    e.on_drive = nullptr;
    int64_t first = e.reset_end();

    // an op on every issue port, an acknowledge with no record, and an LD whose beat comes in the next cycle, the
    // earliest a load beat can come after reset (the probe checks TREADY in the first cycle)
    int load_ctx = int(r.below(kCtx));
    for (int c = 0; c < kCtx; c++) {
      ScriptOp s;
      if (c == load_ctx) {
        s = load(r.below(32), gen_vec(r, PROF_NORMAL));
        s.beat_at = first + 1;
      } else {
        switch (r.below(4)) {
          case 0:
            s = mov(r.below(32), r.below(32));
            break;
          case 1:
            s = store(r.below(32));
            break;
          case 2:
            s = fmaw_vv(2 * r.below(16), r.below(32), r.below(32), 2 * r.below(16), kAllModes[r.below(6)]);
            break;
          default:
            s.op = make_op(16 + r.below(16), 0, 0, 0, 0);
            break;
        }
      }
      s.at = first;
      e.push(c, s);
      e.manual_ack(c);
    }
    for (int c = 0; c < kCtx; c++) e.load_hold[c] = false;
    e.load_gap_prob = 0.0;
    e.step();
    for (int c = 0; c < kCtx; c++)
      if (e.core[c].last_write != first) e.error("ctx %d: no op written in the first cycle after reset", c);
    e.step();
    if (probe->load_accept != first + 1 || probe->load_accept_ctx != load_ctx)
      e.error("the beat of the LD written in the first cycle after reset was not taken in the next cycle");
    else
      loads_checked++;
  }
};

// checked random traffic in all four contexts, drained, and every register compared
void checked_run(Env& e, Rng& r, Streams& streams, ApbTraffic* apb, int ops, int64_t limit) {
  // the first-cycle ops may trap, and ops written before the core sees the record are discarded, so the register
  // loads wait for the drain
  streams.calm(e);
  e.drain();
  for (int c = 0; c < kCtx; c++) init_regs(e, r, c);
  e.drain();
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < ops; i++) e.push(c, stress_op(r, kStressMix));
  run_with(e, r, streams, [apb] { if (apb) apb->tick(); }, [&e] { return e.quiet(); }, limit);
  streams.calm(e);
  e.drain();
  e.dump_regs();
}

void random_ctrl(Env& e, Rng& r) {
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, unsigned(r.range(1, 4)), r.chance(0.7), r.below(5));
}

struct Bench {
  Env& e;
  Rng r;
  std::shared_ptr<PortProbe> probe;
  Streams streams;
  CounterCheck counters;
  ApbTraffic apb;
  ResetDriver driver;

  Bench(Env& env, uint64_t salt) : e(env), r(mix_hash(env.seed, salt)) {
    // the trap-latency bound has its own tests and known misses at unequal weights, so these runs report the
    // worst latency and check data, order and progress
    e.check_trap_latency = false;
    probe = install_probe(e);
    counters.env = &e;
    counters.probe = probe.get();
    apb.env = &e;
    apb.rng = &r;
    apb.counters = &counters;
    driver.env = &e;
    driver.rng = &r;
    driver.probe = probe.get();
  }

  void report() {
    e.measure("ports: %lld reset cycles checked, %lld first cycles after reset, %lld apb access phases, load stream "
              "stalled %lld cycles, store stream stalled %lld cycles",
              (long long)probe->reset_cycles, (long long)probe->first_cycles, (long long)probe->apb_accesses,
              (long long)probe->load_stall_cycles, (long long)probe->store_stall_cycles);
    e.measure("apb: %lld ctrl writes (%lld with a weight), %lld counter reads (%lld checked exactly), %lld read-only "
              "writes, %lld unmapped or unaligned accesses, %lld reads after them",
              (long long)apb.ctrl_writes, (long long)apb.weight_writes, (long long)counters.reads,
              (long long)counters.exact, (long long)apb.read_only_writes, (long long)apb.hole_accesses,
              (long long)apb.alias_reads);
  }
};

// a reset at each point of kResetPoints in turn, under checked traffic, and a checked run after each
void test_stress_reset_points(Env& e) {
  Bench b(e, 0x5e7);
  Rng& r = b.r;
  e.hang_cycles = 5000;
  int missed = 0;
  int rounds = 2;
  for (int round = 0; round < rounds; round++) {
    for (int point = 0; point < kResetPointCount; point++) {
      random_cores(e, r);
      random_ctrl(e, r);
      b.apb.rate = 0.08;
      bool trap_point = point >= POINT_TRAP_FIRST && point <= POINT_TRAP_LAST;
      int trap_ctx = int(r.below(kCtx));
      if (trap_point) {
        e.core[trap_ctx].cfg.manual_ack = true;
        e.set_ctrl(trap_ctx, e.ctrl_weight[trap_ctx], true, e.ctrl_rm[trap_ctx]);
      }
      for (int c = 0; c < kCtx; c++) init_regs(e, r, c);
      if (point == 4) {
        // two contexts alone: a move stream on bank 0 and, once it runs, loads to bank 0 until the landing fills
        int64_t loads_at = e.cycle + 400;
        for (int i = 0; i < 1200; i++)
          e.push(trap_ctx, mov(unsigned(4 * (i % 8)), unsigned(4 * ((i + 3) % 8) + 1)));
        for (int i = 0; i < 64; i++) {
          ScriptOp l = load(unsigned(4 * (i % 8)), gen_vec(r, PROF_NORMAL));
          l.at = i ? -1 : loads_at;
          e.push((trap_ctx + 1) % kCtx, l);
        }
      } else {
        for (int c = 0; c < kCtx; c++)
          for (int i = 0; i < 300; i++) {
            ScriptOp s = stress_op(r, kStressMix);
            if (trap_point && c == trap_ctx && r.chance(0.04)) s.op = make_op(16 + r.below(16), 0, 0, 0, 0);
            e.push(c, s);
          }
      }
      int64_t warmup = e.cycle + 300 + r.below(300);
      int64_t random_at = warmup + r.below(600);
      bool reached = run_with(e, r, b.streams,
                              [&] {
                                if (point == 4) {
                                  e.load_gap_prob = 0.0;
                                  e.store_ready_prob = 1.0;
                                  e.core[trap_ctx].cfg.write_prob = e.core[(trap_ctx + 1) % kCtx].cfg.write_prob = 1.0;
                                  for (int c = 0; c < kCtx; c++) e.load_hold[c] = false;
                                }
                                b.apb.tick();
                              },
                              [&] {
                                if (e.cycle < warmup && !trap_point) return false;
                                if (point == POINT_RANDOM) return e.cycle >= random_at;
                                return at_point(e, *b.probe, point, trap_ctx);
                              },
                              6000);
      if (!reached) {
        missed++;
        e.measure("reset point '%s' not reached in round %d", kResetPoints[point], round);
      }

      std::function<void()> in_reset;
      if (point == POINT_ACK_BEFORE && reached) {
        e.manual_ack(trap_ctx);
        e.step();
      } else if (point == POINT_ACK_IN_RESET) {
        auto cycles = std::make_shared<int>(0);
        unsigned mask = 1u << trap_ctx;
        in_reset = [&e, mask, cycles] {
          if ((*cycles)++ == 0) e.dut()->trap_ack = mask;
        };
      } else if (point == POINT_APB_HELD) {
        // an APB write to CTRL kept in its access phase while the block is in reset has no effect; the last reset
        // cycle is left to the setup phase of the first-cycle transfer
        uint32_t addr = JV_CTX_REG(int(r.below(kCtx)), JV_REG_CTRL);
        in_reset = [&e, addr] {
          if (e.apb_setup_in_reset()) return;
          Vjv_top* t = e.dut();
          t->s_apb_psel = 1;
          t->s_apb_penable = 1;
          t->s_apb_pwrite = 1;
          t->s_apb_paddr = addr;
          t->s_apb_pwdata = 0x0004010f;
          t->s_apb_pstrb = 0xf;
        };
      } else if (point == 4 || point == 0) {
        // a beat offered during reset is never taken
        in_reset = [&e] {
          Vjv_top* t = e.dut();
          t->s_axis_load_tvalid = 1;
          t->s_axis_load_tlast = 1;
        };
      }
      e.core[trap_ctx].cfg.manual_ack = false;
      b.driver.reset_now(kResetPoints[point], in_reset);
      random_cores(e, r);
      for (int c = 0; c < kCtx; c++) e.apb_read(JV_CTX_REG(c, JV_REG_CTRL));
      checked_run(e, r, b.streams, &b.apb, 150, 20000);
    }
  }
  e.measure("%d resets, %d at their point; %d first-cycle LD beats and %d first-cycle APB transfers checked",
            b.driver.count, b.driver.count - missed, b.driver.loads_checked, b.driver.apb_checked);
  b.report();
  if (missed > b.driver.count / 4) e.error("%d of %d reset points were not reached", missed, b.driver.count);
  if (b.probe->reset_cycles == 0) e.error("no reset cycle was checked");
  b.streams.calm(e);
  e.final_checks();
}

// resets at random cycles of random traffic, each with first-cycle accesses and a checked run after it
void reset_random(Env& e, int shortest, int longest, int resets) {
  Bench b(e, 0x7a9d);
  Rng& r = b.r;
  e.hang_cycles = 5000;
  b.apb.rate = 0.1;
  b.driver.shortest = shortest;
  b.driver.longest = longest;
  for (int i = 0; i < resets; i++) {
    random_cores(e, r);
    random_ctrl(e, r);
    for (int c = 0; c < kCtx; c++) init_regs(e, r, c);
    for (int c = 0; c < kCtx; c++)
      for (int k = 0; k < 400; k++) e.push(c, stress_op(r, kStressMix));
    int64_t at = e.cycle + r.range(50, 2500);
    run_with(e, r, b.streams, [&b] { b.apb.tick(); }, [&] { return e.cycle >= at; }, 5000);
    b.driver.reset_now("a random cycle", nullptr);
    checked_run(e, r, b.streams, &b.apb, 100, 20000);
  }
  e.measure("%d resets; %d first-cycle LD beats and %d first-cycle APB transfers checked", b.driver.count,
            b.driver.loads_checked, b.driver.apb_checked);
  b.report();
  b.streams.calm(e);
  e.final_checks();
}

void test_stress_reset_random(Env& e) { reset_random(e, 3, 5, 12); }

// resets of one and two cycles, which no rule of the interface forbids
void test_stress_reset_short(Env& e) { reset_random(e, 1, 2, 12); }

// long random traffic under bursty backpressure on both streams, load faults and all four contexts
void test_stress_backpressure(Env& e) {
  Bench b(e, 0xb9e5);
  Rng& r = b.r;
  e.hang_cycles = 5000;
  b.apb.rate = 0.03;
  b.apb.config = false;
  b.streams.hold_rate = 0.004;
  random_cores(e, r);
  static const unsigned weights[4][4] = {{1, 1, 1, 1}, {4, 2, 1, 1}, {1, 3, 7, 15}, {2, 2, 2, 2}};
  const unsigned* w = weights[e.seed % 4];
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, w[c], c != 0 || e.seed % 3 != 0, r.below(5));
  // every register is loaded before the traffic, so that the model knows each source of the burst below
  for (int c = 0; c < kCtx; c++) init_regs(e, r, c);
  e.drain();
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < 700; i++) e.push(c, stress_op(r, kStressMix));

  // one pressure burst at a random cycle, with the load stream running without gaps for a while
  int flood = int(e.seed % kCtx);
  int64_t burst_at = e.cycle + r.range(500, 3000);
  int64_t burst_end = -1;
  double pace[kCtx];
  bool finished = run_with(e, r, b.streams,
                           [&] {
                             if (e.cycle == burst_at) {
                               pressure_burst(e, r, flood, (flood + 1) % kCtx);
                               burst_end = e.cycle + 600;
                               e.measure("pressure burst from cycle %lld: moves in ctx %d, loads in ctx %d",
                                         (long long)e.cycle, flood, (flood + 1) % kCtx);
                               for (int c = 0; c < kCtx; c++) pace[c] = e.core[c].cfg.write_prob;
                             }
                             if (e.cycle < burst_end) {
                               e.load_gap_prob = 0.0;
                               e.store_ready_prob = 1.0;
                               for (int c = 0; c < kCtx; c++) e.load_hold[c] = false;
                               // rename is shared round robin, so the other two cores pause to let the moves
                               // write bank 0 in most cycles
                               for (int c = 0; c < kCtx; c++) e.core[c].cfg.write_prob = 0.0;
                               e.core[flood].cfg.write_prob = e.core[(flood + 1) % kCtx].cfg.write_prob = 1.0;
                             }
                             if (e.cycle == burst_end)
                               for (int c = 0; c < kCtx; c++) e.core[c].cfg.write_prob = pace[c];
                             b.apb.tick();
                           },
                           [&e] { return e.quiet(); }, 60000);
  if (!finished) e.error("the traffic did not finish in 60000 cycles");
  b.streams.calm(e);
  e.drain();
  int64_t traps = 0, faults = 0;
  for (int c = 0; c < kCtx; c++) {
    traps += e.traps[c];
    for (const auto& t : e.trap_records[c]) faults += t.cause == jv::CAUSE_MEMFAULT;
  }
  e.measure("weights %u:%u:%u:%u, %lld cycles, traps %lld (load faults %lld), long store stalls %lld", w[0], w[1],
            w[2], w[3], (long long)e.cycle, (long long)traps, (long long)faults, (long long)b.streams.long_stalls);
  b.report();
  if (faults == 0) e.error("no load fault trap was taken");
  if (b.probe->store_stall_cycles == 0) e.error("the store stream never stalled");
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, e.ctrl_weight[c], false, e.ctrl_rm[c]);
  e.dump_regs();
  e.final_checks();
}

// APB traffic while ops are in flight: CTRL changes at random times, counter reads, read-only and unmapped writes
void test_stress_apb(Env& e) {
  Bench b(e, 0xa9b);
  Rng& r = b.r;
  e.hang_cycles = 5000;
  b.apb.rate = 0.5;
  random_cores(e, r);
  for (int c = 0; c < kCtx; c++) init_regs(e, r, c);
  e.drain();
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < 600; i++) e.push(c, stress_op(r, kStressMix));
  bool finished = run_with(e, r, b.streams, [&b] { b.apb.tick(); }, [&e] { return e.quiet(); }, 60000);
  if (!finished) e.error("the traffic did not finish in 60000 cycles");
  b.streams.calm(e);
  e.drain();

  // every counter once more with the block idle
  for (int c = 0; c < kCtx; c++)
    for (uint32_t offset : kCounters) {
      uint32_t addr = JV_CTX_REG(c, offset);
      uint32_t v = e.apb_read_wait(addr);
      b.counters.check(addr, v, e.cycle);
    }
  b.report();
  if (b.apb.weight_writes == 0 || b.counters.exact == 0 || b.apb.hole_accesses == 0 || b.apb.read_only_writes == 0)
    e.error("a kind of APB access was never made");
  int64_t traps = 0;
  for (int c = 0; c < kCtx; c++) traps += e.traps[c];
  e.measure("%lld cycles, traps %lld", (long long)e.cycle, (long long)traps);
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, e.ctrl_weight[c], false, e.ctrl_rm[c]);
  e.dump_regs();
  e.final_checks();
}

// cores that write three ops after almost-full rises, with random pauses and the block stalled by both streams
void test_stress_contract(Env& e) {
  Bench b(e, 0xc0de);
  Rng& r = b.r;
  e.hang_cycles = 5000;
  b.apb.rate = 0.05;
  b.apb.config = false;
  b.streams.hold_rate = 0.006;
  random_cores(e, r);
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, unsigned(r.range(1, 4)), c % 2 == 1, RM_RNE);
  for (int c = 0; c < kCtx; c++) init_regs(e, r, c);
  e.drain();
  for (int c = 0; c < kCtx; c++)
    for (int i = 0; i < 900; i++) e.push(c, stress_op(r, c % 2 ? kStressMix : kQuietMix));

  // per context: pausing or not outside almost-full, and the pace of its three writes inside it
  int pause_left[kCtx] = {};
  double pace[kCtx];
  int thirds[kCtx] = {};
  int previous[kCtx] = {};
  for (int c = 0; c < kCtx; c++) pace[c] = 1.0;
  auto each = [&] {
    b.apb.tick();
    for (int c = 0; c < kCtx; c++) {
      CoreConfig& k = e.core[c].cfg;
      if (e.afull(c)) {
        if (e.core[c].afull_writes == 0) pace[c] = r.chance(0.5) ? 1.0 : 0.4;
        k.write_prob = pace[c];
      } else if (pause_left[c] > 0) {
        pause_left[c]--;
        k.write_prob = 0.0;
      } else {
        k.write_prob = 1.0;
        if (r.chance(0.02)) pause_left[c] = r.range(1, 40);
      }
    }
  };
  int64_t stop = e.cycle + 80000;
  while (!e.quiet() && e.cycle < stop) {
    b.streams.tick(e, r);
    each();
    e.step();
    for (int c = 0; c < kCtx; c++) {
      if (e.core[c].afull_writes == 3 && previous[c] < 3) thirds[c]++;
      previous[c] = e.core[c].afull_writes;
    }
  }
  if (!e.quiet()) e.error("the traffic did not finish in 80000 cycles");
  for (int c = 0; c < kCtx; c++) e.core[c].cfg.write_prob = 1.0;
  b.streams.calm(e);
  e.drain();
  for (int c = 0; c < kCtx; c++) {
    uint32_t error = e.apb_read_wait(JV_CTX_REG(c, JV_REG_ERROR));
    e.measure("ctx %d: %d third writes with almost-full high, %d writes with it high, %lld dropped, ERROR %08x", c,
              thirds[c], e.contract_reached[c], (long long)e.dropped[c], error);
    if (thirds[c] == 0) e.error("ctx %d never wrote its third op with almost-full high", c);
    if (error & JV_ERROR_OVERFLOW) e.error("ctx %d: issue-overflow error from a core that keeps the contract", c);
  }
  b.report();
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, e.ctrl_weight[c], false, e.ctrl_rm[c]);
  e.dump_regs();
  e.final_checks();
}

// a reset with a store packet cut after its first beat, or with the block idle, then stores whose second beat
// stalls
void test_stress_reset_store_cut(Env& e) {
  auto probe = install_probe(e);
  Rng r(mix_hash(e.seed, 0x57c7));
  int cuts = 0;
  for (int trial = 0; trial < 16; trial++) {
    int c = trial % kCtx;
    for (int k = 0; k < kCtx; k++) init_regs(e, r, k);
    e.store_ready_prob = 1.0;
    e.drain();
    if (trial % 2 == 0) {
      e.store_ready_prob = 0.0;
      e.push(c, store(unsigned(r.below(32))));
      e.run_until([&] { return probe->store_valid; }, 200, "the store beat");
      e.store_ready_prob = 1.0;
      e.step();
      if (!e.store_mid_packet()) {
        e.error("trial %d: the first beat was not taken", trial);
        continue;
      }
      e.store_ready_prob = 0.0;
      e.run(trial / 2 % 4);
      cuts++;
    }
    e.reset(2 + trial % 3);

    // a loaded register stored by every context, with the second beat of each packet held for a while
    int stall = 1 + trial / 4 * 3;
    for (int k = 0; k < kCtx; k++) {
      e.push(k, load(unsigned(k + 1), gen_vec(r, PROF_NORMAL)));
      e.push(k, store(unsigned(k + 1)));
    }
    int64_t stop = e.cycle + 2000;
    int held = 0;
    while (!e.quiet() && e.cycle < stop) {
      if (e.store_mid_packet() && held < stall) {
        e.store_ready_prob = 0.0;
        held++;
      } else {
        if (!e.store_mid_packet()) held = 0;
        e.store_ready_prob = 1.0;
      }
      e.step();
    }
    e.store_ready_prob = 1.0;
    e.drain();
    e.dump_regs();
  }
  e.measure("%d store packets cut by reset, %lld reset cycles checked", cuts, (long long)probe->reset_cycles);
  e.final_checks();
}

const TestRegistrar kStressTests[] = {
    {"stress_reset_store_cut", test_stress_reset_store_cut},
    {"stress_reset_points", test_stress_reset_points},
    {"stress_reset_random", test_stress_reset_random},
    {"stress_reset_short", test_stress_reset_short},
    {"stress_backpressure", test_stress_backpressure},
    {"stress_apb", test_stress_apb},
    {"stress_contract", test_stress_contract},
};

}  // namespace
