#include <cstdio>
#include <initializer_list>
#include <utility>

#include "jv_model.h"

namespace {

enum : unsigned { FMAW_VV = 0, FMAW_VF = 1, FMA_VV = 2, CVT_N = 3, CVT_W = 4, MOV = 5, LD = 6, ST = 7 };
enum : unsigned { RNE = 0, RTZ = 1, RDN = 2, RUP = 3, RMM = 4, DYN = 7 };
constexpr unsigned kNx = 1;
constexpr unsigned kOfNx = 5;
constexpr unsigned kNv = 16;

long passed = 0;
long failed = 0;

void check(bool ok, const char* what, int line) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL line %d: %s\n", line, what);
  }
}
#define CHECK(x) check((x), #x, __LINE__)

jv::Op op(unsigned opcode, unsigned rm, unsigned vd, unsigned va, unsigned vb, unsigned vc,
          unsigned tag, unsigned scalar = 0) {
  return jv::Op{opcode, rm, vd, va, vb, vc, scalar, tag};
}

struct Image {
  uint32_t word[16];
};

Image fp32_fill(uint32_t value, std::initializer_list<std::pair<int, uint32_t>> changes = {}) {
  Image image{};
  for (uint32_t& word : image.word) word = value;
  for (const auto& change : changes) image.word[change.first] = change.second;
  return image;
}

Image bf16_fill(uint16_t value, std::initializer_list<std::pair<int, uint16_t>> changes = {}) {
  uint16_t element[32];
  for (uint16_t& each : element) each = value;
  for (const auto& change : changes) element[change.first] = change.second;
  Image image{};
  for (int i = 0; i < 16; ++i) {
    image.word[i] = element[2 * i] | (static_cast<uint32_t>(element[2 * i + 1]) << 16);
  }
  return image;
}

void load(jv::Model* model, int ctx, unsigned vd, const Image& image, unsigned tag,
          uint16_t fault0 = 0, uint16_t fault1 = 0, unsigned rm = RNE, unsigned opcode = LD) {
  jv::Beat beats[2]{};
  for (int beat = 0; beat < 2; ++beat) {
    for (int word = 0; word < 8; ++word) beats[beat].word[word] = image.word[8 * beat + word];
    beats[beat].last = beat == 1;
  }
  beats[0].fault = fault0;
  beats[1].fault = fault1;
  model->accept(ctx, op(opcode, rm, vd, 0, 0, 0, tag), RNE, false, beats);
}

bool retires(jv::Model* model, int ctx, unsigned tag, unsigned flags) {
  jv::Outcome outcome = model->step(ctx);
  return !outcome.trap && outcome.tag == tag && outcome.flags == flags && outcome.flags_known;
}

bool traps(jv::Model* model, int ctx, unsigned tag, unsigned cause, unsigned element,
           unsigned flags) {
  jv::Outcome outcome = model->step(ctx);
  return outcome.trap && outcome.tag == tag && outcome.cause == cause &&
         outcome.element == element && outcome.flags == flags;
}

bool holds(const jv::Model& model, int ctx, int r, const Image& image) {
  const jv::Reg& reg = model.reg(ctx, r);
  if (reg.known != 0xFFFF) return false;
  for (int i = 0; i < 16; ++i) {
    if (reg.word[i] != image.word[i]) return false;
  }
  return true;
}

void test_encoding() {
  jv::Op in = op(CVT_N, DYN, 2, 4, 0, 0, 0xAB);
  uint64_t word = jv::op_encode(in);
  CHECK(word == (3ull | 7ull << 5 | 2ull << 8 | 4ull << 13 | 0xABull << 44));
  jv::Op full = op(FMAW_VF, RMM, 30, 17, 9, 28, 0x5C, 0xBEEF);
  jv::Op out = jv::op_decode(jv::op_encode(full));
  CHECK(out.opcode == FMAW_VF && out.rm == RMM && out.vd == 30 && out.va == 17 && out.vb == 9 &&
        out.vc == 28 && out.scalar == 0xBEEF && out.tag == 0x5C);
  CHECK(jv::op_encode(full) >> 52 == 0);
}

