#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <vector>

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

// Context 1's FMAW P writes v10:v11 and its CVT.N A narrows them into v4 (bank 0) through the bypass. P is selected
// in s = start + 2, and A's groups leave the convert unit in x = s + 12 and x + 1. Context 0's FMA.VV and FMAW,
// selected in s + 4 and s + 6, write bank 0 back in x and x + 1, so both groups of A miss their direct write.
// Context 0's moves, chained on its FMAW Z of s + 2, then write bank 0 directly from x + 2 on, one per holder, so
// A waits in both buffers until about x + 2 + holders.
struct Rig {
  int64_t start = 0;
  size_t base[kCtx] = {};
};

Rig push_rig(Env& e, int holders) {
  Rig rig;
  rig.start = e.cycle + 20;
  for (int c = 0; c < kCtx; c++) rig.base[c] = e.write_log[c].size();
  int64_t w = rig.start;
  e.push(1, planned(fmaw_vv(10, 12, 13, 10), w));
  e.push(1, planned(cvt_n(4, 10), w + 1));
  e.push(0, planned(fmaw_vv(2, 4, 5, 2), w + 1));
  e.push(0, planned(fma_vv(8, 5, 6, 7), w + 2));
  e.push(0, planned(fmaw_vv(0, 10, 11, 0), w + 3));
  static const unsigned kHolder[6] = {12, 16, 20, 24, 28, 4};
  e.push(0, planned(mov(kHolder[0], 2), w + 4));
  for (int i = 1; i < holders && i < 6; i++) e.push(0, planned(mov(kHolder[i], 13), w + 4 + i));
  return rig;
}

// Contexts 0 to 2 are loaded one at a time, so that no load leaves its bank. Context 3 then writes ten of its
// bank-0 registers behind a load whose beats come late, so that the last of them go to other banks, and once they
// commit bank 0 has two free registers more than the eight of reset, which the longest rig needs.
void setup(Env& e) {
  const int spare = kCtx - 1;
  if (spare != 3) {
    e.error("the write-buffer tests need four contexts");
    throw Abort();
  }
  e.log_buffer = true;
  for (int c = 0; c < 3; c++) {
    init_regs(e, c);
    e.drain();
  }
  ScriptOp held = load(1, gen_vec(e.rng, PROF_NORMAL));
  held.beat_at = e.cycle + 60;
  e.push(spare, held);
  for (int i = 0; i < 10; i++) e.push(spare, load(4 * unsigned(i % 8), gen_vec(e.rng, PROF_NORMAL)));
  e.drain();
  if (e.spilled[spare] < 2)
    e.error("context 3 placed %lld of its loads outside bank 0, the rigs need 2", (long long)e.spilled[spare]);
  for (int c = 0; c < 3; c++)
    if (e.spilled[c]) e.error("ctx %d: %lld loads placed outside their bank", c, (long long)e.spilled[c]);
  for (auto& count : e.spilled) count = 0;
}

// a result placed outside its bank changes the rig's bank conflicts and writebacks
void check_placement(Env& e) {
  for (int c = 0; c < kCtx; c++)
    if (e.spilled[c]) e.error("ctx %d: %lld results placed outside their bank, so the rig's timing does not hold", c,
                              (long long)e.spilled[c]);
}

// the tag of the index-th op that the rig and the test wrote on context c's port
int tag_of(const Env& e, const Rig& rig, int c, size_t index) {
  size_t at = rig.base[c] + index;
  return at < e.write_log[c].size() ? int(e.write_log[c][at].second) : -1;
}

int64_t retire_of(const Env& e, const Rig& rig, int c, int tag) {
  for (const auto& r : e.retire_log[c])
    if (r.first > rig.start && int(r.second) == tag) return r.first;
  return -1;
}

const DispRecord* disp_of(const Env& e, const Rig& rig, int c, int tag) {
  for (const auto& d : e.disp_records[c])
    if (d.cycle > rig.start && int(d.tag) == tag) return &d;
  return nullptr;
}

