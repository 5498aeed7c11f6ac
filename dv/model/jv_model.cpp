#include "jv_model.h"

#include <cstdio>
#include <cstdlib>

namespace jv {
namespace {

constexpr int kContexts = 4;
constexpr int kRegisters = 32;
constexpr int kWords = 16;
constexpr int kHalfWords = 8;
constexpr int kLanes = 16;
constexpr int kSlots = 16;
constexpr unsigned kFlagOf = 1u << 2;

constexpr unsigned kOpFmawVv = 0;
constexpr unsigned kOpFmawVf = 1;
constexpr unsigned kOpFmaVv = 2;
constexpr unsigned kOpCvtN = 3;
constexpr unsigned kOpCvtW = 4;
constexpr unsigned kOpMov = 5;
constexpr unsigned kOpLd = 6;
constexpr unsigned kOpSt = 7;
constexpr unsigned kOpMemFirst = 8;   // LDS, STS, LDX, STX in .H and .W forms
constexpr unsigned kOpMemLast = 15;
constexpr unsigned kOpStoreBit = 2;
constexpr unsigned kOpIndexedBit = 4;
constexpr unsigned kOpWordBit = 1;
constexpr unsigned kRmDyn = 7;
constexpr unsigned kRmLast = 4;

[[noreturn]] void fail(const char* message) {
  std::fprintf(stderr, "jv::Model: %s\n", message);
  std::abort();
}

uint64_t field(uint64_t word, int low, int width) {
  return (word >> low) & ((uint64_t{1} << width) - 1);
}

bool word_known(const Reg& reg, int word) { return ((reg.known >> word) & 1u) != 0; }

void set_word(Reg* reg, int word, uint32_t value, bool known) {
  const uint16_t bit = static_cast<uint16_t>(1u << word);
  reg->word[word] = known ? value : 0;
  reg->known = static_cast<uint16_t>(known ? (reg->known | bit) : (reg->known & ~bit));
}

uint16_t bf16_element(const Reg& reg, int element) {
  return static_cast<uint16_t>(reg.word[element / 2] >> (16 * (element % 2)));
}

bool bf16_known(const Reg& reg, int element) { return word_known(reg, element / 2); }

// strided and indexed ops execute as LD and ST in the vector unit
unsigned base_opcode(unsigned opcode) {
  if (opcode < kOpMemFirst || opcode > kOpMemLast) return opcode;
  return (opcode & kOpStoreBit) ? kOpSt : kOpLd;
}

bool is_illegal(const Op& op) {
  if (op.opcode > kOpMemLast) return true;
  if (op.opcode >= kOpMemFirst && (op.opcode & kOpIndexedBit) && !(op.opcode & kOpWordBit) && (op.vb & 1u))
    return true;
  if (op.rm == 5 || op.rm == 6) return true;
  switch (op.opcode) {
    case kOpFmawVv:
    case kOpFmawVf: return (op.vd & 1u) || (op.vc & 1u);
    case kOpCvtN: return (op.va & 1u) != 0;
    case kOpCvtW: return (op.vd & 1u) != 0;
    default: return false;
  }
}

// flags, known flags and the lowest overflowing element of one op
struct Lanes {
  unsigned flags = 0;
  bool known = true;
  bool overflow = false;
  unsigned element = 0;

