#include "lsu_env.h"

#include <cstdarg>
#include <cstdio>
#include <set>

#include "jv_regs.h"

namespace jv {
namespace env {

namespace {

constexpr int kReverseWait = 200;
constexpr int kOpcLd = 6;
constexpr int kOpcSt = 7;
constexpr unsigned kOpcMemBit = 8;
constexpr unsigned kOpcIndexedBit = 4;
constexpr unsigned kOpcStoreBit = 2;
constexpr unsigned kOpcWordBit = 1;

uint64_t page_of(uint64_t pa) { return pa >> lsu::kPageBits; }

bool burst_in_page(uint64_t addr, int beats) {
  const uint64_t first = addr & ~uint64_t{lsu::kBlockBytes - 1};
  return page_of(first) == page_of(first + uint64_t{lsu::kBlockBytes} * beats - 1);
}

}  // namespace

uint8_t beat_byte(const Beat& beat, int byte) { return static_cast<uint8_t>(beat.word[byte / 4] >> (8 * (byte % 4))); }

void set_beat_byte(Beat* beat, int byte, uint8_t value) {
  uint32_t& word = beat->word[byte / 4];
  word = (word & ~(0xFFu << (8 * (byte % 4)))) | (uint32_t{value} << (8 * (byte % 4)));
}

unsigned opcode_of(const lsu::MemOp& op) {
  if (op.mode == lsu::Mode::kUnit) return op.kind == lsu::Kind::kStore ? kOpcSt : kOpcLd;
  return kOpcMemBit | (op.mode == lsu::Mode::kIndexed ? kOpcIndexedBit : 0) |
         (op.kind == lsu::Kind::kStore ? kOpcStoreBit : 0) | (op.word ? kOpcWordBit : 0);
}

// memory

AxiMemory::AxiMemory(const MemoryConfig& cfg, uint64_t seed) : cfg_(cfg), rng_(seed ^ 0x6D656D) {
  if (cfg_.fixed_latency) {
    cfg_.read_latency_min = cfg_.read_latency_max = kFixedLatency;
    cfg_.write_latency_min = cfg_.write_latency_max = kFixedLatency;
  }
}

bool AxiMemory::chance(double p) {
  return p >= 1.0 || (p > 0.0 && static_cast<double>(rng_() >> 11) * 0x1.0p-53 < p);
}

int AxiMemory::range(int lo, int hi) { return lo + static_cast<int>(rng_() % static_cast<uint64_t>(hi - lo + 1)); }

void AxiMemory::note(const char* fmt, ...) {
  char text[256];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  if (fail) fail(text);
}

void AxiMemory::reset() {
  for (int id = 0; id < kContexts; ++id) {
    reads_[id].clear();
    writes_[id].clear();
    read_beats[id] = write_beats[id] = 0;
  }
  read_active_ = nullptr;
  r_hold_ = false;
  b_hold_ = -1;
  aw_order_.clear();
  w_early_.clear();
  w_early_last_.clear();
}

void AxiMemory::restart(lsu::Memory* image) const {
  std::vector<uint64_t> addresses;
  for (const auto& entry : image->written()) addresses.push_back(entry.first);
  for (const auto& entry : phys_.written()) addresses.push_back(entry.first);
  for (uint64_t pa : addresses) image->write(pa, phys_.read(pa));
}

int AxiMemory::compare(const lsu::Memory& image, const std::function<bool(uint64_t)>& skip, int64_t* compared) {
  std::set<uint64_t> addresses;
  for (const auto& entry : image.written()) addresses.insert(entry.first);
  for (const auto& entry : phys_.written()) addresses.insert(entry.first);
  int mismatches = 0;
  for (uint64_t pa : addresses) {
    if (skip && skip(pa)) continue;
    ++*compared;
    if (image.read(pa) != phys_.read(pa) && mismatches++ < 4)
      note("memory byte %#llx is %#x, model %#x", (unsigned long long)pa, phys_.read(pa), image.read(pa));
  }
  if (mismatches > 4) note("%d memory bytes differ from the model", mismatches);
  return mismatches;
}

void AxiMemory::poison(lsu::Memory* image, uint64_t pa, bool read) {
  if (read) {
    image->poison_read(pa);
    phys_.poison_read(pa);
  } else {
    image->poison_write(pa);
    phys_.poison_write(pa);
  }
}

bool AxiMemory::idle() const {
  for (int id = 0; id < kContexts; ++id) {
    if (!reads_[id].empty() || !writes_[id].empty()) return false;
  }
  return aw_order_.empty() && w_early_.empty();
}

void AxiMemory::drive(AxiIn* in, int64_t cycle) {
  cycle_ = cycle;
  in->arready = chance(cfg_.p_arready);
  in->awready = chance(cfg_.p_awready);
  in->wready = chance(cfg_.p_wready);

  // read data: in order per ID, any order and interleaved across IDs
  if (!r_hold_) {
    const bool keep = read_active_ && read_active_->sent > 0 && !chance(cfg_.p_interleave);
    if (!keep) {
      std::vector<int> ready;
      for (int id = 0; id < kContexts; ++id) {
        if (!reads_[id].empty() && reads_[id].front()->ready_at <= cycle) ready.push_back(id);
      }
      read_active_ = ready.empty() ? nullptr : reads_[ready[rng_() % ready.size()]].front().get();
      if (read_active_ && read_active_->sent == 0 && !cfg_.fixed_latency && !chance(cfg_.p_read_start))
        read_active_ = nullptr;
    }
  }
  if (read_active_) {
    in->rvalid = true;
    in->rid = read_active_->id;
    in->rdata = read_active_->data[read_active_->sent];
    in->rresp = read_active_->resp[read_active_->sent];
    in->rlast = read_active_->sent == read_active_->beats - 1;
  }

  // write responses: in order per ID
  int b_id = b_hold_;
  if (b_id < 0) {
    std::vector<int> ready;
    for (int id = 0; id < kContexts; ++id) {
      if (!writes_[id].empty() && writes_[id].front()->ready_at <= cycle) ready.push_back(id);
    }
    if (!ready.empty()) b_id = ready[rng_() % ready.size()];
  }
  if (b_id >= 0) {
    const WriteTxn& txn = *writes_[b_id].front();
    bool error = false;
    for (int beat = 0; beat < txn.beats; ++beat) error |= phys_.write_error(txn.expect.block(beat));
    in->bvalid = true;
    in->bid = b_id;
    in->bresp = error ? (((txn.addr >> 5) & 1) ? kRespDecerr : kRespSlverr) : 0;
  }
}

void AxiMemory::check_address(const char* channel, uint64_t addr, int len, int size, int burst, int lock, int cache,
                              int prot, int id) {
  const int beats = len + 1;
  if (id >= kContexts) note("%sID %d", channel, id);
  if (beats > lsu::kMaxBurst) note("%s burst of %d beats", channel, beats);
  if (size != kAxiSize || burst != kBurstIncr || lock != 0 || cache != kCache || prot != 0)
    note("%s size %d burst %d lock %d cache %d prot %d", channel, size, burst, lock, cache, prot);
  if (addr % lsu::kBlockBytes != 0) note("%sADDR %#llx not a block address", channel, (unsigned long long)addr);
  if (!burst_in_page(addr, beats)) note("%s burst at %#llx crosses 4 KiB", channel, (unsigned long long)addr);
}

void AxiMemory::accept_read(const AxiOut& out) {
  ++reads;
  ar_cycles.push_back(cycle_);
  check_address("AR", out.araddr, out.arlen, out.arsize, out.arburst, out.arlock, out.arcache, out.arprot, out.arid);
  const int beats = out.arlen + 1;
  if (out.arid >= kContexts || beats > lsu::kMaxBurst) return;
  const uint64_t block = out.araddr & ~uint64_t{lsu::kBlockBytes - 1};
  if (on_read) on_read(out.arid, block, beats);

  auto txn = std::make_unique<ReadTxn>();
  txn->id = out.arid;
  txn->addr = out.araddr;
  txn->beats = beats;
  txn->ready_at = cycle_ + range(cfg_.read_latency_min, cfg_.read_latency_max);
  for (int beat = 0; beat < beats; ++beat) {
    const uint64_t at = block + uint64_t{lsu::kBlockBytes} * beat;
    for (int byte = 0; byte < lsu::kBlockBytes; ++byte) set_beat_byte(&txn->data[beat], byte, phys_.read(at + byte));
    txn->resp[beat] = 0;
    if (phys_.read_error(at)) {
      ++read_errors;
      txn->resp[beat] = chance(0.5) ? kRespSlverr : kRespDecerr;
      for (auto& word : txn->data[beat].word) word = static_cast<uint32_t>(rng_());
    }
  }
  reads_[out.arid].push_back(std::move(txn));
}

void AxiMemory::accept_write_address(const AxiOut& out) {
  ++writes;
  check_address("AW", out.awaddr, out.awlen, out.awsize, out.awburst, out.awlock, out.awcache, out.awprot, out.awid);
  const int beats = out.awlen + 1;
  if (out.awid >= kContexts || beats > lsu::kMaxBurst) return;
  auto txn = std::make_unique<WriteTxn>();
  txn->id = out.awid;
  txn->addr = out.awaddr;
  txn->beats = beats;
  txn->expect.pa = out.awaddr;
  txn->expect.beats = beats;
  if (on_write_address) on_write_address(*txn);
  aw_order_.push_back(std::move(txn));
  pair_writes();
}

void AxiMemory::pair_writes() {
  while (!aw_order_.empty() && !w_early_.empty()) {
    WriteTxn& txn = *aw_order_.front();
    const int beat = txn.got;
    const bool last = w_early_last_.front();
    ++write_beats[txn.id];
    if (last != (beat == txn.beats - 1)) note("ctx %d WLAST %d on beat %d of %d", txn.id, last, beat, txn.beats);
    if (beat < lsu::kMaxBurst) {
      txn.data[beat] = w_early_.front().first;
      txn.strobe[beat] = w_early_.front().second;
      if (on_write_beat) on_write_beat(txn, beat, last);
    }
    w_early_.pop_front();
    w_early_last_.pop_front();
    if (++txn.got >= txn.beats) {
      txn.ready_at = cycle_ + range(cfg_.write_latency_min, cfg_.write_latency_max);
      writes_[txn.id].push_back(std::move(aw_order_.front()));
      aw_order_.pop_front();
    }
  }
}

void AxiMemory::complete_write(const WriteTxn& txn) {
  for (int beat = 0; beat < txn.beats && beat < lsu::kMaxBurst; ++beat) {
    const uint64_t block = txn.expect.block(beat);
    if (phys_.write_error(block)) {
      ++write_errors;
      continue;
    }
    for (int byte = 0; byte < lsu::kBlockBytes; ++byte) {
      if ((txn.strobe[beat] >> byte) & 1) phys_.write(block + byte, beat_byte(txn.data[beat], byte));
    }
  }
}

void AxiMemory::observe(const AxiIn& in, const AxiOut& out, int64_t cycle) {
  cycle_ = cycle;
  r_hold_ = in.rvalid && !out.rready;
  b_hold_ = in.bvalid && !out.bready ? in.bid : -1;

  if (out.arvalid && in.arready) accept_read(out);
  if (in.rvalid && out.rready && read_active_) {
    ++read_beats[read_active_->id];
    if (++read_active_->sent == read_active_->beats) {
      reads_[read_active_->id].pop_front();
      read_active_ = nullptr;
    }
  }
  if (out.awvalid && in.awready) accept_write_address(out);
  if (out.wvalid && in.wready) {
    bool address_owed = out.awvalid;
    for (const auto& txn : aw_order_) address_owed |= txn->got < txn->beats;
    if (!address_owed) note("W beat ahead of its write address");
    w_beat_cycles.push_back(cycle);
    w_early_.emplace_back(out.wdata, out.wstrb);
    w_early_last_.push_back(out.wlast);
    pair_writes();
  }
  if (in.bvalid && out.bready) {
    auto& queue = writes_[in.bid];
    if (on_write_response) on_write_response(*queue.front(), in.bresp >= kRespSlverr);
    complete_write(*queue.front());
    queue.pop_front();
  }
}

// walker

Walker::Walker(const WalkerConfig& cfg, uint64_t seed) : cfg_(cfg), rng_(seed ^ 0x77616C6B) {}

void Walker::reset() {
  walks_.clear();
  active_ = nullptr;
}

bool Walker::in_flight(int ctx, uint64_t vpn) const {
  for (const auto& walk : walks_) {
    if (walk->ctx == ctx && walk->vpn == vpn) return true;
  }
  return false;
}

void Walker::drive(WalkIn* in, int64_t cycle) {
  in->req_ready = cfg_.p_ready >= 1.0 || static_cast<double>(rng_() >> 11) * 0x1.0p-53 < cfg_.p_ready;
  if (!active_ && cfg_.reverse && !walks_.empty()) {
    // the youngest walk is answered first; a lone walk waits for a second one or kReverseWait cycles
    Walk* youngest = walks_.front().get();
    for (auto& walk : walks_) {
      if (walk->order > youngest->order) youngest = walk.get();
    }
    if (walks_.size() >= 2) {
      for (auto& walk : walks_) walk->paired = true;
    }
    const bool lone = !youngest->paired && youngest->ready_at + kReverseWait > cycle;
    if (youngest->ready_at <= cycle && !lone) active_ = youngest;
  } else if (!active_) {
    std::vector<Walk*> ready;
    for (auto& walk : walks_) {
      if (walk->ready_at <= cycle) ready.push_back(walk.get());
    }
    if (!ready.empty()) active_ = ready[rng_() % ready.size()];
  }
  if (active_) {
    in->rsp_valid = true;
    in->rsp_ctx = active_->ctx;
    in->rsp_port = active_->port;
    in->rsp_nomap = !active_->mapped;
    in->rsp_ppn = active_->mapped ? active_->mapping.ppn : rng_() & ((uint64_t{1} << lsu::kPpnBits) - 1);
    in->rsp_read = active_->mapped && active_->mapping.read;
    in->rsp_write = active_->mapped && active_->mapping.write;
  }
}

void Walker::observe(const WalkIn& in, const WalkOut& out, int64_t cycle) {
  if (out.req_valid && in.req_ready) {
    const int ctx = out.req_ctx;
    const int port = out.req_port;
    ++requests;
    if (ctx >= kContexts || port >= kLookupPorts) {
      if (fail) fail("walk request with a bad tag");
    } else {
      ++requests_port[port];
      for (const auto& walk : walks_) {
        if (walk->ctx == ctx && walk->port == port && fail)
          fail("second walk of ctx " + std::to_string(ctx) + " port " + std::to_string(port) + " in flight");
      }
      if (on_request) on_request(ctx, port, out.req_vpn);
      auto walk = std::make_unique<Walk>();
      walk->ctx = ctx;
      walk->port = port;
      walk->vpn = out.req_vpn;
      const int span = cfg_.latency_max - cfg_.latency_min + 1;
      walk->ready_at = cycle + cfg_.latency_min + static_cast<int>(rng_() % static_cast<uint64_t>(span));
      walk->order = requests;
      const lsu::Mapping* mapping = lookup ? lookup(ctx, walk->vpn) : nullptr;
      walk->mapped = mapping != nullptr;
      if (mapping) walk->mapping = *mapping;
      walks_.push_back(std::move(walk));
    }
  }
  if (in.rsp_valid && active_) {
    for (const auto& walk : walks_) {
      if (walk->ctx == active_->ctx && walk->order < active_->order) {
        ++reversed;
        break;
      }
    }
    for (auto it = walks_.begin(); it != walks_.end(); ++it) {
      if (it->get() == active_) {
        walks_.erase(it);
        break;
      }
    }
    active_ = nullptr;
  }
}

// reporting

void Report::fail(int64_t cycle, const std::string& what) {
  constexpr int kShown = 12;
  ++errors_;
  if (shown_ < kShown) std::printf("  error at cycle %lld: %s\n", static_cast<long long>(cycle), what.c_str());
  // a failure past the shown ones still leaves a line, which no known-failure pattern expects
  if (shown_ == kShown) std::printf("  error at cycle %lld: more errors, not shown\n", static_cast<long long>(cycle));
  ++shown_;
}

std::string format(const char* fmt, va_list args) {
  char text[320];
  std::vsnprintf(text, sizeof(text), fmt, args);
  return text;
}

// shared testbench parts

bool BenchBase::drain(int64_t limit) {
  const int64_t end = cycle_ + limit;
  while (cycle_ < end && !idle()) step();
  return idle();
}

void BenchBase::note(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  const std::string text = format(fmt, args);
  va_end(args);
  fail(text);
}

void BenchBase::apb_write(uint32_t addr, uint32_t data) {
  apb_.transfer(true, addr, data, [this] { step(); });
  if (apb_.slverr) note("PSLVERR on write of %#x", addr);
}

uint32_t BenchBase::apb_read(uint32_t addr, bool* slverr) {
  const uint32_t data = apb_.transfer(false, addr, 0, [this] { step(); });
  if (slverr) *slverr = apb_.slverr;
  if (!slverr && apb_.slverr) note("PSLVERR on read of %#x", addr);
  return data;
}

void scramble_in_reset(AxiIn* axi, WalkIn* walk, uint64_t bits) {
  axi->rvalid = bits & 1;
  axi->bvalid = (bits >> 1) & 1;
  axi->arready = (bits >> 2) & 1;
  axi->awready = (bits >> 3) & 1;
  axi->wready = (bits >> 4) & 1;
  walk->req_ready = (bits >> 5) & 1;
  walk->rsp_valid = (bits >> 6) & 1;
}

// APB

uint32_t ApbDriver::transfer(bool write, uint32_t addr, uint32_t data, const std::function<void()>& step) {
  while (!idle()) step();
  start(write, addr, data);
  while (!idle()) step();
  return rdata;
}

void ApbDriver::start(bool write, uint32_t addr, uint32_t data, int strobe) {
  phase_ = 1;
  write_ = write;
  addr_ = addr;
  wdata_ = data;
  strobe_ = write ? strobe : 0;
}

void ApbDriver::setup_in_reset(ApbIn* in, uint32_t addr) {
  start(false, addr, 0);
  drive(in);
  phase_ = 2;
}

void ApbDriver::drive(ApbIn* in) const {
  if (phase_ == 0) return;
  in->psel = true;
  in->penable = phase_ == 2;
  in->pwrite = write_;
  in->paddr = addr_;
  in->pwdata = wdata_;
  in->pstrb = strobe_;
}

bool ApbDriver::observe(const ApbOut& out) {
  if (phase_ == 2 && out.pready) {
    rdata = out.prdata;
    slverr = out.pslverr;
    phase_ = 0;
    return true;
  }
  if (phase_ == 1) phase_ = 2;
  return false;
}

// store writes

void WriteCheck::clear() {
  for (int ctx = 0; ctx < kContexts; ++ctx) {
    writes_[ctx].clear();
    error_bits[ctx] = 0;
    store_ops[ctx] = 0;
    record_seen_[ctx] = false;
  }
}

void WriteCheck::expect(int ctx, const std::vector<lsu::Access>& writes, uint32_t tag,
                        const std::vector<std::vector<uint32_t>>& skip) {
  for (size_t k = 0; k < writes.size(); ++k)
    writes_[ctx].push_back({writes[k], tag, k + 1 == writes.size(), k < skip.size() ? skip[k] : std::vector<uint32_t>{}});
}

void WriteCheck::record(int ctx, uint32_t tag, uint64_t addr, bool is_virtual) {
  if (record_seen_[ctx]) return;
  record_seen_[ctx] = true;
  record_tag_[ctx] = tag & 0xFF;
  record_addr_[ctx] = addr;
  record_virtual_[ctx] = is_virtual;
}

void WriteCheck::lookup_failure(int ctx, uint32_t tag, uint64_t va) {
  error_bits[ctx] |= JV_LSU_ERROR_WRITE_LOOKUP;
  record(ctx, tag, va, true);
}

void WriteCheck::clear_errors(int ctx, uint32_t bits) {
  error_bits[ctx] &= ~bits;
  if ((error_bits[ctx] & (JV_LSU_ERROR_WRITE | JV_LSU_ERROR_WRITE_LOOKUP)) == 0) record_seen_[ctx] = false;
}

void WriteCheck::on_address(WriteTxn& txn) {
  char text[160];
  const int ctx = txn.id;
  if (writes_[ctx].empty()) {
    std::snprintf(text, sizeof(text), "ctx %d write %#llx with no retired store owed", ctx, (unsigned long long)txn.addr);
    if (fail) fail(text);
    return;
  }
  const Owed& owed = writes_[ctx].front();
  txn.expect = owed.access;
  txn.owner = owed.tag;
  txn.last_of_store = owed.last;
  for (size_t beat = 0; beat < owed.skip.size() && beat < lsu::kMaxBurst; ++beat) txn.skip[beat] = owed.skip[beat];
  writes_[ctx].pop_front();
  const uint64_t block = txn.addr & ~uint64_t{lsu::kBlockBytes - 1};
  if (block != txn.expect.block(0) || txn.beats != txn.expect.beats) {
    std::snprintf(text, sizeof(text), "ctx %d write %#llx len %d, model %#llx len %d", ctx, (unsigned long long)txn.addr,
                  txn.beats - 1, (unsigned long long)txn.expect.block(0), txn.expect.beats - 1);
    if (fail) fail(text);
  }
}

void WriteCheck::on_beat(const WriteTxn& txn, int beat) {
  char text[160];
  const uint32_t strobe = txn.strobe[beat];
  if (strobe != txn.expect.strobe[beat]) {
    std::snprintf(text, sizeof(text), "ctx %d write %#llx beat %d WSTRB %#x, model %#x", txn.id,
                  (unsigned long long)txn.addr, beat, strobe, txn.expect.strobe[beat]);
    if (fail) fail(text);
    return;
  }
  for (int byte = 0; byte < lsu::kBlockBytes; ++byte) {
    if (((strobe >> byte) & 1) == 0 || ((txn.skip[beat] >> byte) & 1) ||
        (unknown && unknown(txn.expect.block(beat) + byte)))
      continue;
    if (beat_byte(txn.data[beat], byte) != txn.expect.data[beat][byte]) {
      std::snprintf(text, sizeof(text), "ctx %d write %#llx beat %d byte %d is %#x, model %#x", txn.id,
                    (unsigned long long)txn.addr, beat, byte, beat_byte(txn.data[beat], byte),
                    txn.expect.data[beat][byte]);
      if (fail) fail(text);
      return;
    }
  }
}

void WriteCheck::on_response(const WriteTxn& txn, bool error) {
  if (error) {
    error_bits[txn.id] |= JV_LSU_ERROR_WRITE;
    record(txn.id, static_cast<uint32_t>(txn.owner), txn.addr, false);
  }
  if (txn.last_of_store) ++store_ops[txn.id];
}

void WriteCheck::check_registers(int ctx, const std::function<uint32_t(uint32_t)>& read, bool error_expected,
                                 const Counters& counters) const {
  char text[200];
  const uint32_t info = read(JV_LSU_REG_STORE_ERROR_INFO);
  const uint64_t addr = read(JV_LSU_REG_STORE_ERROR_ADDR_LO) |
                        (uint64_t{read(JV_LSU_REG_STORE_ERROR_ADDR_HI) & JV_LSU_STORE_ERROR_ADDR_HI_MASK} << 32);
  if (record_seen_[ctx]) {
    const uint32_t want = JV_LSU_STORE_ERROR_VALID | (record_virtual_[ctx] ? JV_LSU_STORE_ERROR_VIRTUAL : 0) | record_tag_[ctx];
    if (info != want || addr != record_addr_[ctx]) {
      std::snprintf(text, sizeof(text), "ctx %d STORE_ERROR %#x at %#llx, expected %#x at %#llx", ctx, info,
                    (unsigned long long)addr, want, (unsigned long long)record_addr_[ctx]);
      if (fail) fail(text);
    }
  } else if ((info & JV_LSU_STORE_ERROR_VALID) != 0 && !error_expected) {
    std::snprintf(text, sizeof(text), "ctx %d STORE_ERROR valid with no store error", ctx);
    if (fail) fail(text);
  }
  const struct {
    uint32_t offset;
    uint32_t expected;
    const char* name;
  } list[] = {{JV_LSU_REG_LOAD_OPS, counters.load_ops, "LOAD_OPS"},
              {JV_LSU_REG_STORE_OPS, store_ops[ctx], "STORE_OPS"},
              {JV_LSU_REG_READ_BEATS, counters.read_beats, "READ_BEATS"},
              {JV_LSU_REG_WRITE_BEATS, counters.write_beats, "WRITE_BEATS"},
              {JV_LSU_REG_TLB_MISSES, counters.tlb_misses, "TLB_MISSES"}};
  for (const auto& counter : list) {
    const uint32_t value = read(counter.offset);
    if (value != counter.expected) {
      std::snprintf(text, sizeof(text), "ctx %d %s %u, expected %u", ctx, counter.name, value, counter.expected);
      if (fail) fail(text);
    }
  }
}

bool compare_load(const lsu::LsuModel& model, uint64_t serial, const Beat beat[2], std::string* what,
                  const std::function<bool(uint64_t)>& unknown) {
  uint8_t expect[lsu::kRegBytes];
  uint32_t known = 0;
  model.load_value(serial, expect, &known);
  const lsu::OpRecord* load = model.find(serial);
  const int bytes = lsu::element_bytes(load->op);
  for (int slot = 0; slot < lsu::kSlots; ++slot) {
    if (((known >> slot) & 1) == 0) continue;
    for (int byte = 2 * slot; byte < 2 * slot + 2; ++byte) {
      if (unknown && unknown((load->plan.elements[byte / bytes].pa + byte % bytes) & lsu::kPaMask)) continue;
      const uint8_t got = beat_byte(beat[byte / lsu::kBlockBytes], byte % lsu::kBlockBytes);
      if (got != expect[byte]) {
        char text[96];
        std::snprintf(text, sizeof(text), "byte %d is %#x, model %#x", byte, got, expect[byte]);
        *what = text;
        return false;
      }
    }
  }
  return true;
}

}  // namespace env
}  // namespace jv