// the cycle a group entered the FMA lanes (unit 0) or the convert unit (unit 2)
int64_t group_at(const Env& e, const Rig& rig, int unit, int c, int tag, int group) {
  for (const auto& g : e.group_events)
    if (g.unit == unit && g.cycle > rig.start && g.ctx == c && int(g.tag) == tag && g.group == group) return g.cycle;
  return -1;
}

const CvtResult* result_of(const Env& e, const Rig& rig, int c, int tag, int half) {
  for (const auto& r : e.cvt_results)
    if (r.left > rig.start && r.ctx == c && int(r.tag) == tag && r.half == half) return &r;
  return nullptr;
}

bool fma_writes_bank(const Env& e, int c, int64_t cycle, int bank) {
  for (const auto& f : e.fma_writebacks)
    if (f.cycle == cycle && f.ctx == c && f.pd >= 0 && (f.pd & 3) == bank) return true;
  return false;
}

// the granted store or index reads of a register half
std::vector<int64_t> mem_reads_of(const Env& e, int64_t from, int pd, int half) {
  std::vector<int64_t> cycles;
  for (const auto& r : e.mem_reads)
    if (r.cycle > from && r.pd == pd && r.half == half) cycles.push_back(r.cycle);
  return cycles;
}

const int kLongWait[2] = {4, 4};

// what the rig made of A
struct Parked {
  bool found = false;
  int tag = -1;
  int pd = -1;
  int64_t left[2] = {-1, -1};
  int64_t written[2] = {-1, -1};
  int64_t commit = -1;
  // A committed before its last half was written, as the specification allows. Only then are readers required
  // to meet the buffered data, and a block that holds the commit until the drain fails wbuf_read_commit_timing.
  bool committed_waiting = false;
};

// Both halves of A must have missed their write in the cycle they left for a writeback of context 0 to bank 0,
// group 0 for writebacks in two consecutive cycles, and half h must have waited at least wait[h] cycles for its
// drain unless its register was freed first.
Parked check_parked(Env& e, const Rig& rig, const int* wait) {
  Parked a;
  a.tag = tag_of(e, rig, 1, 1);
  const CvtResult* half[2] = {result_of(e, rig, 1, a.tag, 0), result_of(e, rig, 1, a.tag, 1)};
  if (a.tag < 0 || !half[0] || !half[1]) {
    e.error("the convert op A of context 1 (tag %02x) left no result in both halves", a.tag & 0xff);
    return a;
  }
  a.found = true;
  a.pd = half[0]->pd;
  int bank = a.pd & 3;
  for (int h = 0; h < 2; h++) {
    a.left[h] = half[h]->left;
    a.written[h] = half[h]->written;
    if (!fma_writes_bank(e, 0, a.left[h], bank))
      e.error("A half %d left the convert unit in %lld without a writeback of context 0 to its bank %d", h,
              (long long)a.left[h], bank);
  }
  if (!fma_writes_bank(e, 0, a.left[0] + 1, bank))
    e.error("no writeback of context 0 to bank %d in %lld, the cycle after A's group 0 left", bank,
            (long long)(a.left[0] + 1));
  int64_t retire = retire_of(e, rig, 1, a.tag);
  a.commit = retire < 0 ? -1 : retire - 1;
  int64_t last = std::max(a.written[0], a.written[1]);
  a.committed_waiting = a.commit >= 0 && (half[0]->dropped || half[1]->dropped || a.written[0] < 0 ||
                                          a.written[1] < 0 || a.commit < last);
  e.measure("A (p%d, bank %d) left the convert unit in %lld and %lld, written in %lld and %lld%s%s, committed in "
            "%lld%s",
            a.pd, bank, (long long)a.left[0], (long long)a.left[1], (long long)a.written[0], (long long)a.written[1],
            half[0]->dropped ? ", half 0 dropped" : "", half[1]->dropped ? ", half 1 dropped" : "",
            (long long)a.commit, a.committed_waiting ? ", before its drain" : ", not before its drain");
  for (int h = 0; h < 2; h++) {
    if (half[h]->dropped) continue;
    if (a.written[h] < 0 || a.written[h] - a.left[h] < wait[h])
      e.error("A half %d waited %lld cycles in its write buffer, the test needs %d", h,
              (long long)(a.written[h] - a.left[h]), wait[h]);
  }
  return a;
}

