#include "jv_lsu_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace jv {
namespace lsu {
namespace {

[[noreturn]] void fail(const char* message) {
  std::fprintf(stderr, "jv::lsu::LsuModel: %s\n", message);
  std::abort();
}

uint64_t va_block(uint64_t va) { return (va & kVaMask) / kBlockBytes; }

bool fault_known_early(Fault fault) { return fault != Fault::kNone && fault != Fault::kReadError; }

void place(Access* access, uint64_t pa, uint8_t value) {
  const uint64_t offset = pa - access->block(0);
  const int beat = static_cast<int>(offset / kBlockBytes);
  const int byte = static_cast<int>(offset % kBlockBytes);
  access->strobe[beat] |= 1u << byte;
  access->data[beat][byte] = value;
}

}  // namespace

void PageTable::map(uint64_t vpn, uint64_t ppn, bool read, bool write) {
  entries_[vpn & ((uint64_t{1} << kVpnBits) - 1)] = Mapping{ppn & ((uint64_t{1} << kPpnBits) - 1), read, write};
}

void PageTable::unmap(uint64_t vpn) { entries_.erase(vpn & ((uint64_t{1} << kVpnBits) - 1)); }

const Mapping* PageTable::find(uint64_t vpn) const {
  auto it = entries_.find(vpn & ((uint64_t{1} << kVpnBits) - 1));
  return it == entries_.end() ? nullptr : &it->second;
}

uint8_t Memory::background(uint64_t pa) {
  uint64_t x = (pa & kPaMask) * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  x *= 0xBF58476D1CE4E5B9ull;
  return static_cast<uint8_t>(x >> 56);
}

uint8_t Memory::read(uint64_t pa) const {
  auto it = bytes_.find(pa & kPaMask);
  return it == bytes_.end() ? background(pa) : it->second;
}

void Memory::write(uint64_t pa, uint8_t value) { bytes_[pa & kPaMask] = value; }

void Memory::clear() {
  bytes_.clear();
  read_errors_.clear();
  write_errors_.clear();
}

int element_count(const MemOp& op) { return op.mode != Mode::kUnit && op.word ? kSlots / 2 : kSlots; }

int element_bytes(const MemOp& op) { return op.mode != Mode::kUnit && op.word ? 4 : 2; }

uint64_t element_address(const MemOp& op, int element) {
  switch (op.mode) {
    case Mode::kUnit: return (op.base + 2 * static_cast<uint64_t>(element)) & kVaMask;
    case Mode::kStrided:
      return (op.base + static_cast<uint64_t>(static_cast<int64_t>(element) * op.stride)) & kVaMask;
    case Mode::kIndexed: return (op.base + op.index[element]) & kVaMask;
  }
  return 0;
}

uint32_t element_slots(const MemOp& op, int element) {
  return element_bytes(op) == 4 ? 3u << (2 * element) : 1u << element;
}

Plan plan_op(const MemOp& op, const PageTable& table, const Memory& memory) {
  Plan plan;
  const int count = element_count(op);
  const int bytes = element_bytes(op);
  const bool load = op.kind == Kind::kLoad;

  // element faults
  int early_bound = count;
  int read_bound = count;
  for (int e = 0; e < count; ++e) {
    Element element{element_address(op, e), 0, Fault::kNone};
    const Mapping* mapping = table.find(element.va >> kPageBits);
    if (element.va % bytes != 0) {
      element.fault = Fault::kMisaligned;
    } else if (mapping == nullptr) {
      element.fault = Fault::kUnmapped;
    } else if (load ? !mapping->read : !mapping->write) {
      element.fault = Fault::kPermission;
    }
    if (mapping != nullptr) element.pa = ((mapping->ppn << kPageBits) | (element.va & (kPageBytes - 1))) & kPaMask;
    if (element.fault == Fault::kNone && load && memory.read_error(element.pa)) element.fault = Fault::kReadError;
    if (fault_known_early(element.fault)) early_bound = std::min(early_bound, e);
    if (element.fault == Fault::kReadError) read_bound = std::min(read_bound, e);
    plan.elements.push_back(element);
  }
  for (int e = 0; e < count; ++e) {
    const uint32_t slots = element_slots(op, e);
    if (plan.first_fault < 0 && plan.elements[e].fault != Fault::kNone) {
      plan.first_fault = e;
      plan.fault_slots = slots;
      plan.fault_slot = __builtin_ctz(slots);
    } else if (plan.first_fault >= 0) {
      plan.later_slots |= slots;
    } else {
      plan.known_slots |= slots;
    }
  }

  // accesses
  if (op.mode == Mode::kUnit) {
    int e = 0;
    while (e < early_bound) {
      const uint64_t va = plan.elements[e].va;
      const int room = static_cast<int>((kPageBytes - (va & (kPageBytes - 1))) / 2);
      const int part = std::min(count - e, room);
      Access access{};
      access.pa = plan.elements[e].pa;
      access.first_element = e;
      access.last_element = e + part;
      access.beats = static_cast<int>(((access.pa % kBlockBytes) + 2 * part + kBlockBytes - 1) / kBlockBytes);
      access.optional = e > read_bound;
      for (int k = e; k < e + part; ++k) {
        for (int b = 0; b < 2; ++b) place(&access, plan.elements[k].pa + b, op.data[2 * k + b]);
      }
      plan.accesses.push_back(access);
      e += part;
    }
  } else {
    int e = 0;
    while (e < early_bound) {
      const uint64_t block = va_block(plan.elements[e].va);
      int last = e + 1;
      while (last < early_bound && last - e < 4 && va_block(plan.elements[last].va) == block) ++last;
      Access access{};
      access.pa = plan.elements[e].pa & ~uint64_t{kBlockBytes - 1};
      access.beats = 1;
      access.first_element = e;
      access.last_element = last;
      access.optional = e > read_bound;
      for (int k = e; k < last; ++k) {
        for (int b = 0; b < bytes; ++b) place(&access, plan.elements[k].pa + b, op.data[bytes * k + b]);
      }
      plan.accesses.push_back(access);
      e = last;
    }
  }
  return plan;
}

std::vector<Access> write_accesses(const MemOp& op, const Plan& plan, const PageTable& table,
                                   std::vector<uint64_t>* lookup_failures) {
  std::vector<Access> writes;
  const int bytes = element_bytes(op);
  for (const Access& planned : plan.accesses) {
    const uint64_t va = plan.elements[planned.first_element].va;
    const Mapping* mapping = table.find(va >> kPageBits);
    if (mapping == nullptr || !mapping->write) {
      if (lookup_failures) lookup_failures->push_back(va);
      continue;
    }
    Access access = planned;
    std::memset(access.strobe, 0, sizeof(access.strobe));
    const uint64_t page = mapping->ppn << kPageBits;
    access.pa = (page | (planned.pa & (kPageBytes - 1))) & kPaMask;
    for (int k = planned.first_element; k < planned.last_element; ++k) {
      const uint64_t pa = (page | (plan.elements[k].va & (kPageBytes - 1))) & kPaMask;
      for (int b = 0; b < bytes; ++b) place(&access, pa + b, op.data[bytes * k + b]);
    }
    writes.push_back(access);
  }
  return writes;
}

LsuModel::LsuModel() { reset(); }

void LsuModel::reset() {
  for (auto& queue : ops_) queue.clear();
}

uint64_t LsuModel::request(int ctx, const MemOp& op, Fate fate) {
  OpRecord record{next_serial_++, ctx, op, fate, plan_op(op, tables_[ctx], memory_)};
  record.cancelled = fate != Fate::kTaken;
  ops_[ctx].push_back(record);
  return record.serial;
}

const OpRecord* LsuModel::find(uint64_t serial) const {
  for (const auto& queue : ops_) {
    for (const auto& record : queue) {
      if (record.serial == serial) return &record;
    }
  }
  return nullptr;
}

const OpRecord* LsuModel::oldest(int ctx) const {
  for (const auto& record : ops_[ctx]) {
    if (!record.retired && !record.cancelled) return &record;
  }
  return nullptr;
}

void LsuModel::set_store_data(uint64_t serial, const uint8_t data[kRegBytes]) {
  for (auto& queue : ops_) {
    for (auto& record : queue) {
      if (record.serial != serial) continue;
      std::memcpy(record.op.data, data, kRegBytes);
      return;
    }
  }
  fail("set_store_data of no pending op");
}

void LsuModel::retire(int ctx) {
  auto& queue = ops_[ctx];
  while (!queue.empty() && queue.front().cancelled) queue.pop_front();
  if (queue.empty()) fail("retire with no live op");
  OpRecord& record = queue.front();
  if (record.plan.first_fault >= 0) fail("retire of a faulting op");
  record.retired = true;
  if (record.op.kind == Kind::kStore) apply_store(record);
  queue.pop_front();
  while (!queue.empty() && queue.front().cancelled) queue.pop_front();
}

void LsuModel::trap(int ctx) {
  ops_[ctx].clear();
}

std::vector<uint64_t> LsuModel::apply_store(const OpRecord& record) {
  std::vector<uint64_t> failures;
  last_lookup_failures_.clear();
  last_writes_ = write_accesses(record.op, record.plan, tables_[record.ctx], &last_lookup_failures_);
  const int bytes = element_bytes(record.op);
  for (const Access& access : last_writes_) {
    const uint64_t page = access.pa & ~(kPageBytes - 1);
    for (int e = access.first_element; e < access.last_element; ++e) {
      const uint64_t pa = page | (record.plan.elements[e].va & (kPageBytes - 1));
      if (memory_.write_error(pa)) {
        failures.push_back(pa);
        write_failures_.push_back(pa);
        continue;
      }
      for (int b = 0; b < bytes; ++b) memory_.write(pa + b, record.op.data[bytes * e + b]);
    }
  }
  return failures;
}

void LsuModel::load_value(uint64_t serial, uint8_t out[kRegBytes], uint32_t* known) const {
  const OpRecord* load = find(serial);
  if (load == nullptr || load->op.kind != Kind::kLoad) fail("load_value of no pending load");

  // older stores still owed, in program order
  std::unordered_map<uint64_t, uint8_t> owed;
  for (const auto& record : ops_[load->ctx]) {
    if (record.serial == serial) break;
    if (record.op.kind != Kind::kStore || record.cancelled || record.retired || record.plan.first_fault >= 0)
      continue;
    const int bytes = element_bytes(record.op);
    for (int e = 0; e < element_count(record.op); ++e) {
      const Element& element = record.plan.elements[e];
      if (memory_.write_error(element.pa)) continue;
      for (int b = 0; b < bytes; ++b) owed[(element.pa + b) & kPaMask] = record.op.data[bytes * e + b];
    }
  }

  std::memset(out, 0, kRegBytes);
  const int bytes = element_bytes(load->op);
  for (int e = 0; e < element_count(load->op); ++e) {
    if ((load->plan.known_slots & element_slots(load->op, e)) == 0) continue;
    for (int b = 0; b < bytes; ++b) {
      const uint64_t pa = (load->plan.elements[e].pa + b) & kPaMask;
      auto it = owed.find(pa);
      out[bytes * e + b] = it != owed.end() ? it->second : memory_.read(pa);
    }
  }
  *known = load->plan.known_slots;
}

}  // namespace lsu
}  // namespace jv
