#pragma once
#include <cstdint>
#include <deque>
#include <unordered_map>
#include <unordered_set>
#include <vector>

namespace jv {
namespace lsu {

constexpr int kContexts = 4;
constexpr int kVaBits = 48;
constexpr int kPaBits = 40;
constexpr int kPageBits = 12;
constexpr int kVpnBits = kVaBits - kPageBits;
constexpr int kPpnBits = kPaBits - kPageBits;
constexpr uint64_t kVaMask = (uint64_t{1} << kVaBits) - 1;
constexpr uint64_t kPaMask = (uint64_t{1} << kPaBits) - 1;
constexpr uint64_t kPageBytes = uint64_t{1} << kPageBits;
constexpr int kRegBytes = 64;
constexpr int kSlots = 32;
constexpr int kBlockBytes = 32;
constexpr int kMaxBurst = 3;

enum class Kind { kLoad, kStore };
enum class Mode { kUnit, kStrided, kIndexed };
enum class Fate { kTaken, kDropped, kDiscarded, kIllegal };
enum class Fault { kNone, kUnmapped, kPermission, kMisaligned, kReadError };

struct Mapping {
  uint64_t ppn;
  bool read;
  bool write;
};

// one context's address space
class PageTable {
 public:
  void map(uint64_t vpn, uint64_t ppn, bool read, bool write);
  void unmap(uint64_t vpn);
  const Mapping* find(uint64_t vpn) const;
  void clear() { entries_.clear(); }

 private:
  std::unordered_map<uint64_t, Mapping> entries_;
};

// physical memory: written bytes over a fixed background, and the 32-byte blocks that answer
// reads or writes with an error response
class Memory {
 public:
  static uint8_t background(uint64_t pa);
  uint8_t read(uint64_t pa) const;
  void write(uint64_t pa, uint8_t value);
  void poison_read(uint64_t pa) { read_errors_.insert((pa & kPaMask) / kBlockBytes); }
  void poison_write(uint64_t pa) { write_errors_.insert((pa & kPaMask) / kBlockBytes); }
  bool read_error(uint64_t pa) const { return read_errors_.count((pa & kPaMask) / kBlockBytes) != 0; }
  bool write_error(uint64_t pa) const { return write_errors_.count((pa & kPaMask) / kBlockBytes) != 0; }
  void clear();
  const std::unordered_map<uint64_t, uint8_t>& written() const { return bytes_; }

 private:
  std::unordered_map<uint64_t, uint8_t> bytes_;
  std::unordered_set<uint64_t> read_errors_;
  std::unordered_set<uint64_t> write_errors_;
};

struct MemOp {
  Kind kind = Kind::kLoad;
  Mode mode = Mode::kUnit;
  bool word = false;          // 32-bit elements; unit stride is always 16-bit slots
  uint64_t base = 0;          // 48-bit virtual address
  int32_t stride = 0;         // signed byte count
  uint32_t index[kSlots] = {};  // byte offsets, .W uses 0..15 (vb), .H 0..31 (vb:vb+1)
  uint8_t data[kRegBytes] = {};  // register image of a store, byte k = bits 8k+7:8k
};

int element_count(const MemOp& op);
int element_bytes(const MemOp& op);
uint64_t element_address(const MemOp& op, int element);
// 16-bit slots of one element
uint32_t element_slots(const MemOp& op, int element);

struct Element {
  uint64_t va;
  uint64_t pa;                // valid when mapped
  Fault fault;
};

// one AXI transaction: INCR burst of 32-byte beats (unit stride, one per page part) or a single
// beat with byte strobes (strided and indexed)
struct Access {
  uint64_t pa;                // address of the first byte accessed
  int beats;
  int first_element;          // elements first_element .. last_element - 1 are served
  int last_element;
  uint32_t strobe[kMaxBurst];
  uint8_t data[kMaxBurst][kBlockBytes];  // store bytes, the higher element's where two share a byte
  bool optional;              // above an element whose read failed, so it may be skipped
  uint64_t block(int beat) const { return (pa & ~uint64_t{kBlockBytes - 1}) + uint64_t{kBlockBytes} * beat; }
};

struct Plan {
  std::vector<Element> elements;
  int first_fault = -1;       // lowest faulting element, or -1
  int fault_slot = -1;        // lowest faulting 16-bit slot, or -1
  uint32_t fault_slots = 0;   // slots of the lowest faulting element
  uint32_t later_slots = 0;   // slots of the elements above it, never accessed
  std::vector<Access> accesses;  // in issue order, none for elements at or above a fault known before access
  uint32_t known_slots = 0;   // slots whose load data is defined (every slot below the fault)
};

// translation, faults and accesses of one op with the current tables and error blocks
Plan plan_op(const MemOp& op, const PageTable& table, const Memory& memory);
// the writes of a clean store, translated again with the tables at its write; an access whose
// page has lost its mapping or write permission is left out and its first element's virtual
// address is added to lookup_failures
std::vector<Access> write_accesses(const MemOp& op, const Plan& plan, const PageTable& table,
                                   std::vector<uint64_t>* lookup_failures);

struct OpRecord {
  uint64_t serial;
  int ctx;
  MemOp op;
  Fate fate;
  Plan plan;
  bool retired = false;
  bool cancelled = false;     // dropped, discarded, or unretired at a trap of its context
};

// program-order state of the four contexts. A store takes effect on the memory image at its
// retire, and a load returns for every byte the youngest older store of its own context that is
// still owed, or the image. Between contexts the order is free, so no byte that two contexts
// write at once can be predicted.
class LsuModel {
 public:
  LsuModel();
  void reset();                                   // drops every op, keeps tables and memory
  PageTable& table(int ctx) { return tables_[ctx]; }
  const PageTable& table(int ctx) const { return tables_[ctx]; }
  Memory& memory() { return memory_; }
  const Memory& memory() const { return memory_; }

  // an op written to the request queue, planned with the tables in force now
  uint64_t request(int ctx, const MemOp& op, Fate fate);
  const OpRecord* find(uint64_t serial) const;
  // the oldest op of ctx that is neither retired nor cancelled
  const OpRecord* oldest(int ctx) const;
  // register image of a store, known only once the ops before it have executed
  void set_store_data(uint64_t serial, const uint8_t data[kRegBytes]);
  // retire of the oldest live op of ctx; a clean store writes the image
  void retire(int ctx);
  // trap of ctx: every op without a retire is cancelled
  void trap(int ctx);
  // register bytes a load returns, and the slots that hold data (below its fault)
  void load_value(uint64_t serial, uint8_t out[kRegBytes], uint32_t* known) const;
  // writes of a store to the image (element order, so the higher element wins), without the
  // elements whose block answers writes with an error; returns the failing addresses
  std::vector<uint64_t> apply_store(const OpRecord& record);
  // the writes and the failed write lookups of the store retired last
  const std::vector<Access>& last_writes() const { return last_writes_; }
  const std::vector<uint64_t>& last_lookup_failures() const { return last_lookup_failures_; }
  // element addresses of retired stores whose block answered the write with an error, in retire order
  const std::vector<uint64_t>& write_failures() const { return write_failures_; }

 private:
  PageTable tables_[kContexts];
  Memory memory_;
  std::deque<OpRecord> ops_[kContexts];
  uint64_t next_serial_ = 1;
  std::vector<uint64_t> write_failures_;
  std::vector<Access> last_writes_;
  std::vector<uint64_t> last_lookup_failures_;
};

}  // namespace lsu
}  // namespace jv
