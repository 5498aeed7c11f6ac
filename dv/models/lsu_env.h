#pragma once
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "jv_lsu_model.h"

// memory-side models shared by the load-store unit testbench and the cluster testbench: the AXI4
// memory, the page-table walker and the port adapters of both tops
namespace jv {
namespace env {

constexpr int kContexts = lsu::kContexts;
constexpr int kBeatWords = 8;
constexpr int kLookupPorts = 2;
constexpr int kFixedLatency = 24;
constexpr int kAxiSize = 5;
constexpr int kBurstIncr = 1;
constexpr int kCache = 3;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

struct Beat {
  uint32_t word[kBeatWords];
};

uint8_t beat_byte(const Beat& beat, int byte);
void set_beat_byte(Beat* beat, int byte, uint8_t value);
unsigned opcode_of(const lsu::MemOp& op);

struct AxiIn {
  bool arready = false;
  bool rvalid = false;
  Beat rdata{};
  int rid = 0;
  int rresp = 0;
  bool rlast = false;
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  int bid = 0;
  int bresp = 0;
};

struct AxiOut {
  bool arvalid = false;
  uint64_t araddr = 0;
  int arlen = 0;
  int arsize = 0;
  int arburst = 0;
  int arid = 0;
  int arlock = 0;
  int arcache = 0;
  int arprot = 0;
  bool rready = false;
  bool awvalid = false;
  uint64_t awaddr = 0;
  int awlen = 0;
  int awsize = 0;
  int awburst = 0;
  int awid = 0;
  int awlock = 0;
  int awcache = 0;
  int awprot = 0;
  bool wvalid = false;
  Beat wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

struct WalkIn {
  bool req_ready = false;
  bool rsp_valid = false;
  int rsp_ctx = 0;
  int rsp_port = 0;
  uint64_t rsp_ppn = 0;
  bool rsp_read = false;
  bool rsp_write = false;
  bool rsp_nomap = false;
};

struct WalkOut {
  bool req_valid = false;
  int req_ctx = 0;
  int req_port = 0;
  uint64_t req_vpn = 0;
};

struct ApbIn {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  int pstrb = 0;
};

struct ApbOut {
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

using Fail = std::function<void(const std::string&)>;

struct MemoryConfig {
  bool fixed_latency = false;  // read and write latency kFixedLatency, the target runs
  int read_latency_min = 2;
  int read_latency_max = 40;
  int write_latency_min = 2;
  int write_latency_max = 40;
  double p_arready = 0.8;
  double p_awready = 0.8;
  double p_wready = 0.8;
  double p_interleave = 0.3;
  double p_read_start = 0.9;   // chance that a read whose latency is over starts its data this cycle
};

// a write as the memory sees it; the testbench fills expect, owner and last_of_store at its address
struct WriteTxn {
  int id = 0;
  uint64_t addr = 0;
  int beats = 0;
  int got = 0;
  int64_t ready_at = 0;
  lsu::Access expect{};
  uint64_t owner = 0;          // serial of the store, 0 if none
  bool last_of_store = false;
  Beat data[lsu::kMaxBurst]{};
  uint32_t strobe[lsu::kMaxBurst] = {};
  uint32_t skip[lsu::kMaxBurst] = {};  // bytes of the expected data that the model does not know
};

// AXI4 subordinate: accepts addresses with random ready, answers in order per ID and in any order
// and interleaved across IDs, returns memory as it was at the read address handshake, writes at
// the write response, and answers the blocks poisoned in phys() with SLVERR or DECERR
class AxiMemory {
 public:
  AxiMemory(const MemoryConfig& cfg, uint64_t seed);
  MemoryConfig& cfg() { return cfg_; }
  lsu::Memory& phys() { return phys_; }
  const lsu::Memory& phys() const { return phys_; }

  // checks by the testbench: on_read at every read address handshake, after the protocol checks;
  // on_write_address fills the transaction's expectation; on_write_beat after each W beat is paired
  std::function<void(int id, uint64_t block, int beats)> on_read;
  std::function<void(WriteTxn& txn)> on_write_address;
  std::function<void(const WriteTxn& txn, int beat, bool last)> on_write_beat;
  std::function<void(const WriteTxn& txn, bool error)> on_write_response;
  Fail fail;