  void add(unsigned element_index, bool element_known, unsigned element_flags) {
    if (!element_known) {
      known = false;
      return;
    }
    flags |= element_flags;
    if ((element_flags & kFlagOf) && (!overflow || element_index < element)) {
      overflow = true;
      element = element_index;
    }
  }
};

}  // namespace

uint64_t op_encode(const Op& op) {
  return (uint64_t{op.opcode & 0x1Fu} << 0) | (uint64_t{op.rm & 0x7u} << 5) |
         (uint64_t{op.vd & 0x1Fu} << 8) | (uint64_t{op.va & 0x1Fu} << 13) |
         (uint64_t{op.vb & 0x1Fu} << 18) | (uint64_t{op.vc & 0x1Fu} << 23) |
         (uint64_t{op.scalar & 0xFFFFu} << 28) | (uint64_t{op.tag & 0xFFu} << 44);
}

Op op_decode(uint64_t word) {
  Op op{};
  op.opcode = static_cast<unsigned>(field(word, 0, 5));
  op.rm = static_cast<unsigned>(field(word, 5, 3));
  op.vd = static_cast<unsigned>(field(word, 8, 5));
  op.va = static_cast<unsigned>(field(word, 13, 5));
  op.vb = static_cast<unsigned>(field(word, 18, 5));
  op.vc = static_cast<unsigned>(field(word, 23, 5));
  op.scalar = static_cast<unsigned>(field(word, 28, 16));
  op.tag = static_cast<unsigned>(field(word, 44, 8));
  return op;
}

Model::Model() { reset(); }

void Model::reset() {
  context_.assign(kContexts, Context{});
  for (Context& context : context_) {
    for (Reg& reg : context.reg) reg = Reg{};
    context.flags = 0;
    context.queue.clear();
  }
}

void Model::accept(int ctx, const Op& op, unsigned rm_csr, bool trap_en, const Beat* ld, uint32_t check,
                   uint16_t ld_known) {
  if (ctx < 0 || ctx >= kContexts) fail("context out of range");
  Entry entry{};
  entry.op = op;
  entry.illegal = is_illegal(op);
  entry.rm = op.rm;
  if (op.rm == kRmDyn) {
    if (rm_csr > kRmLast) fail("rm_csr outside 0..4");
    entry.rm = rm_csr;
  }
  entry.trap_en = trap_en;
  entry.has_load = ld != nullptr;
  entry.load_known = ld_known;
  entry.check = check;
  if (ld) {
    entry.load[0] = ld[0];
    entry.load[1] = ld[1];
  }
  context_[ctx].queue.push_back(entry);
}

bool Model::pending(int ctx) const {
  if (ctx < 0 || ctx >= kContexts) fail("context out of range");
  return !context_[ctx].queue.empty();
}

unsigned Model::accrued_flags(int ctx) const {
  if (ctx < 0 || ctx >= kContexts) fail("context out of range");
  return context_[ctx].flags;
}

void Model::clear_flags(int ctx, unsigned mask) {
  if (ctx < 0 || ctx >= kContexts) fail("context out of range");
  context_[ctx].flags &= ~mask;
}

const Reg& Model::reg(int ctx, int r) const {
  if (ctx < 0 || ctx >= kContexts || r < 0 || r >= kRegisters) fail("register out of range");
  return context_[ctx].reg[r];
}

Outcome Model::step(int ctx) {
  if (ctx < 0 || ctx >= kContexts) fail("context out of range");
  Context& context = context_[ctx];
  if (context.queue.empty()) fail("step with no pending op");
  const Entry entry = context.queue.front();
  context.queue.erase(context.queue.begin());
  const Op& op = entry.op;

  Outcome outcome{};
  outcome.tag = op.tag;
  outcome.flags_known = true;

  auto trap = [&](unsigned cause, unsigned element, unsigned flags) {
    outcome.trap = true;
    outcome.cause = cause;
    outcome.element = element;
    outcome.flags = flags;
    context.queue.clear();
    return outcome;
  };

  if (entry.illegal) return trap(CAUSE_ILLEGAL, 0, 0);

  // sources come from the state before the op, results go to a copy
  const Reg* source = context.reg;
  Reg result[kRegisters];
  for (int r = 0; r < kRegisters; ++r) result[r] = source[r];
  Lanes lanes;

  switch (base_opcode(op.opcode)) {
    case kOpFmawVv:
    case kOpFmawVf:
      for (int group = 0; group < 2; ++group) {
        const Reg& va = source[op.va];
        const Reg& vb = source[op.vb];
        const Reg& vc = source[op.vc + group];
        Reg& vd = result[op.vd + group];
        for (int lane = 0; lane < kLanes; ++lane) {
          const int element = kLanes * group + lane;
          uint32_t a = static_cast<uint32_t>(bf16_element(va, element)) << 16;
          bool known = bf16_known(va, element) && word_known(vc, lane);
          uint32_t b = static_cast<uint32_t>(op.scalar & 0xFFFFu) << 16;
          if (op.opcode == kOpFmawVv) {
            b = static_cast<uint32_t>(bf16_element(vb, element)) << 16;
            known = known && bf16_known(vb, element);
          }
          unsigned flags = 0;
          uint32_t value = fma32(a, b, vc.word[lane], entry.rm, &flags);
          set_word(&vd, lane, value, known);
          lanes.add(static_cast<unsigned>(element), known, flags);
        }
      }
      break;

    case kOpFmaVv: {
      const Reg& va = source[op.va];
      const Reg& vb = source[op.vb];
      const Reg& vc = source[op.vc];
      Reg& vd = result[op.vd];
      for (int lane = 0; lane < kLanes; ++lane) {
        bool known = word_known(va, lane) && word_known(vb, lane) && word_known(vc, lane);
        unsigned flags = 0;
        uint32_t value = fma32(va.word[lane], vb.word[lane], vc.word[lane], entry.rm, &flags);
        set_word(&vd, lane, value, known);
        lanes.add(static_cast<unsigned>(lane), known, flags);
      }
      break;
    }

    case kOpCvtN: {
      Reg& vd = result[op.vd];
      for (int group = 0; group < 2; ++group) {
        const Reg& va = source[op.va + group];
        for (int lane = 0; lane < kLanes; lane += 2) {
          unsigned flags_low = 0;
          unsigned flags_high = 0;
          uint32_t low = narrow_bf16(va.word[lane], entry.rm, &flags_low);
          uint32_t high = narrow_bf16(va.word[lane + 1], entry.rm, &flags_high);
          bool known_low = word_known(va, lane);
          bool known_high = word_known(va, lane + 1);
          set_word(&vd, kHalfWords * group + lane / 2, low | (high << 16), known_low && known_high);
          lanes.add(static_cast<unsigned>(kLanes * group + lane), known_low, flags_low);
          lanes.add(static_cast<unsigned>(kLanes * group + lane + 1), known_high, flags_high);
        }
      }
      break;
    }

    case kOpCvtW: {
      const Reg& va = source[op.va];
      for (int group = 0; group < 2; ++group) {
        Reg& vd = result[op.vd + group];
        for (int lane = 0; lane < kLanes; ++lane) {
          const int element = kLanes * group + lane;
          bool known = bf16_known(va, element);
          unsigned flags = 0;
          uint32_t value = widen_bf16(bf16_element(va, element), &flags);
          set_word(&vd, lane, value, known);
          lanes.add(static_cast<unsigned>(element), known, flags);
        }
      }
      break;
    }

    case kOpMov:
      result[op.vd] = source[op.va];
      break;

    case kOpLd: {
      unsigned fault_element = 0;
      bool fault = false;
      for (int beat = 0; beat < 2 && entry.has_load; ++beat) {
        for (int slot = 0; slot < kSlots && !fault; ++slot) {
          if ((entry.load[beat].fault >> slot) & 1u) {
            fault = true;
            fault_element = static_cast<unsigned>(kSlots * beat + slot);
          }
        }
      }
      if (fault) return trap(CAUSE_MEMFAULT, fault_element, 0);
      Reg& vd = result[op.vd];
      for (int beat = 0; beat < 2; ++beat) {
        for (int word = 0; word < kHalfWords; ++word) {
          uint32_t value = entry.has_load ? entry.load[beat].word[word] : 0;
          const int index = kHalfWords * beat + word;
          set_word(&vd, index, value, entry.has_load && ((entry.load_known >> index) & 1u));
        }
      }
      break;
    }

    case kOpSt: {
      // a store whose check faults writes nothing and traps at its lowest faulting slot
      for (unsigned slot = 0; slot < 2 * kSlots; ++slot)
        if ((entry.check >> slot) & 1u) return trap(CAUSE_MEMFAULT, slot, 0);
      const Reg& va = source[op.va];
      outcome.is_store = true;
      outcome.store_known = va.known;
      for (int beat = 0; beat < 2; ++beat) {
        Beat& out = outcome.store_beats[beat];
        for (int word = 0; word < kHalfWords; ++word) {
          out.word[word] = va.word[kHalfWords * beat + word];
        }
        out.fault = 0;
        out.last = beat == 1;
      }
      break;
    }

    default:
      fail("unreachable opcode");
  }

  outcome.flags = lanes.flags;
  outcome.flags_known = lanes.known;

  // an unknown element may also have overflowed, so the element is then only a bound
  if (lanes.overflow && entry.trap_en) {
    outcome.is_store = false;
    return trap(CAUSE_OVERFLOW, lanes.element, lanes.flags);
  }

  for (int r = 0; r < kRegisters; ++r) context.reg[r] = result[r];
  context.flags |= lanes.flags;
  outcome.cause = CAUSE_NONE;
  return outcome;
}

}  // namespace jv