// a reader of A in context 1 must be waiting for it when its group 1 leaves, and with commits before the drain it
// must read the half while the half still waits, the drain cycle included (the read then takes the entry's data)
void check_read(Env& e, const Parked& a, const char* what, int half, int64_t dispatch, int64_t read) {
  if (dispatch < 0 || dispatch > a.left[1]) {
    e.error("%s was dispatched in %lld, not before A's group 1 left in %lld", what, (long long)dispatch,
            (long long)a.left[1]);
    return;
  }
  if (read < 0) {
    e.error("%s never read A half %d", what, half);
    return;
  }
  bool during = a.written[half] < 0 || read <= a.written[half];
  e.measure("%s read A half %d in %lld, %s", what, half, (long long)read,
            during ? "while it waited in its write buffer" : "after its drain");
  if (read <= a.left[half])
    e.error("%s read A half %d in %lld, before the half left the convert unit in %lld", what, half, (long long)read,
            (long long)a.left[half]);
  if (a.committed_waiting && !during)
    e.error("%s read A half %d in %lld after its drain in %lld, although A committed in %lld and its buffered "
            "result was ready from %lld",
            what, half, (long long)read, (long long)a.written[half], (long long)a.commit, (long long)a.left[half]);
}

void finish(Env& e) {
  check_placement(e);

  // buffer logs for traced runs
  if (std::getenv("JV_TB_TRACE")) {
    for (const auto& r : e.cvt_results)
      printf("cvt ctx %d tag %02x g%d p%d h%d left %lld written %lld%s\n", r.ctx, r.tag, r.group, r.pd, r.half,
             (long long)r.left, (long long)r.written, r.dropped ? " dropped" : "");
    for (const auto& f : e.fma_writebacks)
      printf("fma wb %lld ctx %d tag %02x g%d p%d\n", (long long)f.cycle, f.ctx, f.tag, f.group, f.pd);
  }
  e.dump_regs(3);
  e.final_checks();
}

// the first flush of context c after the rig started, or -1
int64_t flush_after(const Env& e, const Rig& rig, int c) {
  for (int64_t f : e.flush_cycles[c])
    if (f > rig.start) return f;
  return -1;
}

// At the flush of a trap, A must have a half still in its buffer, written in the flush cycle or later, and the
// younger convert op C2 must have a half that left the unit before the flush and was not yet written. A's halves
// always drain. C2's halves drain too when its context is not the one flushed, and never when it is.
void check_flush(Env& e, const Rig& rig, const Parked& a, int c, int younger, int64_t flush, bool squashed) {
  bool a_waits = false;
  for (int h = 0; h < 2; h++) {
    const CvtResult* r = result_of(e, rig, 1, a.tag, h);
    if (r->dropped || r->written < 0) e.error("A half %d was never written", h);
    a_waits = a_waits || r->written >= flush;
  }
  int waiting = 0, left = 0;
  for (int h = 0; h < 2; h++) {
    const CvtResult* r = result_of(e, rig, c, younger, h);
    if (!r) continue;
    left++;
    if (r->left >= flush || (r->written >= 0 && r->written < flush)) continue;
    waiting++;
    if (squashed && r->written >= 0)
      e.error("C2 half %d of the flushed context was written in %lld, after the flush in %lld", h,
              (long long)r->written, (long long)flush);
    if (!squashed && r->written < 0) e.error("C2 half %d was never written, although its context did not trap", h);
    e.measure("C2 half %d (p%d) left in %lld and waited at the flush in %lld, %s", h, r->pd, (long long)r->left,
              (long long)flush, r->written < 0 ? "never written" : "written later");
  }
  e.measure("at the flush in %lld: A %s, %d of C2's %d halves that left the unit waiting", (long long)flush,
            a_waits ? "still waiting" : "drained", waiting, left);
  if (a.committed_waiting && (!a_waits || waiting == 0))
    e.error("A committed before its drain, but at the flush A %s and %d halves of C2 waited, so the test did not "
            "reach a committed and an uncommitted result waiting at the trap",
            a_waits ? "waited" : "no longer waited", waiting);
}