  void reset();                  // every transaction is lost with the memory's reset
  // the model's image restarts from memory after a reset, because writes in flight are lost
  void restart(lsu::Memory* image) const;
  // every byte either side has written against the model's image; returns the differing bytes
  int compare(const lsu::Memory& image, const std::function<bool(uint64_t)>& skip, int64_t* compared);
  void poison(lsu::Memory* image, uint64_t pa, bool read);
  void drive(AxiIn* in, int64_t cycle);
  void observe(const AxiIn& in, const AxiOut& out, int64_t cycle);
  bool idle() const;

  uint32_t read_beats[kContexts] = {};
  uint32_t write_beats[kContexts] = {};
  int64_t reads = 0;
  int64_t writes = 0;
  int64_t read_errors = 0;
  int64_t write_errors = 0;
  std::vector<int64_t> ar_cycles;
  std::vector<int64_t> w_beat_cycles;

 private:
  struct ReadTxn {
    int id;
    uint64_t addr;
    int beats;
    int sent = 0;
    int64_t ready_at;
    Beat data[lsu::kMaxBurst];
    int resp[lsu::kMaxBurst];
  };

  MemoryConfig cfg_;
  std::mt19937_64 rng_;
  lsu::Memory phys_;
  std::deque<std::unique_ptr<ReadTxn>> reads_[kContexts];
  ReadTxn* read_active_ = nullptr;
  bool r_hold_ = false;
  int b_hold_ = -1;
  std::deque<std::unique_ptr<WriteTxn>> aw_order_;
  std::deque<std::pair<Beat, uint32_t>> w_early_;
  std::deque<bool> w_early_last_;
  std::deque<std::unique_ptr<WriteTxn>> writes_[kContexts];
  int64_t cycle_ = 0;

  bool chance(double p);
  int range(int lo, int hi);
  void note(const char* fmt, ...);
  void check_address(const char* channel, uint64_t addr, int len, int size, int burst, int lock, int cache, int prot,
                     int id);
  void accept_read(const AxiOut& out);
  void accept_write_address(const AxiOut& out);
  void pair_writes();
  void complete_write(const WriteTxn& txn);
};

struct WalkerConfig {
  int latency_min = 2;
  int latency_max = 30;
  double p_ready = 0.8;
  bool reverse = false;        // answer the youngest outstanding walk first
};

// page-table walker: answers each request once after a random latency, in any order, from the
// context's table as it was at the request
class Walker {
 public:
  Walker(const WalkerConfig& cfg, uint64_t seed);
  WalkerConfig& cfg() { return cfg_; }

  std::function<const lsu::Mapping*(int ctx, uint64_t vpn)> lookup;
  std::function<void(int ctx, int port, uint64_t vpn)> on_request;
  Fail fail;

  void reset();
  void drive(WalkIn* in, int64_t cycle);
  void observe(const WalkIn& in, const WalkOut& out, int64_t cycle);
  bool idle() const { return walks_.empty(); }
  bool in_flight(int ctx, uint64_t vpn) const;

  int64_t requests = 0;
  int64_t requests_port[kLookupPorts] = {};
  int64_t reversed = 0;        // answers given while an older walk of the same context was outstanding

 private:
  struct Walk {
    int ctx;
    int port;
    uint64_t vpn;
    int64_t ready_at;
    int64_t order;
    bool mapped;
    lsu::Mapping mapping;
    bool paired = false;
  };
  WalkerConfig cfg_;
  std::mt19937_64 rng_;
  std::vector<std::unique_ptr<Walk>> walks_;
  Walk* active_ = nullptr;
};

// failures of a test, the first few printed
class Report {
 public:
  void fail(int64_t cycle, const std::string& what);
  int errors() const { return errors_; }