// 1.5 x 2 + 0.25 = 3.25 everywhere except (1 + 2^-7)^2 = 1 + 2^-6 + 2^-14 at elements 5 and 20
void test_fmaw_chain() {
  jv::Model model;
  const int ctx = 0;
  load(&model, ctx, 4, bf16_fill(0x3FC0, {{5, 0x3F81}, {20, 0x3F81}}), 1);
  load(&model, ctx, 6, bf16_fill(0x4000, {{5, 0x3F81}, {20, 0x3F81}}), 2);
  load(&model, ctx, 8, fp32_fill(0x3E800000, {{5, 0}}), 3);
  load(&model, ctx, 9, fp32_fill(0x3E800000, {{4, 0}}), 4);
  model.accept(ctx, op(FMAW_VV, RNE, 10, 4, 6, 8, 5), RNE, true);
  model.accept(ctx, op(CVT_N, RUP, 12, 10, 0, 0, 6), RNE, true);
  model.accept(ctx, op(CVT_N, DYN, 13, 10, 0, 0, 7), RUP, true);
  model.accept(ctx, op(CVT_N, DYN, 14, 10, 0, 0, 8), RNE, true);
  model.accept(ctx, op(CVT_N, RNE, 15, 10, 0, 0, 9), RUP, true);
  model.accept(ctx, op(ST, RNE, 0, 12, 0, 0, 10), RNE, true);
  model.accept(ctx, op(FMAW_VF, RTZ, 16, 4, 0, 8, 11, 0xC000), RNE, true);

  for (unsigned tag = 1; tag <= 4; ++tag) CHECK(retires(&model, ctx, tag, 0));
  CHECK(retires(&model, ctx, 5, 0));
  CHECK(holds(model, ctx, 10, fp32_fill(0x40500000, {{5, 0x3F820200}})));
  CHECK(holds(model, ctx, 11, fp32_fill(0x40500000, {{4, 0x3F820200}})));

  const Image up = bf16_fill(0x4050, {{5, 0x3F83}, {20, 0x3F83}});
  const Image even = bf16_fill(0x4050, {{5, 0x3F82}, {20, 0x3F82}});
  CHECK(retires(&model, ctx, 6, kNx));
  CHECK(holds(model, ctx, 12, up));
  CHECK(retires(&model, ctx, 7, kNx));
  CHECK(holds(model, ctx, 13, up));
  CHECK(retires(&model, ctx, 8, kNx));
  CHECK(holds(model, ctx, 14, even));
  CHECK(retires(&model, ctx, 9, kNx));
  CHECK(holds(model, ctx, 15, even));

  jv::Outcome store = model.step(ctx);
  CHECK(!store.trap && store.is_store && store.tag == 10 && store.flags == 0);
  CHECK(store.store_known == 0xFFFF);
  CHECK(store.store_beats[0].word[0] == 0x40504050u && store.store_beats[0].word[2] == 0x3F834050u);
  CHECK(store.store_beats[1].word[2] == 0x40503F83u && store.store_beats[1].word[7] == 0x40504050u);
  CHECK(!store.store_beats[0].last && store.store_beats[1].last);

  // scalar -2.0: -3 + 0.25 = -2.75, and -2 - 2^-6 exactly at element 5
  CHECK(retires(&model, ctx, 11, 0));
  CHECK(holds(model, ctx, 16, fp32_fill(0xC0300000, {{5, 0xC0010000}})));
  CHECK(holds(model, ctx, 17, fp32_fill(0xC0300000, {{4, 0xC0010000}})));
  CHECK(model.accrued_flags(ctx) == kNx);
  CHECK(!model.pending(ctx));
  model.clear_flags(ctx, kNx);
  CHECK(model.accrued_flags(ctx) == 0);
}