// Two FMAW.VF of context 1 read both halves of A as va. The second follows the first in the slot, so its group 1
// reads A's half 1 in x + 6, the cycle in which the rig's A drains.
void test_wbuf_read_fma(Env& e) {
  setup(e);
  Rig rig = push_rig(e, 4);
  e.push(1, fmaw_vf(18, 4, 0x3f80, 18));
  e.push(1, fmaw_vf(22, 4, 0x4000, 22));
  e.drain();

  Parked a = check_parked(e, rig, kLongWait);
  if (!a.found) return;
  for (int k = 0; k < 2; k++) {
    int reader = tag_of(e, rig, 1, size_t(2 + k));
    const DispRecord* d = disp_of(e, rig, 1, reader);
    for (int g = 0; g < 2; g++) {
      // a conflict-free group reads the register file in the cycle before it enters the lanes
      int64_t in = group_at(e, rig, 0, 1, reader, g);
      static const char* const what[2][2] = {{"first FMAW.VF, group 0", "first FMAW.VF, group 1"},
                                             {"second FMAW.VF, group 0", "second FMAW.VF, group 1"}};
      check_read(e, a, what[k][g], g, d ? d->cycle : -1, in < 0 ? -1 : in - 1);
    }
  }
  finish(e);
}

// a move and a widening convert of context 1 read A from the register file, because the convert bypass carries
// only FMA results
void test_wbuf_read_convert(Env& e) {
  setup(e);
  Rig rig = push_rig(e, 4);
  e.push(1, mov(21, 4));
  e.push(1, cvt_w(22, 4));
  e.drain();

  Parked a = check_parked(e, rig, kLongWait);
  if (!a.found) return;
  int move = tag_of(e, rig, 1, 2);
  int widen = tag_of(e, rig, 1, 3);
  const DispRecord* dm = disp_of(e, rig, 1, move);
  const DispRecord* dw = disp_of(e, rig, 1, widen);
  // a convert group reads the register file in the cycle after its select, one cycle before it enters the unit
  int64_t in = group_at(e, rig, 2, 1, move, 0);
  for (int h = 0; h < 2; h++) check_read(e, a, h ? "MOV, half 1" : "MOV, half 0", h, dm ? dm->cycle : -1, in - 1);
  for (int g = 0; g < 2; g++) {
    int64_t wide_in = group_at(e, rig, 2, 1, widen, g);
    check_read(e, a, g ? "CVT.W group 1" : "CVT.W group 0", g, dw ? dw->cycle : -1, wide_in < 0 ? -1 : wide_in - 1);
  }
  finish(e);
}

// a store of v4 reads A after A has committed
void test_wbuf_read_store(Env& e) {
  setup(e);
  Rig rig = push_rig(e, 4);
  e.push(1, store(4));
  e.drain();

  Parked a = check_parked(e, rig, kLongWait);
  if (!a.found) return;
  int st = tag_of(e, rig, 1, 2);
  const DispRecord* d = disp_of(e, rig, 1, st);
  for (int h = 0; h < 2; h++) {
    std::vector<int64_t> reads = mem_reads_of(e, rig.start, a.pd, h);
    int64_t read = reads.empty() ? -1 : reads.front();
    check_read(e, a, h ? "ST, half 1" : "ST, half 0", h, d ? d->cycle : -1, read);
    if (read >= 0 && read <= a.commit)
      e.error("the store read A half %d in %lld, not after A committed in %lld", h, (long long)read,
              (long long)a.commit);
  }
  if (retire_of(e, rig, 1, st) < 0) e.error("the store of v4 (tag %02x) did not retire", st & 0xff);
  finish(e);
}

