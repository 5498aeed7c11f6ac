#pragma once

#include <cstdint>
#include <deque>
#include <random>

#include "jv_model.h"
#include "jv_regs.h"

namespace tb {

constexpr int kCtx = JV_CTX_N;
constexpr int kMaxLoadsOwed = 31;
constexpr int kOpBits = 52;

enum Opcode {
  OPC_FMAW_VV = 0,
  OPC_FMAW_VF = 1,
  OPC_FMA_VV = 2,
  OPC_CVT_N = 3,
  OPC_CVT_W = 4,
  OPC_MOV = 5,
  OPC_LD = 6,
  OPC_ST = 7,
  OPC_LDS_H = 8,
  OPC_LDS_W = 9,
  OPC_STS_H = 10,
  OPC_STS_W = 11,
  OPC_LDX_H = 12,
  OPC_LDX_W = 13,
  OPC_STX_H = 14,
  OPC_STX_W = 15
};

// strided and indexed ops run as LD and ST in the vector unit
unsigned base_opcode(unsigned opcode);
inline bool is_load_op(unsigned opcode) { return base_opcode(opcode) == OPC_LD; }
inline bool is_store_op(unsigned opcode) { return base_opcode(opcode) == OPC_ST; }
inline bool is_indexed_op(unsigned opcode) { return opcode >= OPC_LDX_H && opcode <= OPC_STX_W; }
inline bool is_pair_op(unsigned opcode) { return is_indexed_op(opcode) && !(opcode & 1); }

enum RoundingMode { RM_RNE = 0, RM_RTZ = 1, RM_RDN = 2, RM_RUP = 3, RM_RMM = 4, RM_DYN = 7 };

enum FlagBit { FLAG_NX = 1, FLAG_UF = 2, FLAG_OF = 4, FLAG_DZ = 8, FLAG_NV = 16 };

enum Profile { PROF_NORMAL, PROF_WIDE, PROF_BIG, PROF_TINY };

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t seed) { engine_.seed(seed); }
  uint64_t next() { return engine_(); }
  unsigned below(unsigned n) { return n ? unsigned(engine_() % n) : 0; }
  int range(int lo, int hi) { return lo + int(below(unsigned(hi - lo + 1))); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && double(engine_() >> 11) * 0x1.0p-53 < p); }

 private:
  std::mt19937_64 engine_;
};

uint64_t mix_hash(uint64_t a, uint64_t b = 0, uint64_t c = 0, uint64_t d = 0);

struct Vec512 {
  uint32_t w[16];
  uint16_t bf16(int i) const { return uint16_t(w[i / 2] >> (16 * (i % 2))); }
  void set_bf16(int i, uint16_t v) {
    w[i / 2] = (w[i / 2] & ~(0xffffu << (16 * (i % 2)))) | (uint32_t(v) << (16 * (i % 2)));
  }
};

uint16_t gen_bf16(Rng& rng, Profile profile);
Vec512 gen_vec(Rng& rng, Profile profile);
Vec512 splat_bf16(uint16_t v);
Vec512 splat_f32(uint32_t v);

// one op of a core's stream
struct ScriptOp {
  jv::Op op{};
  int64_t at = -1;          // earliest write cycle; -1 for any
  int gap = 0;              // earliest write this many cycles after the core's previous write, kept on replay
  bool force = false;       // write exactly at `at` even while the core handles a trap
  bool dump = false;        // register dump store, also compared with Model::reg
  bool has_data = false;    // LD: beats come from `data` instead of the generator
  Vec512 data{};
  uint16_t fault[2] = {0, 0};
  bool wrong_last = false;  // LD: TLAST on beat 0 instead of beat 1
  int64_t beat_at = -1;     // LD: earliest cycle of its first beat
  uint32_t check = 0;       // store: fault mask of its store check, sent only when the op is taken
  int64_t check_at = -1;    // store: earliest cycle of its check
  uint64_t base = 0;        // memory op at the cluster: base virtual address
  uint32_t stride = 0;      // memory op at the cluster: byte stride of LDS and STS
};

jv::Op make_op(unsigned opcode, unsigned vd, unsigned va, unsigned vb, unsigned vc,
               unsigned rm = RM_RNE, unsigned scalar = 0);
ScriptOp fmaw_vv(unsigned vd, unsigned va, unsigned vb, unsigned vc, unsigned rm = RM_RNE);
ScriptOp fmaw_vf(unsigned vd, unsigned va, uint16_t scalar, unsigned vc, unsigned rm = RM_RNE);
ScriptOp fma_vv(unsigned vd, unsigned va, unsigned vb, unsigned vc, unsigned rm = RM_RNE);
ScriptOp cvt_n(unsigned vd, unsigned va, unsigned rm = RM_RNE);
ScriptOp cvt_w(unsigned vd, unsigned va);
ScriptOp mov(unsigned vd, unsigned va);
ScriptOp load(unsigned vd);
ScriptOp load(unsigned vd, const Vec512& data);
ScriptOp store(unsigned va);
// LDS, STS, LDX, STX: reg is vd of a load and va of a store, vb the index register
ScriptOp mem_op(unsigned opcode, unsigned reg, unsigned vb = 0);
uint64_t encode_op(const jv::Op& op);
bool op_illegal(const jv::Op& op);

struct CoreConfig {
  double write_prob = 1.0;   // chance of a write in a cycle in which the core may write
  bool break_contract = false;
  int see_delay = 0;         // cycles before the core sees trap_valid
  int ack_delay_min = 0;     // extra cycles from seeing the trap to the acknowledge
  int ack_delay_max = 0;
  bool manual_ack = false;   // the test pulses trap_ack itself
  bool replay = false;       // after the acknowledge, write again every op that followed the trapping one
};

struct Core {
  int ctx = 0;
  CoreConfig cfg;
  std::deque<ScriptOp> script;
  int afull_writes = 0;
  int64_t trap_rise = -1;
  int64_t ack_at = -1;
  unsigned next_tag = 0;
  int64_t writes = 0;
  int64_t trap_writes = 0;   // writes while trap_valid was high
  int64_t last_write = -1;
  std::deque<ScriptOp> history;
};

// a core's acknowledge in this cycle; manual_ack is the test's request and is cleared when used, and
// automatic says that the core's own handler acknowledged
bool core_ack(Core& k, int64_t cycle, bool trap_valid, bool* manual_ack, Rng& rng, bool* automatic);
// a core's write in this cycle, after its acknowledge; the op gets its tag
bool core_write(Core& k, int64_t cycle, bool afull, bool trap_valid, size_t loads_owed, Rng& rng, ScriptOp* op);

}  // namespace tb
