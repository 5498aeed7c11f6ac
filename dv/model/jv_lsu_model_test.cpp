#include <cstdio>
#include <cstring>

#include "jv_lsu_model.h"

namespace {

using jv::lsu::Access;
using jv::lsu::Fate;
using jv::lsu::Fault;
using jv::lsu::Kind;
using jv::lsu::LsuModel;
using jv::lsu::MemOp;
using jv::lsu::Mode;
using jv::lsu::Plan;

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

MemOp make(Kind kind, Mode mode, bool word, uint64_t base, int32_t stride = 0) {
  MemOp op;
  op.kind = kind;
  op.mode = mode;
  op.word = word;
  op.base = base;
  op.stride = stride;
  return op;
}

void fill(MemOp* op, uint8_t seed) {
  for (int k = 0; k < jv::lsu::kRegBytes; ++k) op->data[k] = static_cast<uint8_t>(seed + 3 * k);
}

uint16_t half_at(const LsuModel& model, uint64_t pa) {
  return static_cast<uint16_t>(model.memory().read(pa) | (model.memory().read(pa + 1) << 8));
}

uint16_t element_half(const MemOp& op, int element) {
  return static_cast<uint16_t>(op.data[2 * element] | (op.data[2 * element + 1] << 8));
}

void test_unit_stride() {
  LsuModel model;
  model.table(0).map(0x1, 0x80, true, true);
  model.table(0).map(0x2, 0x81, true, true);

  Plan aligned = jv::lsu::plan_op(make(Kind::kLoad, Mode::kUnit, false, 0x1000), model.table(0), model.memory());
  CHECK(aligned.first_fault == -1 && aligned.fault_slot == -1 && aligned.known_slots == 0xFFFFFFFFu);
  CHECK(aligned.elements[31].pa == 0x8003E);
  CHECK(aligned.accesses.size() == 1);
  CHECK(aligned.accesses[0].pa == 0x80000 && aligned.accesses[0].beats == 2);
  CHECK(aligned.accesses[0].strobe[0] == 0xFFFFFFFFu && aligned.accesses[0].strobe[1] == 0xFFFFFFFFu);

  // three blocks from a 16-byte offset
  Plan offset = jv::lsu::plan_op(make(Kind::kLoad, Mode::kUnit, false, 0x1010), model.table(0), model.memory());
  CHECK(offset.accesses.size() == 1 && offset.accesses[0].beats == 3);
  CHECK(offset.accesses[0].block(0) == 0x80000);
  CHECK(offset.accesses[0].strobe[0] == 0xFFFF0000u && offset.accesses[0].strobe[1] == 0xFFFFFFFFu &&
        offset.accesses[0].strobe[2] == 0x0000FFFFu);

  // pages 1 and 2 are adjacent in physical memory too, yet the op still takes two bursts
  Plan cross = jv::lsu::plan_op(make(Kind::kLoad, Mode::kUnit, false, 0x1FF0), model.table(0), model.memory());
  CHECK(cross.accesses.size() == 2);
  CHECK(cross.accesses[0].pa == 0x80FF0 && cross.accesses[0].beats == 1 && cross.accesses[0].last_element == 8);
  CHECK(cross.accesses[0].strobe[0] == 0xFFFF0000u);
  CHECK(cross.accesses[1].pa == 0x81000 && cross.accesses[1].beats == 2 && cross.accesses[1].first_element == 8);
  CHECK(cross.accesses[1].strobe[0] == 0xFFFFFFFFu && cross.accesses[1].strobe[1] == 0x0000FFFFu);

  // second page unmapped: the first part is read, the fault is element 8
  Plan half_mapped =
      jv::lsu::plan_op(make(Kind::kLoad, Mode::kUnit, false, 0x2FF0), model.table(0), model.memory());
  CHECK(half_mapped.first_fault == 8 && half_mapped.fault_slot == 8 && half_mapped.fault_slots == 0x100);
  CHECK(half_mapped.elements[8].fault == Fault::kUnmapped);
  CHECK(half_mapped.later_slots == 0xFFFFFE00u && half_mapped.known_slots == 0xFFu);
  CHECK(half_mapped.accesses.size() == 1 && half_mapped.accesses[0].last_element == 8);

  // odd base: every slot misaligned, nothing accessed
  Plan odd = jv::lsu::plan_op(make(Kind::kLoad, Mode::kUnit, false, 0x1001), model.table(0), model.memory());
  CHECK(odd.first_fault == 0 && odd.fault_slot == 0 && odd.elements[0].fault == Fault::kMisaligned);
  CHECK(odd.accesses.empty());

  // 48-bit wrap from the top page into page 0
  model.table(0).map(0xFFFFFFFFFull, 0x3, true, true);
  model.table(0).map(0x0, 0x9, true, true);
  Plan wrap = jv::lsu::plan_op(make(Kind::kLoad, Mode::kUnit, false, 0xFFFFFFFFFFF0ull), model.table(0),
                               model.memory());
  CHECK(wrap.first_fault == -1 && wrap.accesses.size() == 2);
  CHECK(wrap.elements[8].va == 0 && wrap.elements[8].pa == 0x9000);
  CHECK(wrap.accesses[0].pa == 0x3FF0 && wrap.accesses[1].pa == 0x9000 && wrap.accesses[1].beats == 2);
}

void test_strided() {
  LsuModel model;
  for (uint64_t vpn = 0x10; vpn < 0x30; ++vpn) model.table(1).map(vpn, 0x400 + vpn, true, true);

  // four consecutive 2-byte elements per access
  Plan dense = jv::lsu::plan_op(make(Kind::kLoad, Mode::kStrided, false, 0x10000, 2), model.table(1),
                                model.memory());
  CHECK(dense.accesses.size() == 8);
  CHECK(dense.accesses[0].pa == 0x410000 && dense.accesses[0].strobe[0] == 0xFFu);
  CHECK(dense.accesses[1].first_element == 4 && dense.accesses[1].strobe[0] == 0xFF00u);
  CHECK(dense.accesses[4].pa == 0x410020 && dense.accesses[4].first_element == 16);

  // stride of one block: one access per element
  Plan sparse = jv::lsu::plan_op(make(Kind::kLoad, Mode::kStrided, true, 0x10004, 32), model.table(1),
                                 model.memory());
  CHECK(sparse.accesses.size() == 16 && sparse.elements.size() == 16);
  CHECK(sparse.accesses[15].pa == 0x4101E0 && sparse.accesses[15].strobe[0] == 0xF0u);

  // negative stride downward across a block edge
  Plan down = jv::lsu::plan_op(make(Kind::kLoad, Mode::kStrided, false, 0x10040, -2), model.table(1),
                               model.memory());
  CHECK(down.elements[1].va == 0x1003E);
  CHECK(down.accesses[0].last_element == 1 && down.accesses[0].pa == 0x410040);
  CHECK(down.accesses[1].first_element == 1 && down.accesses[1].last_element == 5 &&
        down.accesses[1].pa == 0x410020 && down.accesses[1].strobe[0] == 0xFF000000u);

  // stride 0: eight accesses of four elements, the highest element's bytes in each
  MemOp same = make(Kind::kStore, Mode::kStrided, false, 0x10100, 0);
  fill(&same, 7);
  Plan zero = jv::lsu::plan_op(same, model.table(1), model.memory());
  CHECK(zero.accesses.size() == 8);
  CHECK(zero.accesses[2].first_element == 8 && zero.accesses[2].strobe[0] == 0x3u);
  CHECK(zero.accesses[2].data[0][0] == same.data[22] && zero.accesses[2].data[0][1] == same.data[23]);

  // page-sized stride with element 3 unmapped (the faulting STS case)
  model.table(1).unmap(0x13);
  MemOp faulting = make(Kind::kStore, Mode::kStrided, false, 0x10008, 0x1000);
  Plan sts = jv::lsu::plan_op(faulting, model.table(1), model.memory());
  CHECK(sts.first_fault == 3 && sts.fault_slot == 3 && sts.fault_slots == 0x8u);
  CHECK(sts.later_slots == 0xFFFFFFF0u && sts.accesses.size() == 3);
  faulting.word = true;
  Plan stsw = jv::lsu::plan_op(faulting, model.table(1), model.memory());
  CHECK(stsw.first_fault == 3 && stsw.fault_slot == 6 && stsw.fault_slots == 0xC0u);
  CHECK(stsw.later_slots == 0xFFFFFF00u);

  // 32-bit elements at a 2-byte stride: element 1 is misaligned
  Plan mis = jv::lsu::plan_op(make(Kind::kLoad, Mode::kStrided, true, 0x10000, 2), model.table(1),
                              model.memory());
  CHECK(mis.first_fault == 1 && mis.fault_slot == 2 && mis.fault_slots == 0xCu);
  CHECK(mis.elements[1].fault == Fault::kMisaligned);
  CHECK(mis.accesses.size() == 1 && mis.accesses[0].last_element == 1);

  // negative stride below zero wraps at 48 bits
  CHECK(jv::lsu::element_address(make(Kind::kLoad, Mode::kStrided, false, 0x0, -2), 1) == 0xFFFFFFFFFFFEull);
  CHECK(jv::lsu::element_address(make(Kind::kLoad, Mode::kStrided, false, 0x10, INT32_MIN), 2) ==
        0xFFFF00000010ull);
}

void test_indexed_and_permissions() {
  LsuModel model;
  model.table(2).map(0x20, 0x700, true, false);   // read only
  model.table(2).map(0x21, 0x701, false, true);   // write only
  model.table(2).map(0x10021, 0x702, true, true);

  // zero-extended index
  MemOp gather = make(Kind::kLoad, Mode::kIndexed, false, 0x20000);
  for (int i = 0; i < 32; ++i) gather.index[i] = 2 * i;
  gather.index[5] = 0xFFFFFFFEu;
  CHECK(jv::lsu::element_address(gather, 5) == 0x10001FFFEull);
  Plan plan = jv::lsu::plan_op(gather, model.table(2), model.memory());
  CHECK(plan.first_fault == 5 && plan.elements[5].fault == Fault::kUnmapped);
  CHECK(plan.accesses.size() == 2 && plan.accesses[1].first_element == 4 && plan.accesses[1].last_element == 5);

  // .W takes only 16 indices
  MemOp words = make(Kind::kLoad, Mode::kIndexed, true, 0x21000);
  for (int i = 0; i < 32; ++i) words.index[i] = 4 * (15 - (i % 16));
  words.index[16] = 0xDEAD;  // outside the op
  Plan wplan = jv::lsu::plan_op(words, model.table(2), model.memory());
  CHECK(wplan.elements.size() == 16);
  CHECK(wplan.first_fault == 0 && wplan.elements[0].fault == Fault::kPermission && wplan.fault_slots == 0x3u);

  MemOp scatter = make(Kind::kStore, Mode::kIndexed, true, 0x21000);
  for (int i = 0; i < 16; ++i) scatter.index[i] = 4 * (15 - i);
  Plan splan = jv::lsu::plan_op(scatter, model.table(2), model.memory());
  CHECK(splan.first_fault == -1 && splan.accesses.size() == 4);
  CHECK(splan.accesses[0].pa == 0x701020 && splan.accesses[0].strobe[0] == 0xFFFF0000u);

  // store to a read-only page
  Plan ro = jv::lsu::plan_op(make(Kind::kStore, Mode::kUnit, false, 0x20000), model.table(2), model.memory());
  CHECK(ro.first_fault == 0 && ro.elements[0].fault == Fault::kPermission && ro.accesses.empty());

  // two elements on one byte pair: the higher one remains
  MemOp twice = make(Kind::kStore, Mode::kIndexed, false, 0x21000);
  fill(&twice, 11);
  for (int i = 0; i < 32; ++i) twice.index[i] = 0x100 + 2 * i;
  twice.index[2] = 0x10;
  twice.index[7] = 0x10;
  const uint64_t serial = model.request(2, twice, Fate::kTaken);
  CHECK(model.oldest(2)->serial == serial);
  model.retire(2);
  CHECK(half_at(model, 0x701010) == element_half(twice, 7));
  CHECK(half_at(model, 0x701100) == element_half(twice, 0));
}

void test_read_errors() {
  LsuModel model;
  model.table(3).map(0x5, 0x55, true, true);
  model.memory().poison_read(0x55020);

  // second beat of the burst fails: slots 16 to 31
  Plan unit = jv::lsu::plan_op(make(Kind::kLoad, Mode::kUnit, false, 0x5000), model.table(3), model.memory());
  CHECK(unit.first_fault == 16 && unit.fault_slot == 16 && unit.elements[16].fault == Fault::kReadError);
  CHECK(unit.accesses.size() == 1 && !unit.accesses[0].optional && unit.known_slots == 0xFFFFu);

  // elements above a failed read may still be accessed
  Plan strided = jv::lsu::plan_op(make(Kind::kLoad, Mode::kStrided, true, 0x5000, 16), model.table(3),
                                  model.memory());
  CHECK(strided.first_fault == 2 && strided.fault_slot == 4 && strided.fault_slots == 0x30u);
  CHECK(strided.accesses.size() == 8);
  CHECK(!strided.accesses[1].optional && strided.accesses[2].optional);

  // stores are not read
  Plan store = jv::lsu::plan_op(make(Kind::kStore, Mode::kUnit, false, 0x5000), model.table(3), model.memory());
  CHECK(store.first_fault == -1);

  // a write error leaves its elements unwritten and is recorded
  model.memory().poison_write(0x55040);
  MemOp st = make(Kind::kStore, Mode::kUnit, false, 0x5030);
  fill(&st, 1);
  model.request(3, st, Fate::kTaken);
  model.retire(3);
  CHECK(half_at(model, 0x55030) == element_half(st, 0));
  CHECK(half_at(model, 0x55040) == static_cast<uint16_t>(jv::lsu::Memory::background(0x55040) |
                                                         (jv::lsu::Memory::background(0x55041) << 8)));
  CHECK(model.write_failures().size() == 16 && model.write_failures()[0] == 0x55040);

  // a store translated again at its write: one page lost its write permission, one moved
  model.table(3).map(0x6, 0x66, true, true);
  model.table(3).map(0x7, 0x67, true, true);
  MemOp sts = make(Kind::kStore, Mode::kStrided, false, 0x6FF0, 4);
  fill(&sts, 9);
  model.request(3, sts, Fate::kTaken);
  CHECK(model.oldest(3)->plan.accesses.size() == 8);
  model.table(3).map(0x6, 0x66, true, false);
  model.table(3).map(0x7, 0x77, true, true);
  model.retire(3);
  CHECK(model.last_lookup_failures().size() == 1 && model.last_lookup_failures()[0] == 0x6FF0);
  CHECK(model.last_writes().size() == 7 && model.last_writes()[0].pa == 0x77000 && model.last_writes()[0].first_element == 4);
  CHECK(half_at(model, 0x66FF0) == static_cast<uint16_t>(jv::lsu::Memory::background(0x66FF0) |
                                                         (jv::lsu::Memory::background(0x66FF1) << 8)));
  CHECK(half_at(model, 0x77000) == element_half(sts, 4) && half_at(model, 0x67000) != element_half(sts, 4));
}

void test_ordering() {
  LsuModel model;
  // page 0 maps above page 1 in physical memory
  model.table(0).map(0x0, 0x205, true, true);
  model.table(0).map(0x1, 0x104, true, true);
  model.table(1).map(0x1, 0x104, true, true);

  MemOp cross = make(Kind::kStore, Mode::kUnit, false, 0x0FE0);
  fill(&cross, 100);
  const Plan plan = jv::lsu::plan_op(cross, model.table(0), model.memory());
  CHECK(plan.accesses.size() == 2);
  CHECK(plan.accesses[0].pa == 0x205FE0 && plan.accesses[0].beats == 1);
  CHECK(plan.accesses[1].pa == 0x104000 && plan.accesses[1].beats == 1);
  CHECK(plan.accesses[1].data[0][0] == cross.data[32]);

  // a younger load of the second page sees the pending store, another context does not
  const uint64_t store = model.request(0, cross, Fate::kTaken);
  const uint64_t load = model.request(0, make(Kind::kLoad, Mode::kUnit, false, 0x1000), Fate::kTaken);
  const uint64_t other = model.request(1, make(Kind::kLoad, Mode::kUnit, false, 0x1000), Fate::kTaken);
  uint8_t value[64];
  uint32_t known = 0;
  model.load_value(load, value, &known);
  CHECK(known == 0xFFFFFFFFu);
  CHECK(std::memcmp(value, cross.data + 32, 32) == 0);
  CHECK(value[32] == jv::lsu::Memory::background(0x104020));
  model.load_value(other, value, &known);
  CHECK(value[0] == jv::lsu::Memory::background(0x104000));

  // a younger store is invisible to the load, and retire order applies the older one first
  MemOp later = make(Kind::kStore, Mode::kUnit, false, 0x1000);
  fill(&later, 200);
  model.request(0, later, Fate::kTaken);
  model.load_value(load, value, &known);
  CHECK(value[0] == cross.data[32]);
  CHECK(model.oldest(0)->serial == store);
  model.retire(0);
  CHECK(model.memory().read(0x205FE0) == cross.data[0] && model.memory().read(0x104000) == cross.data[32]);
  model.load_value(load, value, &known);
  CHECK(value[0] == cross.data[32]);
  model.retire(0);
  model.retire(0);
  CHECK(model.memory().read(0x104000) == later.data[0]);
  model.load_value(other, value, &known);
  CHECK(value[0] == later.data[0]);

  // dropped, faulting and trapped stores never write and are never seen
  MemOp dropped = make(Kind::kStore, Mode::kUnit, false, 0x1000);
  fill(&dropped, 50);
  model.request(0, dropped, Fate::kDropped);
  MemOp bad = make(Kind::kStore, Mode::kStrided, false, 0x1000, 0x1000);
  fill(&bad, 60);
  model.request(0, bad, Fate::kTaken);
  const uint64_t behind = model.request(0, make(Kind::kLoad, Mode::kUnit, false, 0x1000), Fate::kTaken);
  model.load_value(behind, value, &known);
  CHECK(value[0] == later.data[0]);
  CHECK(model.oldest(0)->op.mode == Mode::kStrided && model.oldest(0)->plan.fault_slot == 1);
  model.trap(0);
  CHECK(model.oldest(0) == nullptr);
  MemOp cancelled = make(Kind::kStore, Mode::kUnit, false, 0x1000);
  fill(&cancelled, 70);
  model.request(0, cancelled, Fate::kTaken);
  model.trap(0);
  const uint64_t after = model.request(0, make(Kind::kLoad, Mode::kUnit, false, 0x1000), Fate::kTaken);
  model.load_value(after, value, &known);
  CHECK(value[0] == later.data[0] && value[1] == later.data[1]);
  model.retire(0);
  CHECK(model.memory().read(0x104000) == later.data[0]);
}

}  // namespace

int main() {
  test_unit_stride();
  test_strided();
  test_indexed_and_permissions();
  test_read_errors();
  test_ordering();
  std::printf("%ld passed, %ld failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