// an LDX.W of context 1 sends v4 as its index register
void test_wbuf_read_index(Env& e) {
  setup(e);
  Rig rig = push_rig(e, 4);
  e.push(1, mem_op(OPC_LDX_W, 22, 4));
  e.drain();

  Parked a = check_parked(e, rig, kLongWait);
  if (!a.found) return;
  int ldx = tag_of(e, rig, 1, 2);
  const DispRecord* d = disp_of(e, rig, 1, ldx);
  for (int h = 0; h < 2; h++) {
    std::vector<int64_t> reads = mem_reads_of(e, rig.start, a.pd, h);
    check_read(e, a, h ? "LDX.W index, half 1" : "LDX.W index, half 0", h, d ? d->cycle : -1,
               reads.empty() ? -1 : reads.front());
  }
  if (e.index_checked < 1) e.error("the LDX.W's index packet was not compared with the model");
  finish(e);
}

// A store reads v4 after A has committed, then a later move R of context 1 writes v4 again and commits while A
// still waits, which returns A's register to the free list and drops A's entries. Moves written once R has
// retired take free bank-0 registers, and one of them must get A's register and write it. A must never be written
// after R's commit, neither into the free register nor over its new owner.
void test_wbuf_read_replace(Env& e) {
  setup(e);
  Rig rig = push_rig(e, 6);
  e.push(1, store(4));
  e.push(1, mov(4, 13));
  e.run_until([&] { return retire_of(e, rig, 1, tag_of(e, rig, 1, 3)) >= 0; }, 2000, "the move replacing v4");
  static const unsigned kBank0[6] = {24, 28, 0, 12, 16, 20};
  for (int i = 0; i < 12; i++) e.push(1, mov(kBank0[i % 6], 13));
  e.drain();

  const int wait[2] = {2, 2};
  Parked a = check_parked(e, rig, wait);
  if (!a.found) return;
  int st = tag_of(e, rig, 1, 2);
  const DispRecord* d = disp_of(e, rig, 1, st);
  for (int h = 0; h < 2; h++) {
    std::vector<int64_t> reads = mem_reads_of(e, rig.start, a.pd, h);
    check_read(e, a, h ? "ST, half 1" : "ST, half 0", h, d ? d->cycle : -1, reads.empty() ? -1 : reads.front());
  }
  int replace = tag_of(e, rig, 1, 3);
  int64_t retire = retire_of(e, rig, 1, replace);
  int64_t commit = retire < 0 ? -1 : retire - 1;
  if (commit < 0) {
    e.error("the move that replaces v4 (tag %02x) did not retire", replace & 0xff);
    return;
  }
  bool waiting = false;
  for (int h = 0; h < 2; h++) {
    const CvtResult* r = result_of(e, rig, 1, a.tag, h);
    if (!r->dropped && r->written > commit)
      e.error("A half %d was written in %lld, after the move that replaced v4 committed in %lld", h,
              (long long)r->written, (long long)commit);
    waiting = waiting || r->dropped;
  }
  e.measure("the move replacing v4 committed in %lld; A %s", (long long)commit,
            waiting ? "still waited then and was dropped" : "had drained before");
  if (a.committed_waiting && !waiting)
    e.error("A committed before its drain, but the move replacing v4 committed only after the drain, so the test "
            "did not free A's register while A waited");

  // the register taken again, and written by its new owner
  const DispRecord* owner = nullptr;
  int owner_ctx = -1;
  for (int c = 0; c < kCtx && !owner; c++)
    for (const auto& d : e.disp_records[c])
      if (d.cycle > commit && (d.pd[0] == a.pd || d.pd[1] == a.pd)) {
        owner = &d;
        owner_ctx = c;
        break;
      }
  if (!owner) {
    e.error("no op took A's register p%d again after the move committed", a.pd);
    return;
  }
  int64_t written = -1;
  for (const auto& r : e.cvt_results)
    if (r.ctx == owner_ctx && int(r.tag) == int(owner->tag) && r.pd == a.pd && r.left >= owner->cycle)
      written = std::max(written, r.written);
  int64_t owner_retire = retire_of(e, rig, owner_ctx, int(owner->tag));
  e.measure("p%d taken again in %lld by context %d tag %02x, written in %lld, retired in %lld", a.pd,
            (long long)owner->cycle, owner_ctx, owner->tag, (long long)written, (long long)owner_retire);
  if (written < 0 || owner_retire < 0)
    e.error("the new owner of p%d (context %d tag %02x) did not write it and retire", a.pd, owner_ctx, owner->tag);
  finish(e);
}