// 2^127 x 2 overflows at lanes 3 and 9, every other lane gives 2
void test_overflow() {
  jv::Model model;
  const int ctx = 1;
  load(&model, ctx, 0, fp32_fill(0x3F800000, {{3, 0x7F000000}, {9, 0x7F000000}}), 1);
  load(&model, ctx, 1, fp32_fill(0x40000000), 2);
  load(&model, ctx, 2, fp32_fill(0), 3);
  load(&model, ctx, 3, fp32_fill(0x12345678), 4);
  for (unsigned tag = 1; tag <= 4; ++tag) CHECK(retires(&model, ctx, tag, 0));

  model.accept(ctx, op(FMA_VV, RNE, 3, 0, 1, 2, 20), RNE, true);
  model.accept(ctx, op(MOV, RNE, 5, 1, 0, 0, 21), RNE, true);
  CHECK(traps(&model, ctx, 20, jv::CAUSE_OVERFLOW, 3, kOfNx));
  CHECK(!model.pending(ctx));
  CHECK(holds(model, ctx, 3, fp32_fill(0x12345678)));
  CHECK(model.reg(ctx, 5).known == 0);
  CHECK(model.accrued_flags(ctx) == 0);

  model.accept(ctx, op(FMA_VV, RTZ, 3, 0, 1, 2, 22), RNE, false);
  model.accept(ctx, op(FMA_VV, DYN, 4, 0, 1, 2, 23), RNE, false);
  CHECK(retires(&model, ctx, 22, kOfNx));
  CHECK(holds(model, ctx, 3, fp32_fill(0x40000000, {{3, 0x7F7FFFFF}, {9, 0x7F7FFFFF}})));
  CHECK(retires(&model, ctx, 23, kOfNx));
  CHECK(holds(model, ctx, 4, fp32_fill(0x40000000, {{3, 0x7F800000}, {9, 0x7F800000}})));
  CHECK(model.accrued_flags(ctx) == kOfNx);

  // group 1 overflows at elements 18 and 25, group 0 is exact
  load(&model, ctx, 6, bf16_fill(0x3F80, {{18, 0x7F00}, {25, 0x7F00}, {2, 0x3F81}}), 30);
  load(&model, ctx, 7, bf16_fill(0x4000, {{2, 0x3F81}}), 31);
  load(&model, ctx, 8, fp32_fill(0), 32);
  load(&model, ctx, 9, fp32_fill(0), 33);
  load(&model, ctx, 10, fp32_fill(0x3F800000), 34);
  model.accept(ctx, op(FMAW_VV, RNE, 8, 6, 7, 8, 35), RNE, true);
  for (unsigned tag = 30; tag <= 34; ++tag) CHECK(retires(&model, ctx, tag, 0));
  CHECK(traps(&model, ctx, 35, jv::CAUSE_OVERFLOW, 18, kOfNx));
  CHECK(holds(model, ctx, 8, fp32_fill(0)));

  // the overflow trap enable is captured per op, and an op without overflow never traps
  model.accept(ctx, op(FMAW_VV, RNE, 12, 7, 7, 8, 36), RNE, true);
  CHECK(retires(&model, ctx, 36, 0));
  CHECK(holds(model, ctx, 12, fp32_fill(0x40800000, {{2, 0x3F820200}})));
}

