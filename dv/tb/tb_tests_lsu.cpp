#include <algorithm>
#include <cstdio>
#include <vector>

#include "jv_regs.h"
#include "tb_env.h"

using namespace tb;

namespace {

void init_regs(Env& e, int c) {
  for (int r = 0; r < kArchRegs; r++) e.push(c, load(unsigned(r), gen_vec(e.rng, PROF_NORMAL)));
}

ScriptOp planned(ScriptOp s, int64_t cycle) {
  s.at = cycle;
  return s;
}

ScriptOp checked(ScriptOp s, uint32_t mask, int64_t at = -1) {
  s.check = mask;
  s.check_at = at;
  return s;
}

// the index register of a load-store op, with indices that fit any base
Vec512 index_vec(Rng& r) {
  Vec512 v;
  for (int i = 0; i < 16; i++) v.w[i] = uint32_t(r.below(1u << 20)) & ~3u;
  return v;
}

int64_t packets_with(const Env& e, int c, bool want_void) {
  int64_t n = 0;
  for (const auto& x : e.index_log[c])
    if (x->got && x->is_void == want_void) n++;
  return n;
}

// every strided and indexed op in both sizes, at jv_top acting as LD and ST
void test_lsu_new_ops(Env& e) {
  for (int c = 0; c < 2; c++) init_regs(e, c);
  e.push(0, load(20, index_vec(e.rng)));
  e.push(0, load(21, index_vec(e.rng)));
  e.drain();
  static const unsigned kOps[] = {OPC_LDS_H, OPC_LDS_W, OPC_STS_H, OPC_STS_W,
                                  OPC_LDX_H, OPC_LDX_W, OPC_STX_H, OPC_STX_W};
  for (int round = 0; round < 3; round++) {
    for (unsigned opc : kOps) {
      unsigned reg = 4u + unsigned(e.rng.below(12));
      ScriptOp s = mem_op(opc, reg, round == 2 && !is_pair_op(opc) ? 21 : 20);
      if (is_load_op(opc)) {
        s.has_data = true;
        s.data = gen_vec(e.rng, PROF_NORMAL);
      }
      e.push(0, s);
      e.push(1, s);
      // a consumer of the loaded register, so a wrong register or data shows in the register dump
      if (is_load_op(opc)) e.push(0, mov(unsigned(24 + e.rng.below(4)), reg));
    }
    e.drain();
  }
  e.measure("index packets %lld (void %lld), indexed ops checked against the model %lld, store checks %lld",
            (long long)e.index_packets, (long long)e.void_packets, (long long)e.index_checked,
            (long long)e.checks_sent);
  if (e.index_checked < 24) e.error("only %lld indexed ops compared their packets", (long long)e.index_checked);
  if (e.void_packets) e.error("%lld void packets for ops that were all taken", (long long)e.void_packets);
  for (int c = 0; c < 2; c++)
    if (e.traps[c]) e.error("ctx %d trapped %lld times on legal memory ops", c, (long long)e.traps[c]);
  e.dump_regs(3);
  e.final_checks();
}

// an LDX.H or STX.H with an odd index pair is illegal and is owed a void packet
void test_lsu_index_pair_illegal(Env& e) {
  init_regs(e, 0);
  e.drain();
  static const unsigned kOps[] = {OPC_LDX_H, OPC_STX_H, OPC_LDX_W, OPC_STX_W};
  int illegal = 0;
  for (int i = 0; i < 8; i++) {
    unsigned opc = kOps[i % 4];
    unsigned vb = 2u * unsigned(e.rng.below(15)) + 1u;
    ScriptOp s = mem_op(opc, 6, vb);
    if (op_illegal(s.op) != is_pair_op(opc)) e.error("testbench rule: opcode %u with vb %u", opc, vb);
    illegal += op_illegal(s.op);
    e.push(0, s);
    e.push(0, mov(9, 6));
    e.drain();
  }
  int cause_illegal = 0;
  for (const ApbRecord& rec : e.trap_records[0]) cause_illegal += rec.cause == JV_CAUSE_ILLEGAL;
  e.measure("illegal ops %d, illegal traps %d, void packets %lld, packets with indices %lld", illegal, cause_illegal,
            (long long)packets_with(e, 0, true), (long long)packets_with(e, 0, false));
  if (cause_illegal != illegal) e.error("%d illegal traps for %d ops with an odd index pair", cause_illegal, illegal);
  if (packets_with(e, 0, true) != illegal) e.error("the illegal indexed ops were not each sent a void packet");
  e.dump_regs(1);
  e.final_checks();
}

// a store check with fault bits traps as memory fault at its lowest slot, and the store sends nothing
void test_lsu_store_fault(Env& e) {
  for (int c = 0; c < 2; c++) init_regs(e, c);
  e.drain();
  struct Case {
    unsigned opc;
    uint32_t mask;
  };
  static const Case kCases[] = {{OPC_ST, 0x00300000u},    {OPC_STS_W, 0xc0000000u}, {OPC_STS_H, 0x00000001u},
                                {OPC_STX_W, 0x0000000cu}, {OPC_STX_H, 0x00010000u}, {OPC_ST, 0x00008000u}};
  int64_t packets = 0;
  for (const Case& k : kCases) {
    for (int c = 0; c < 2; c++) packets -= int64_t(e.store_log[c].size());
    e.push(0, store(3));
    e.push(0, checked(mem_op(k.opc, 5, 8), k.mask));
    e.push(0, store(7));
    e.push(0, mov(10, 5));
    // the other context's stores stream past the trap
    for (int i = 0; i < 4; i++) e.push(1, mem_op(i % 2 ? OPC_STS_W : OPC_ST, unsigned(12 + i)));
    e.drain();
    for (int c = 0; c < 2; c++) packets += int64_t(e.store_log[c].size());
  }
  int faults = 0;
  for (const ApbRecord& rec : e.trap_records[0]) faults += rec.cause == JV_CAUSE_MEMFAULT;
  e.measure("memory-fault traps %d of %zu, store packets %lld", faults, sizeof kCases / sizeof kCases[0],
            (long long)packets);
  if (faults != int(sizeof kCases / sizeof kCases[0])) e.error("a faulting store check did not trap");
  // per case: the store ahead and the other context's four; the faulting store and the ones behind send nothing
  if (packets != 5 * int64_t(sizeof kCases / sizeof kCases[0])) e.error("store packets %lld", (long long)packets);
  e.dump_regs(3);
  e.final_checks();
}

// the first beat of each store packet of a context came after the check of its store
int late_beats(Env& e, int c, const std::vector<int64_t>& check_cycles, size_t first_packet) {
  int bad = 0;
  for (size_t i = 0; i < check_cycles.size() && first_packet + i < e.store_log[c].size(); i++)
    if (e.store_log[c][first_packet + i].first_cycle <= check_cycles[i]) bad++;
  return bad;
}

// design review L1: a store whose check is late sends nothing before it, and a store behind it waits too
void test_lsu_store_late_check(Env& e) {
  init_regs(e, 0);
  e.drain();
  int bad = 0;
  int64_t waited = 0;
  for (int trial = 0; trial < 6; trial++) {
    size_t first = e.store_log[0].size();
    size_t checks = e.check_log[0].size();
    int64_t start = e.cycle + 4;
    int delay = 40 + 20 * trial;
    e.push(0, planned(checked(mem_op(trial % 2 ? OPC_STS_H : OPC_ST, 4), 0, start + delay), start));
    // the younger store's check comes at once, and it must not pass the older one
    e.push(0, planned(store(5), start + 1));
    if (trial >= 3) e.push(0, planned(checked(mem_op(OPC_STX_W, 6, 8), 0, start + delay / 2), start + 2));
    e.drain();
    std::vector<int64_t> at;
    for (size_t i = checks; i < e.check_log[0].size(); i++) at.push_back(e.check_log[0][i].first);
    if (at.size() < 2 || e.store_log[0].size() < first + at.size()) {
      e.error("trial %d: %zu checks and %zu store packets", trial, at.size(), e.store_log[0].size() - first);
      continue;
    }
    // both packets follow the older store's late check
    bad += late_beats(e, 0, at, first);
    for (size_t i = 1; i < at.size(); i++)
      if (e.store_log[0][first + i].first_cycle <= at[0]) bad++;
    waited = std::max(waited, e.store_log[0][first].first_cycle - start);
  }
  e.measure("store packets ahead of their own or an older store's check %d; longest wait %lld cycles", bad,
            (long long)waited);
  if (bad) e.error("%d store packets left before a check they depend on", bad);
  if (waited < 140) e.error("the late checks did not hold the stores back");
  e.dump_regs(1);
  e.final_checks();
}

// a store behind an older store whose check is still outstanding, with the older one faulting or not
void test_lsu_store_behind_store(Env& e) {
  for (int c = 0; c < 2; c++) init_regs(e, c);
  e.drain();
  int bad = 0;
  for (int trial = 0; trial < 8; trial++) {
    bool fault = trial % 2 == 1;
    size_t first = e.store_log[0].size();
    size_t checks = e.check_log[0].size();
    int64_t start = e.cycle + 4;
    e.push(0, planned(checked(store(2), fault ? 0x00000100u : 0u, start + 60), start));
    e.push(0, planned(checked(mem_op(OPC_STS_W, 3), 0, start + 2), start + 1));
    e.push(0, planned(checked(store(4), 0, start + 3), start + 2));
    e.push(1, planned(store(9), start + 5));
    e.drain();
    size_t got = e.store_log[0].size() - first;
    if (fault) {
      // the older store traps, so nothing of this trial may reach the stream
      if (got) {
        e.error("trial %d: %zu store packets behind a faulting store", trial, got);
        bad++;
      }
      continue;
    }
    if (got != 3 || e.check_log[0].size() - checks != 3) {
      e.error("trial %d: %zu store packets", trial, got);
      bad++;
      continue;
    }
    int64_t older_check = e.check_log[0][checks].first;
    for (size_t i = 0; i < 3; i++)
      if (e.store_log[0][first + i].first_cycle <= older_check) bad++;
  }
  int faults = 0;
  for (const ApbRecord& rec : e.trap_records[0]) faults += rec.cause == JV_CAUSE_MEMFAULT;
  e.measure("store packets ahead of an older store's check %d, memory-fault traps %d", bad, faults);
  if (bad) e.error("%d stores passed an older store with an outstanding check", bad);
  if (faults != 4) e.error("%d memory-fault traps, expected 4", faults);
  e.dump_regs(3);
  e.final_checks();
}

// an LDX.H waits until its context holds credit for all four beats
void test_lsu_index_credit(Env& e) {
  init_regs(e, 0);
  e.drain();
  int bad = 0;
  for (int trial = 0; trial < 4; trial++) {
    e.index_hold[0] = true;
    size_t before = e.index_log[0].size();
    e.push(0, mem_op(trial % 2 ? OPC_LDX_W : OPC_STX_W, 10, 12));
    e.push(0, mem_op(trial % 2 ? OPC_LDX_H : OPC_STX_H, 11, 14));
    e.run(150);
    // the first packet took two of the four credits, and none came back
    if (e.index_log[0].size() != before + 2) {
      e.error("trial %d: %zu packets owed", trial, e.index_log[0].size() - before);
      bad++;
      continue;
    }
    const IndexOwed& h = *e.index_log[0][before + 1];
    if (!e.index_log[0][before]->got) bad++;
    if (h.first_cycle >= 0) {
      e.error("trial %d: the four-beat packet started with %d credits", trial, e.index_credit_mirror(0) + h.beats);
      bad++;
    }
    int64_t release = e.cycle;
    e.index_hold[0] = false;
    e.drain();
    if (!h.got || h.first_cycle <= release) bad++;
  }
  e.measure("lowest credit at a packet start %d", e.credit_low);
  if (bad) e.error("%d trials broke the credit rule", bad);
  e.dump_regs(1);
  e.final_checks();
}

// design review L5: a trap in the middle of an LDX.H packet, with credit full and with credit short
void test_lsu_index_trap(Env& e) {
  init_regs(e, 0);
  init_regs(e, 1);
  e.push(0, load(2, splat_bf16(0x7f00)));
  e.push(0, load(4, splat_f32(0)));
  e.push(0, load(5, splat_f32(0)));
  e.push(0, load(12, index_vec(e.rng)));
  e.push(0, load(13, index_vec(e.rng)));
  e.drain();
  e.set_ctrl(0, 1, true, RM_RNE);
  e.core[0].cfg.replay = true;
  int across = 0;
  int short_void = 0;
  for (int trial = 0; trial < 8; trial++) {
    bool credit_short = trial >= 4;
    size_t before = e.index_log[0].size();
    size_t flushes = e.flush_cycles[0].size();
    if (credit_short) {
      // one two-beat packet eats half the credit and none comes back until after the trap
      e.index_hold[0] = true;
      e.push(0, mem_op(OPC_LDX_W, 20, 12));
      e.run(60);
      before = e.index_log[0].size();
    }
    // 2^127 x 2^127 overflows, and the indexed loads behind it are squashed
    e.push(0, fmaw_vf(6, 2, 0x7f00, 4));
    e.push(0, mem_op(OPC_LDX_H, 21, 12));
    e.push(0, mem_op(trial % 2 ? OPC_STX_H : OPC_LDX_W, 22, 12));
    e.push(0, mov(23, 21));
    // the other context keeps its own indexed loads going
    for (int i = 0; i < 3; i++) e.push(1, mem_op(OPC_LDX_W, unsigned(16 + i), 12));
    e.run(80);
    e.index_hold[0] = false;
    e.drain();
    if (e.flush_cycles[0].size() == flushes) {
      e.error("trial %d: no trap", trial);
      continue;
    }
    int64_t flush = e.flush_cycles[0][flushes];
    if (e.index_log[0].size() <= before) continue;
    const IndexOwed& h = *e.index_log[0][before];
    if (!h.got) continue;
    // the packet started before the flush, so it is sent in full for its squashed op
    if (h.squashed && !h.is_void && h.beats == 4 && h.last_cycle > flush) across++;
    e.measure("trial %d: flush at %lld, LDX.H packet %s, beats %d from %lld to %lld", trial, (long long)flush,
              h.is_void ? "void" : "with indices", h.beats, (long long)h.first_cycle, (long long)h.last_cycle);
    if (credit_short && h.is_void) short_void++;
  }
  e.core[0].cfg.replay = false;
  e.set_ctrl(0, 1, false, RM_RNE);
  e.measure("squashed LDX.H packets started before the flush and completed after it %d, squashed LDX.H sent "
            "void under short credit %d, index packets %lld (void %lld)",
            across, short_void, (long long)e.index_packets, (long long)e.void_packets);
  if (across == 0) e.error("no trap fell between an LDX.H packet's start and its last beat");
  if (short_void == 0) e.error("no LDX.H waiting for credit was squashed and sent void");
  e.dump_regs(3);
  e.final_checks();
}

// checks of stores still in the issue queue are held until the stores are renamed
void test_lsu_check_early(Env& e) {
  init_regs(e, 0);
  e.drain();
  e.check_delay_max = 0;
  int early = 0;
  int faults = 0;
  for (int trial = 0; trial < 3; trial++) {
    int64_t start = e.cycle + 4;
    ScriptOp ld = load(1, gen_vec(e.rng, PROF_NORMAL));
    ld.beat_at = start + 200;
    e.push(0, planned(ld, start));
    // the convert queue (16 per context) fills with moves of the late register, so rename stops and the stores
    // wait behind
    for (int i = 0; i < 20; i++) e.push(0, mov(unsigned(8 + i % 4), 1));
    for (int i = 0; i < 6; i++) {
      uint32_t mask = trial == 2 && i == 2 ? 0x00040000u : 0u;
      e.push(0, checked(mem_op(i % 3 == 0 ? OPC_ST : i % 3 == 1 ? OPC_STS_H : OPC_STS_W, unsigned(16 + i)), mask));
    }
    size_t checks = e.check_log[0].size();
    size_t disps = e.disp_log[0].size();
    e.drain();
    // the checks of this trial that came before their stores were renamed
    for (size_t i = checks; i < e.check_log[0].size(); i++) {
      int64_t at = e.check_log[0][i].first;
      for (size_t d = disps; d < e.disp_log[0].size(); d++) {
        if (e.disp_log[0][d].second != e.check_tag_log[0][i]) continue;
        if (e.disp_log[0][d].first > at) early++;
      }
    }
    for (const ApbRecord& rec : e.trap_records[0]) faults += trial == 2 && rec.cause == JV_CAUSE_MEMFAULT;
  }
  e.measure("store checks that arrived before their store was renamed %d, memory faults %d", early, faults);
  if (early < 12) e.error("only %d checks arrived ahead of rename", early);
  if (faults != 1) e.error("%d memory faults from a held faulting check, expected 1", faults);
  e.dump_regs(1);
  e.final_checks();
}

// dropped, discarded and illegal memory ops: each mark, and their checks and packets at their positions
void test_lsu_marks(Env& e) {
  for (int c = 0; c < 3; c++) init_regs(e, c);
  e.drain();

  // context 1 breaks the contract while rename is stopped, so memory ops meet a full queue
  e.core[1].cfg.break_contract = true;
  e.contract_break_ok[1] = true;
  ScriptOp ld = load(1, gen_vec(e.rng, PROF_NORMAL));
  ld.beat_at = e.cycle + 150;
  e.push(1, ld);
  for (int i = 0; i < 10; i++) e.push(1, mov(unsigned(8 + i % 4), 1));
  for (int i = 0; i < 16; i++) {
    static const unsigned kOps[] = {OPC_ST, OPC_LDX_W, OPC_STX_H, OPC_LDS_H};
    e.push(1, mem_op(kOps[i % 4], unsigned(16 + i % 8), 20));
  }
  e.drain();
  e.core[1].cfg.break_contract = false;

  // context 2 writes memory ops while its trap is pending, and illegal memory ops
  e.core[2].cfg.ack_delay_min = e.core[2].cfg.ack_delay_max = 30;
  int64_t start = e.cycle + 4;
  ScriptOp bad;
  bad.op = make_op(20, 0, 0, 0, 0);
  e.push(2, planned(bad, start));
  for (int i = 0; i < 3; i++) {
    static const unsigned kOps[] = {OPC_STS_W, OPC_LDX_H, OPC_STX_W};
    ScriptOp s = mem_op(kOps[i], unsigned(17 + i), 20);
    s.at = start + 12 + i;
    s.force = true;
    e.push(2, s);
  }
  e.drain();
  e.push(2, mem_op(OPC_LDX_H, 5, 21));
  e.push(2, mem_op(OPC_STX_H, 5, 23));
  e.push(2, mem_op(OPC_STX_W, 5, 23));
  e.drain();
  e.core[2].cfg.ack_delay_min = e.core[2].cfg.ack_delay_max = 0;

  e.measure("write-cycle marks: taken %lld, dropped %lld, discarded %lld, illegal %lld; void packets %lld",
            (long long)e.mark_counts[0], (long long)e.mark_counts[1], (long long)e.mark_counts[2],
            (long long)e.mark_counts[3], (long long)e.void_packets);
  for (int k = 1; k < 4; k++)
    if (e.mark_counts[k] == 0) e.error("no write was marked %d", k);
  if (e.dropped[1] == 0) e.error("no memory op was dropped");
  e.dump_regs(7);
  e.final_checks();
}

// a check of a context with no store op waiting sets the check-protocol error bit, and later stores are unharmed
void test_lsu_check_protocol(Env& e) {
  init_regs(e, 0);
  init_regs(e, 1);
  e.drain();
  e.inject_check(1, 0x00000010u);
  e.run(20);
  uint32_t error = e.apb_read_wait(JV_CTX_REG(1, JV_REG_ERROR));
  uint32_t other = e.apb_read_wait(JV_CTX_REG(0, JV_REG_ERROR));
  e.measure("ERROR after a stray check: ctx 1 %02x, ctx 0 %02x", error, other);
  if (!(error & JV_ERROR_CHKPROTO)) e.error("the stray check did not set the check-protocol bit");
  if (other) e.error("the other context's ERROR is %02x", other);
  for (int i = 0; i < 4; i++) {
    e.push(1, store(unsigned(4 + i)));
    e.push(0, mem_op(OPC_STS_W, unsigned(8 + i)));
  }
  e.drain();
  e.apb_write_wait(JV_CTX_REG(1, JV_REG_ERROR), JV_ERROR_CHKPROTO);
  e.run(4);
  e.dump_regs(3);
  e.final_checks();
}

// random mixes of every memory op with faults, traps and late checks in four contexts
void test_lsu_random(Env& e) {
  Rng r(mix_hash(e.seed, 0x15a));
  e.load_gap_prob = 0.3;
  e.store_ready_prob = 0.6;
  e.check_delay_max = 12;
  e.credit_delay_max = 10;
  for (int c = 0; c < kCtx; c++) {
    e.core[c].cfg.write_prob = 0.4 + 0.6 * double(r.below(100)) / 100.0;
    e.core[c].cfg.ack_delay_min = 0;
    e.core[c].cfg.ack_delay_max = 6;
    e.set_ctrl(c, unsigned(r.range(1, 4)), c % 2 == 1, r.below(5));
    init_regs(e, c);
    e.push(c, load(30, index_vec(r)));
    e.push(c, load(31, index_vec(r)));
  }
  e.drain();
  for (int c = 0; c < kCtx; c++) {
    for (int i = 0; i < 400; i++) {
      unsigned pick = r.below(100);
      unsigned reg = unsigned(r.below(28));
      ScriptOp s;
      if (pick < 25) {
        s = fmaw_vv(2 * unsigned(r.below(6)), unsigned(12 + r.below(8)), unsigned(20 + r.below(8)),
                    2 * unsigned(r.below(6)));
      } else if (pick < 35) {
        s = mov(reg, unsigned(r.below(28)));
      } else if (pick < 95) {
        unsigned opc = pick < 45 ? OPC_LD : pick < 55 ? OPC_ST : unsigned(OPC_LDS_H + r.below(8));
        s = mem_op(opc, reg, 30);
        if (is_load_op(opc)) {
          s.has_data = true;
          s.data = gen_vec(r, PROF_NORMAL);
          if (r.chance(0.03)) s.fault[r.below(2)] = uint16_t(1u << r.below(16));
        } else if (r.chance(0.04)) {
          s.check = 1u << r.below(32);
        }
        if (r.chance(0.02)) s.op.vb = 29;
      } else {
        s = mem_op(r.chance(0.5) ? OPC_LDX_H : OPC_STX_H, reg, 31);
      }
      e.push(c, s);
    }
  }
  e.drain();
  for (int c = 0; c < kCtx; c++) e.set_ctrl(c, e.ctrl_weight[c], false, e.ctrl_rm[c]);
  int64_t traps = 0;
  for (int c = 0; c < kCtx; c++) traps += e.traps[c];
  e.measure("traps %lld, index packets %lld (void %lld), indexed ops checked %lld, store checks %lld",
            (long long)traps, (long long)e.index_packets, (long long)e.void_packets, (long long)e.index_checked,
            (long long)e.checks_sent);
  if (traps == 0 || e.index_checked == 0) e.error("the mix reached no trap or no indexed op");
  e.dump_regs();
  e.final_checks();
}

const TestRegistrar kLsuTests[] = {
    {"lsu_new_ops", test_lsu_new_ops},
    {"lsu_index_pair_illegal", test_lsu_index_pair_illegal},
    {"lsu_store_fault", test_lsu_store_fault},
    {"lsu_store_late_check", test_lsu_store_late_check},
    {"lsu_store_behind_store", test_lsu_store_behind_store},
    {"lsu_index_credit", test_lsu_index_credit},
    {"lsu_index_trap", test_lsu_index_trap},
    {"lsu_check_early", test_lsu_check_early},
    {"lsu_marks", test_lsu_marks, "+jv_contract_off=2"},
    {"lsu_check_protocol", test_lsu_check_protocol},
    {"lsu_random", test_lsu_random},
};

}  // namespace