// Context 1 traps on an overflowing FMAW F younger than A, and a CVT.N C2 younger than F has left the unit. At the
// trap A has committed and still waits, C2 waits uncommitted. A's entry must drain, in the flush cycle if it is
// booked for it, and read back right afterwards. C2's entry must be dropped, so no write of it comes from the flush
// on and v28 keeps its value.
void test_wbuf_read_trap(Env& e) {
  setup(e);
  e.push(1, load(24, splat_bf16(0x7e40)));
  e.push(1, load(25, splat_bf16(0x7e40)));
  e.drain();
  e.set_ctrl(1, 1, true, RM_RNE);
  Rig rig = push_rig(e, 3);
  e.push(1, fmaw_vv(0, 24, 25, 10));
  e.push(1, cvt_n(28, 2));
  e.push(1, planned(mov(21, 4), rig.start + 40));
  e.push(1, store(4));
  e.drain();

  const int wait[2] = {4, 2};
  Parked a = check_parked(e, rig, wait);
  if (!a.found) return;
  int trapping = tag_of(e, rig, 1, 2);
  int younger = tag_of(e, rig, 1, 3);
  int64_t flush = flush_after(e, rig, 1);
  const ApbRecord* record = e.trap_records[1].empty() ? nullptr : &e.trap_records[1].back();
  if (flush < 0 || !record || int(record->tag) != trapping) {
    e.error("context 1 did not trap on its FMAW (tag %02x)", trapping & 0xff);
    return;
  }
  if (a.commit < 0 || a.commit >= flush - 1)
    e.error("A committed in %lld, not before the trap in %lld", (long long)a.commit, (long long)(flush - 1));
  check_flush(e, rig, a, 1, younger, flush, true);
  if (e.retired[1] == 0 || retire_of(e, rig, 1, tag_of(e, rig, 1, 4)) < 0)
    e.error("the move reading v4 after the trap did not retire");
  finish(e);
}

// The same at a trap of context 2, whose overflowing FMAW G takes F's place and is selected in x - 3. Context 1's
// C2 stays uncommitted behind a load whose beats come late. Neither of context 1's waiting results may be touched
// by context 2's flush, so both drain, in the flush cycle or later.
void test_wbuf_read_trap_other(Env& e) {
  setup(e);
  e.push(2, load(24, splat_bf16(0x7e40)));
  e.push(2, load(25, splat_bf16(0x7e40)));
  e.drain();
  e.set_ctrl(2, 1, true, RM_RNE);
  Rig rig = push_rig(e, 3);
  ScriptOp late = load(22, gen_vec(e.rng, PROF_NORMAL));
  late.beat_at = rig.start + 60;
  e.push(1, late);
  e.push(1, cvt_n(28, 2));
  e.push(1, planned(mov(21, 4), rig.start + 70));
  e.push(1, store(4));
  e.push(2, planned(fmaw_vv(0, 24, 25, 10), rig.start + 9));
  e.drain();

  const int wait[2] = {4, 2};
  Parked a = check_parked(e, rig, wait);
  if (!a.found) return;
  int trapping = tag_of(e, rig, 2, 0);
  int younger = tag_of(e, rig, 1, 3);
  int64_t flush = flush_after(e, rig, 2);
  const ApbRecord* record = e.trap_records[2].empty() ? nullptr : &e.trap_records[2].back();
  if (flush < 0 || !record || int(record->tag) != trapping) {
    e.error("context 2 did not trap on its FMAW (tag %02x)", trapping & 0xff);
    return;
  }
  if (e.traps[1]) e.error("context 1 trapped");
  if (a.committed_waiting && a.commit >= flush - 1)
    e.error("A committed in %lld, not before context 2's trap in %lld", (long long)a.commit, (long long)(flush - 1));
  check_flush(e, rig, a, 1, younger, flush, false);
  if (retire_of(e, rig, 1, tag_of(e, rig, 1, 4)) < 0) e.error("the move reading v4 after the trap did not retire");
  finish(e);
}