void test_illegal() {
  jv::Model model;
  const int ctx = 2;
  load(&model, ctx, 0, fp32_fill(0x3F800000), 1);
  CHECK(retires(&model, ctx, 1, 0));

  const jv::Op illegal[] = {
      op(16, RNE, 0, 0, 0, 0, 40),     op(31, RNE, 0, 0, 0, 0, 41),
      op(12, RNE, 0, 0, 3, 0, 48),     op(14, RNE, 0, 0, 5, 0, 49),
      op(MOV, 5, 2, 0, 0, 0, 42),      op(ST, 6, 0, 0, 0, 0, 43),
      op(FMAW_VV, RNE, 3, 0, 0, 0, 44), op(FMAW_VF, RNE, 2, 0, 0, 1, 45),
      op(CVT_N, RNE, 2, 1, 0, 0, 46),  op(CVT_W, RNE, 1, 0, 0, 0, 47),
  };
  for (const jv::Op& each : illegal) {
    model.accept(ctx, each, RNE, true);
    model.accept(ctx, op(MOV, RNE, 4, 0, 0, 0, 50), RNE, true);
    CHECK(traps(&model, ctx, each.tag, jv::CAUSE_ILLEGAL, 0, 0));
    CHECK(!model.pending(ctx));
  }
  CHECK(model.reg(ctx, 4).known == 0);

  // odd registers where no pair base is required are legal
  model.accept(ctx, op(FMA_VV, RNE, 3, 0, 0, 0, 51), RNE, true);
  model.accept(ctx, op(CVT_N, RNE, 5, 0, 0, 0, 52), RNE, true);
  model.accept(ctx, op(CVT_W, RNE, 6, 1, 0, 0, 53), RNE, true);
  model.accept(ctx, op(FMAW_VV, RNE, 8, 1, 3, 10, 54), RNE, true);
  CHECK(retires(&model, ctx, 51, 0));
  CHECK(holds(model, ctx, 3, fp32_fill(0x40000000)));
  jv::Outcome narrow = model.step(ctx);
  CHECK(!narrow.trap && narrow.tag == 52 && !narrow.flags_known);
  CHECK(model.reg(ctx, 5).known == 0x00FF && model.reg(ctx, 5).word[0] == 0x3F803F80u);
  jv::Outcome widen = model.step(ctx);
  CHECK(!widen.trap && widen.tag == 53 && !widen.flags_known);
  CHECK(model.reg(ctx, 6).known == 0 && model.reg(ctx, 7).known == 0);
  jv::Outcome fmaw = model.step(ctx);
  CHECK(!fmaw.trap && fmaw.tag == 54 && !fmaw.flags_known);
}

void test_load_fault() {
  jv::Model model;
  const int ctx = 3;
  load(&model, ctx, 7, fp32_fill(0x11111111), 1);
  load(&model, ctx, 7, fp32_fill(0x22222222), 2, 0x0000, 0x0104);
  model.accept(ctx, op(MOV, RNE, 8, 7, 0, 0, 3), RNE, true);
  CHECK(retires(&model, ctx, 1, 0));
  CHECK(traps(&model, ctx, 2, jv::CAUSE_MEMFAULT, 18, 0));
  CHECK(!model.pending(ctx));
  CHECK(holds(model, ctx, 7, fp32_fill(0x11111111)));

  load(&model, ctx, 7, fp32_fill(0x33333333), 4, 0x8000, 0x0001);
  CHECK(traps(&model, ctx, 4, jv::CAUSE_MEMFAULT, 15, 0));
  load(&model, ctx, 7, fp32_fill(0x44444444), 5, 0x0001, 0x0000, 5);
  CHECK(traps(&model, ctx, 5, jv::CAUSE_ILLEGAL, 0, 0));
  load(&model, ctx, 7, fp32_fill(0x55555555), 6);
  CHECK(retires(&model, ctx, 6, 0));
  CHECK(holds(model, ctx, 7, fp32_fill(0x55555555)));
}

// the strided and indexed ops act as LD and ST; a store check fault traps at its lowest slot
void test_memory_ops() {
  jv::Model model;
  const int ctx = 1;
  load(&model, ctx, 3, fp32_fill(0x3F800000), 1, 0, 0, RNE, 9);
  load(&model, ctx, 4, fp32_fill(0x40000000), 2, 0, 0, RNE, 12);
  CHECK(retires(&model, ctx, 1, 0));
  CHECK(retires(&model, ctx, 2, 0));
  CHECK(holds(model, ctx, 3, fp32_fill(0x3F800000)));
  CHECK(holds(model, ctx, 4, fp32_fill(0x40000000)));

  model.accept(ctx, op(10, RNE, 0, 3, 0, 0, 3), RNE, true);
  jv::Outcome store = model.step(ctx);
  CHECK(!store.trap && store.is_store && store.tag == 3 && store.store_beats[1].word[7] == 0x3F800000);

  model.accept(ctx, op(15, RNE, 0, 4, 6, 0, 4), RNE, true, nullptr, 0x00300000);
  model.accept(ctx, op(MOV, RNE, 5, 4, 0, 0, 5), RNE, true);
  CHECK(traps(&model, ctx, 4, jv::CAUSE_MEMFAULT, 20, 0));
  CHECK(!model.pending(ctx));
  CHECK(model.reg(ctx, 5).known == 0);

  model.accept(ctx, op(ST, RNE, 0, 3, 0, 0, 6), RNE, true, nullptr, 0x80000000);
  CHECK(traps(&model, ctx, 6, jv::CAUSE_MEMFAULT, 31, 0));
  load(&model, ctx, 6, fp32_fill(0x22222222), 7, 0x0000, 0x0400, RNE, 13);
  CHECK(traps(&model, ctx, 7, jv::CAUSE_MEMFAULT, 26, 0));
}

