#pragma once
#include <cstdint>
#include <vector>
namespace jv {
struct Op { unsigned opcode, rm, vd, va, vb, vc, scalar, tag; };  // raw op-word fields
uint64_t op_encode(const Op& op);                                   // 52-bit op word
Op op_decode(uint64_t word);
struct Reg { uint32_t word[16]; uint16_t known; };                  // word i = bits 32i+31:32i; known bit i = word i defined
struct Beat { uint32_t word[8]; uint16_t fault; bool last; };       // one 256-bit load or store beat; fault = TUSER
enum Cause { CAUSE_NONE = 0, CAUSE_OVERFLOW = 1, CAUSE_ILLEGAL = 2, CAUSE_MEMFAULT = 3 };
struct Outcome {
  bool trap;                 // false: the op retires; true: it traps and every later accepted op of the context is squashed
  unsigned tag;
  unsigned flags;            // retire flags, or the trap record's flags
  bool flags_known;          // false when an input element was unknown
  unsigned cause, element;   // trap record (when trap)
  bool is_store;             // a retiring ST: store_beats holds the two beats it must send
  Beat store_beats[2];
  uint16_t store_known;      // known bits of the stored register (as Reg::known)
};
class Model {
 public:
  Model();                   // reset state: every register unknown, accrued flags 0, no pending ops
  void reset();
  // An op the block accepted into context ctx's issue queue, in port order. rm_csr and trap_en are the
  // CTRL values in force in the write cycle. ld: the two beats the load-store unit delivers for a load op
  // (LD, LDS, LDX). check: the fault mask of the store check of a store op (ST, STS, STX).
  // ld_known: the loaded words that are defined (as Reg::known), the others become unknown
  void accept(int ctx, const Op& op, unsigned rm_csr, bool trap_en, const Beat* ld = nullptr, uint32_t check = 0,
              uint16_t ld_known = 0xFFFF);
  bool pending(int ctx) const;             // accepted ops not yet stepped
  Outcome step(int ctx);                   // execute the oldest pending op in program order
  unsigned accrued_flags(int ctx) const;   // OR over retired ops' flags
  void clear_flags(int ctx, unsigned mask);
  const Reg& reg(int ctx, int r) const;    // committed architectural register

 private:
  struct Entry {
    Op op;
    unsigned rm;
    bool trap_en;
    bool illegal;
    bool has_load;
    uint16_t load_known;
    Beat load[2];
    uint32_t check;
  };
  struct Context {
    Reg reg[32];
    unsigned flags;
    std::vector<Entry> queue;
  };
  std::vector<Context> context_;
};
// Arithmetic, also used on its own by the arithmetic checks.
uint32_t fma32(uint32_t a, uint32_t b, uint32_t c, unsigned rm, unsigned* flags);
uint16_t narrow_bf16(uint32_t x, unsigned rm, unsigned* flags);
uint32_t widen_bf16(uint16_t x, unsigned* flags);
}
