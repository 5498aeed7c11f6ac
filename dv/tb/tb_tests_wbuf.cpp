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

TestRegistrar register_read_through("wbuf_read_through", test_wbuf_read_through);

}  // namespace