// CVT.N with vd = va + 1 reads the old va + 1 for group 1
void test_overlap() {
  jv::Model model;
  load(&model, 0, 8, fp32_fill(0x40400000), 1);
  load(&model, 0, 9, fp32_fill(0x40A00000), 2);
  model.accept(0, op(CVT_N, RNE, 9, 8, 0, 0, 3), RNE, false);
  model.accept(0, op(FMAW_VF, RNE, 8, 1, 0, 8, 4, 0x0000), RNE, false);
  for (unsigned tag = 1; tag <= 3; ++tag) CHECK(retires(&model, 0, tag, 0));
  CHECK(holds(model, 0, 9, bf16_fill(0x4040, {{16, 0x40A0}, {17, 0x40A0}, {18, 0x40A0},
                                             {19, 0x40A0}, {20, 0x40A0}, {21, 0x40A0},
                                             {22, 0x40A0}, {23, 0x40A0}, {24, 0x40A0},
                                             {25, 0x40A0}, {26, 0x40A0}, {27, 0x40A0},
                                             {28, 0x40A0}, {29, 0x40A0}, {30, 0x40A0},
                                             {31, 0x40A0}})));

  // v1 is unknown, so the product is unknown even though the scalar is zero
  jv::Outcome fmaw = model.step(0);
  CHECK(!fmaw.trap && !fmaw.flags_known && model.reg(0, 8).known == 0);

  // a signalling nan widens to the canonical nan with NV
  load(&model, 1, 2, bf16_fill(0xBF80, {{7, 0x7F81}, {30, 0x0001}}), 6);
  model.accept(1, op(CVT_W, RNE, 4, 2, 0, 0, 7), RNE, true);
  CHECK(retires(&model, 1, 6, 0));
  CHECK(retires(&model, 1, 7, kNv));
  CHECK(holds(model, 1, 4, fp32_fill(0xBF800000, {{7, 0x7FC00000}})));
  CHECK(holds(model, 1, 5, fp32_fill(0xBF800000, {{14, 0x00010000}})));
}

void test_unknown_and_reset() {
  jv::Model model;
  model.accept(2, op(ST, RNE, 0, 6, 0, 0, 1), RNE, false);
  jv::Outcome store = model.step(2);
  CHECK(store.is_store && store.store_known == 0 && store.flags_known);
  load(&model, 2, 2, fp32_fill(0x3F800000), 2);
  model.accept(2, op(CVT_N, RNE, 6, 2, 0, 0, 3), RNE, false);
  model.accept(2, op(MOV, RNE, 7, 6, 0, 0, 4), RNE, false);
  model.accept(2, op(ST, RNE, 0, 7, 0, 0, 5), RNE, false);
  CHECK(retires(&model, 2, 2, 0));
  jv::Outcome narrow = model.step(2);
  CHECK(!narrow.trap && !narrow.flags_known && narrow.flags == 0);
  CHECK(retires(&model, 2, 4, 0));
  store = model.step(2);
  CHECK(store.is_store && store.store_known == 0x00FF && store.store_beats[0].word[3] == 0x3F803F80u);

  model.accept(3, op(MOV, RNE, 1, 0, 0, 0, 9), RNE, false);
  model.reset();
  CHECK(!model.pending(3));
  CHECK(model.reg(2, 7).known == 0 && model.reg(2, 2).known == 0);
  CHECK(model.accrued_flags(0) == 0);
}

}  // namespace

int main() {
  test_encoding();
  test_fmaw_chain();
  test_overflow();
  test_illegal();
  test_load_fault();
  test_memory_ops();
  test_overlap();
  test_unknown_and_reset();
  std::printf("%ld passed, %ld failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