// Context 1's commits while A waits, at the cycles the specification gives for a result that sets its ready bits
// when it misses its direct write: A commits in the cycle after its group 1 left the unit, and an FMAW.VF on A,
// with the slot free, is selected in that cycle and commits nine cycles later (two read cycles, five stages, the
// writeback and the done cycle).
void test_wbuf_read_commit_timing(Env& e) {
  setup(e);
  Rig rig = push_rig(e, 4);
  e.push(1, fmaw_vf(18, 4, 0x3f80, 18));
  e.drain();

  Parked a = check_parked(e, rig, kLongWait);
  if (!a.found) return;
  int64_t ready = a.left[1];
  int64_t drain = std::max(a.written[0], a.written[1]);
  if (drain < ready + 2)
    e.error("A was drained in %lld, too early to tell its ready time from its drain", (long long)drain);

  int64_t want_commit = ready + 1;
  e.measure("A: group 1 left and set its ready bits in %lld, drained in %lld; commit %lld, specified %lld",
            (long long)ready, (long long)drain, (long long)a.commit, (long long)want_commit);
  if (a.commit != want_commit)
    e.error("A committed in %lld, the specification gives %lld (its last group left in %lld, drained in %lld)",
            (long long)a.commit, (long long)want_commit, (long long)ready, (long long)drain);

  int reader = tag_of(e, rig, 1, 2);
  int64_t in = group_at(e, rig, 0, 1, reader, 0);
  int64_t select = in < 0 ? -1 : in - 2;
  int64_t retire = retire_of(e, rig, 1, reader);
  int64_t commit = retire < 0 ? -1 : retire - 1;
  e.measure("FMAW.VF on A: selected in %lld, specified %lld; committed in %lld, specified %lld", (long long)select,
            (long long)(ready + 1), (long long)commit, (long long)(ready + 10));
  if (select != ready + 1)
    e.error("the FMAW.VF on A was selected in %lld, the specification gives %lld", (long long)select,
            (long long)(ready + 1));
  if (commit != ready + 10)
    e.error("the FMAW.VF on A committed in %lld, the specification gives %lld", (long long)commit,
            (long long)(ready + 10));
  finish(e);
}

ScriptOp illegal_op() {
  ScriptOp s;
  s.op = make_op(25, 0, 0, 0, 0);
  return s;
}

// context 2's FMAW writebacks meet context 1's moves into bank 0 and send them to the write buffer, where
// context 0's moves into bank 0, written directly, keep them parked. Context 1 reads every result at once with a
// store and a move.
void streams(Env& e) {
  for (int c = 0; c < 3; c++) init_regs(e, c);
  e.drain();
  // a light weight keeps the moving context's registers few, so that bank 0 keeps room for the others
  e.set_weights(1, 4, 4, 1);
  for (int i = 0; i < 300; i++) e.push(0, mov(unsigned(4 * (i % 4) + 16), unsigned(4 * (i % 8) + 3)));
  for (int i = 0; i < 200; i++) {
    unsigned acc = unsigned(4 * (i % 2));
    e.push(2, fmaw_vv(acc, 18u + 4u * unsigned(i % 2), 19u + 4u * unsigned(i % 2), acc));
  }
  for (int i = 0; i < 100; i++) {
    unsigned dest = 8u + 4u * unsigned(i % 2);
    e.push(1, mov(dest, 3u + 4u * unsigned(i % 4)));
    e.push(1, store(dest));
    e.push(1, mov(dest + 16u, dest));
  }
  e.drain();
  e.dump_regs(0x7);
  e.final_checks();
}