 private:
  int errors_ = 0;
  int shown_ = 0;
};
std::string format(const char* fmt, va_list args);

// APB4 requester: one transfer at a time, PSTRB zero on reads
class ApbDriver {
 public:
  void start(bool write, uint32_t addr, uint32_t data, int strobe = 0xF);
  // a whole transfer, stepping the testbench until it completes; returns read data
  uint32_t transfer(bool write, uint32_t addr, uint32_t data, const std::function<void()>& step);
  // the setup phase driven in the last reset cycle, so that the access phase is the first cycle after it
  void setup_in_reset(ApbIn* in, uint32_t addr);
  void drive(ApbIn* in) const;
  bool observe(const ApbOut& out);  // true in the cycle the transfer completes
  bool idle() const { return phase_ == 0; }
  void clear() { phase_ = 0; }
  bool write() const { return write_; }
  uint32_t addr() const { return addr_; }
  uint32_t rdata = 0;
  bool slverr = false;

 private:
  int phase_ = 0;
  bool write_ = false;
  uint32_t addr_ = 0;
  uint32_t wdata_ = 0;
  int strobe_ = 0;
};

// the writes that retired stores owe, per AXI ID in program order, checked as the memory sees them,
// and the store-error registers they lead to
class WriteCheck {
 public:
  Fail fail;
  std::function<bool(uint64_t pa)> unknown;  // bytes whose value the model cannot give

  // skip, where given, holds per access and beat the bytes whose data the model does not know
  void expect(int ctx, const std::vector<lsu::Access>& writes, uint32_t tag,
              const std::vector<std::vector<uint32_t>>& skip = {});
  void lookup_failure(int ctx, uint32_t tag, uint64_t va);
  void on_address(WriteTxn& txn);
  void on_beat(const WriteTxn& txn, int beat);
  void on_response(const WriteTxn& txn, bool error);
  void clear_errors(int ctx, uint32_t bits);
  void clear();
  bool owed(int ctx) const { return !writes_[ctx].empty(); }
  size_t owed_count(int ctx) const { return writes_[ctx].size(); }

  uint32_t error_bits[kContexts] = {};  // write error and write lookup
  uint32_t store_ops[kContexts] = {};

  // STORE_ERROR registers and the counters against the expectations; read takes a context register offset
  struct Counters {
    uint32_t load_ops;
    uint32_t read_beats;
    uint32_t write_beats;
    uint32_t tlb_misses;
  };
  void check_registers(int ctx, const std::function<uint32_t(uint32_t)>& read, bool error_expected,
                       const Counters& counters) const;

 private:
  struct Owed {
    lsu::Access access;
    uint32_t tag;
    bool last;
    std::vector<uint32_t> skip;
  };
  std::deque<Owed> writes_[kContexts];
  bool record_seen_[kContexts] = {};
  uint32_t record_tag_[kContexts] = {};
  uint64_t record_addr_[kContexts] = {};
  bool record_virtual_[kContexts] = {};
  void record(int ctx, uint32_t tag, uint64_t addr, bool is_virtual);
};

// what the load-store testbenches share: time, failures, APB transfers and the drain
class BenchBase {
 public:
  virtual ~BenchBase() = default;
  virtual void step() = 0;
  virtual bool idle() const = 0;
  bool drain(int64_t limit);
  void fail(const std::string& what) { report_.fail(cycle_, what); }
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void apb_write(uint32_t addr, uint32_t data);
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  bool apb_idle() const { return apb_.idle(); }
  int64_t cycle() const { return cycle_; }

 protected:
  int64_t cycle_ = 0;
  Report report_;
  ApbDriver apb_;
};

// inputs of the memory and the walker toggled at random during reset, where nothing may be taken
void scramble_in_reset(AxiIn* axi, WalkIn* walk, uint64_t bits);

// the bytes of a load against the model, for the slots that hold data
// unknown, where given, names the physical bytes whose value the model does not know; they are not compared
bool compare_load(const lsu::LsuModel& model, uint64_t serial, const Beat beat[2], std::string* what,
                  const std::function<bool(uint64_t)>& unknown = nullptr);

}  // namespace env
}  // namespace jv
