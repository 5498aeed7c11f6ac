#include "tb_core.h"

namespace tb {

uint64_t mix_hash(uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  uint64_t x = a * 0x9e3779b97f4a7c15ull ^ (b + 0x632be59bd9b4e019ull);
  x ^= (c + 0x85ebca6b) * 0xc2b2ae3d27d4eb4full;
  x ^= (d + 0x27d4eb2f165667c5ull) * 0x165667b19e3779f9ull;
  x ^= x >> 30;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 27;
  x *= 0x94d049bb133111ebull;
  x ^= x >> 31;
  return x;
}

uint16_t gen_bf16(Rng& rng, Profile profile) {
  unsigned sign = rng.below(2) << 15;
  unsigned mant = rng.below(128);
  unsigned exp = 127;
  switch (profile) {
    case PROF_NORMAL:
      exp = unsigned(rng.range(118, 134));
      break;
    case PROF_BIG:
      exp = unsigned(rng.range(236, 254));
      break;
    case PROF_TINY:
      exp = unsigned(rng.range(0, 8));
      break;
    case PROF_WIDE: {
      unsigned pick = rng.below(100);
      if (pick < 4) return uint16_t(sign);
      if (pick < 10) return uint16_t(sign | (mant ? mant : 1));
      if (pick < 13) return uint16_t(sign | 0x7f80);
      if (pick < 15) return uint16_t(0x7fc0 | rng.below(64));
      if (pick < 17) return uint16_t(sign | 0x7f80 | (rng.below(63) + 1));
      exp = unsigned(rng.range(1, 254));
      break;
    }
  }
  return uint16_t(sign | (exp << 7) | mant);
}

Vec512 gen_vec(Rng& rng, Profile profile) {
  Vec512 v;
  for (int i = 0; i < 32; i++) v.set_bf16(i, gen_bf16(rng, profile));
  return v;
}

Vec512 splat_bf16(uint16_t x) {
  Vec512 v;
  for (int i = 0; i < 32; i++) v.set_bf16(i, x);
  return v;
}

Vec512 splat_f32(uint32_t x) {
  Vec512 v;
  for (int i = 0; i < 16; i++) v.w[i] = x;
  return v;
}

jv::Op make_op(unsigned opcode, unsigned vd, unsigned va, unsigned vb, unsigned vc, unsigned rm,
               unsigned scalar) {
  jv::Op op{};
  op.opcode = opcode;
  op.rm = rm;
  op.vd = vd;
  op.va = va;
  op.vb = vb;
  op.vc = vc;
  op.scalar = scalar;
  op.tag = 0;
  return op;
}

static ScriptOp wrap(const jv::Op& op) {
  ScriptOp s;
  s.op = op;
  return s;
}

ScriptOp fmaw_vv(unsigned vd, unsigned va, unsigned vb, unsigned vc, unsigned rm) {
  return wrap(make_op(OPC_FMAW_VV, vd, va, vb, vc, rm));
}
ScriptOp fmaw_vf(unsigned vd, unsigned va, uint16_t scalar, unsigned vc, unsigned rm) {
  return wrap(make_op(OPC_FMAW_VF, vd, va, 0, vc, rm, scalar));
}
ScriptOp fma_vv(unsigned vd, unsigned va, unsigned vb, unsigned vc, unsigned rm) {
  return wrap(make_op(OPC_FMA_VV, vd, va, vb, vc, rm));
}
ScriptOp cvt_n(unsigned vd, unsigned va, unsigned rm) { return wrap(make_op(OPC_CVT_N, vd, va, 0, 0, rm)); }
ScriptOp cvt_w(unsigned vd, unsigned va) { return wrap(make_op(OPC_CVT_W, vd, va, 0, 0)); }
ScriptOp mov(unsigned vd, unsigned va) { return wrap(make_op(OPC_MOV, vd, va, 0, 0)); }
ScriptOp load(unsigned vd) { return wrap(make_op(OPC_LD, vd, 0, 0, 0)); }
ScriptOp load(unsigned vd, const Vec512& data) {
  ScriptOp s = wrap(make_op(OPC_LD, vd, 0, 0, 0));
  s.has_data = true;
  s.data = data;
  return s;
}
ScriptOp store(unsigned va) { return wrap(make_op(OPC_ST, 0, va, 0, 0)); }
ScriptOp mem_op(unsigned opcode, unsigned reg, unsigned vb) {
  bool store = is_store_op(opcode);
  return wrap(make_op(opcode, store ? 0 : reg, store ? reg : 0, vb, 0));
}

unsigned base_opcode(unsigned opcode) {
  if (opcode < OPC_LDS_H || opcode > OPC_STX_W) return opcode;
  return (opcode & 2) ? OPC_ST : OPC_LD;
}

uint64_t encode_op(const jv::Op& op) {
  return uint64_t(op.opcode & 0x1f) | uint64_t(op.rm & 0x7) << 5 | uint64_t(op.vd & 0x1f) << 8 |
         uint64_t(op.va & 0x1f) << 13 | uint64_t(op.vb & 0x1f) << 18 | uint64_t(op.vc & 0x1f) << 23 |
         uint64_t(op.scalar & 0xffff) << 28 | uint64_t(op.tag & 0xff) << 44;
}

bool op_illegal(const jv::Op& op) {
  if (op.opcode > OPC_STX_W) return true;
  if (op.rm == 5 || op.rm == 6) return true;
  if (is_pair_op(op.opcode) && (op.vb & 1)) return true;
  switch (op.opcode) {
    case OPC_FMAW_VV:
    case OPC_FMAW_VF:
      return (op.vd & 1) || (op.vc & 1);
    case OPC_CVT_N:
      return op.va & 1;
    case OPC_CVT_W:
      return op.vd & 1;
    default:
      return false;
  }
}

bool core_ack(Core& k, int64_t cycle, bool trap_valid, bool* manual_ack, Rng& rng, bool* automatic) {
  bool ack = false;
  *automatic = false;
  if (trap_valid && k.trap_rise < 0) {
    k.trap_rise = cycle;
    k.ack_at = -1;
  }
  if (!trap_valid) k.trap_rise = -1;
  const bool seen = trap_valid && cycle >= k.trap_rise + k.cfg.see_delay;
  if (seen && !*manual_ack && !k.cfg.manual_ack) {
    if (k.ack_at < 0) k.ack_at = cycle + rng.range(k.cfg.ack_delay_min, k.cfg.ack_delay_max);
    if (cycle >= k.ack_at) ack = *automatic = true;
  }
  if (*manual_ack) {
    // an acknowledge with no record pending is ignored by the block
    ack = true;
    *manual_ack = false;
  }
  return ack;
}

bool core_write(Core& k, int64_t cycle, bool afull, bool trap_valid, size_t loads_owed, Rng& rng, ScriptOp* op) {
  if (!afull) k.afull_writes = 0;
  if (k.script.empty()) return false;
  const bool seen = trap_valid && k.trap_rise >= 0 && cycle >= k.trap_rise + k.cfg.see_delay;
  const ScriptOp& s = k.script.front();
  bool may = true;
  if (s.force) {
    may = cycle >= s.at;
  } else {
    if (s.at >= 0 && cycle < s.at) may = false;
    if (s.gap > 0 && k.last_write >= 0 && cycle < k.last_write + s.gap) may = false;
    if (seen) may = false;
  }
  if (!k.cfg.break_contract && afull && k.afull_writes >= 3) may = false;
  if (is_load_op(s.op.opcode) && loads_owed >= size_t(kMaxLoadsOwed)) may = false;
  if (may && s.at < 0 && !rng.chance(k.cfg.write_prob)) may = false;
  if (!may) return false;

  *op = s;
  op->op.tag = k.next_tag & 0xff;
  k.next_tag++;
  k.script.pop_front();
  k.history.push_back(*op);
  if (k.history.size() > 64) k.history.pop_front();
  k.last_write = cycle;
  if (afull) k.afull_writes++;
  return true;
}

}  // namespace tb