// moves into bank 0 in many cycles need more spare registers there than remain beside the others', so
// context 3's bank-0 registers are moved to bank 1 while context 2's late loads hold bank 0's spares
void widen_bank0(Env& e) {
  int64_t hold = e.cycle + 80;
  for (int i = 0; i < 8; i++) {
    ScriptOp ld = load(unsigned(4 * i), gen_vec(e.rng, PROF_NORMAL));
    ld.beat_at = hold;
    e.push(2, ld);
  }
  for (int i = 0; i < 8; i++) e.push(3, planned(mov(unsigned(4 * i), 3), e.cycle + 30));
  e.drain();
}

// context 1's move from bank 3, which context 2's FMAW.VF stream does not read, into bank 0 meets one of that
// stream's writebacks to bank 0 at some of 48 offsets. Context 0's moves and context 1's later moves into bank 0,
// selected before the illegal op behind the first move traps, take the write port in the following cycles and
// keep the result parked until the flush of context 1, which comes after the move has committed. The handler's
// first ops read the moved register.
int64_t flushed_move(Env& e, int offset) {
  e.reset(10);
  e.rng.seed(mix_hash(e.seed, 0xb1f, uint64_t(offset)));
  for (int c = 0; c < kCtx; c++) init_regs(e, c);
  e.drain();
  widen_bank0(e);
  int64_t start = e.cycle + 40;
  for (int i = 0; i < 100; i++) {
    unsigned acc = 4u * unsigned(i % 5);
    ScriptOp f = fmaw_vf(acc, 18u + 4u * unsigned(i % 2), 0x3f80, acc);
    e.push(2, planned(f, start - 20));
  }
  // planned ops are written in consecutive cycles from their planned one
  e.push(0, planned(mov(16, 19), start + offset));
  e.push(0, planned(mov(20, 23), start + offset));
  e.push(1, planned(mov(4, 3), start + offset));
  e.push(1, planned(illegal_op(), start + offset));
  e.push(1, planned(mov(8, 7), start + offset));
  e.push(1, planned(mov(12, 11), start + offset));
  e.drain();
  e.push(1, mov(20, 4));
  e.push(1, store(4));
  e.drain();
  e.dump_regs(0xf);
  e.final_checks();
  return e.buffer_kept;
}

void test_wbuf_read_through(Env& e) {
  streams(e);
  int64_t reads = e.buffer_reads;
  int64_t kept = 0;
  for (int offset = 0; offset < 48; offset++) kept += flushed_move(e, offset);
  e.measure("reads of a buffered convert result %lld in the streams, committed halves waiting at a flush %lld in "
            "the offset runs",
            (long long)reads, (long long)kept);
  if (reads == 0) e.error("no register-file read found its register's result in a write buffer");
  if (kept == 0) e.error("no flush met a committed result in a write buffer");
}

const TestRegistrar kWbufTests[] = {
    {"wbuf_read_fma", test_wbuf_read_fma},
    {"wbuf_read_convert", test_wbuf_read_convert},
    {"wbuf_read_store", test_wbuf_read_store},
    {"wbuf_read_index", test_wbuf_read_index},
    {"wbuf_read_replace", test_wbuf_read_replace},
    {"wbuf_read_trap", test_wbuf_read_trap},
    {"wbuf_read_trap_other", test_wbuf_read_trap_other},
    {"wbuf_read_commit_timing", test_wbuf_read_commit_timing},
    {"wbuf_read_through", test_wbuf_read_through},
};

}  // namespace
