#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vjv_lsu_store.h"
#include "verilated.h"

namespace {

constexpr int kCtx = 4;
constexpr int kHang = 4000;
constexpr int kLimit = 200000;
constexpr uint64_t kVpnBase = 0x100;
constexpr int kPages = 16;

// request fields as the specification lays them out
constexpr int kReqMode = 1, kReqSize = 3, kReqLive = 4, kReqTag = 5, kReqBase = 13, kReqStride = 61;
constexpr int kModeUnit = 0, kModeStrided = 1, kModeIndexed = 2;

uint8_t mem_init(uint64_t pa) {
  uint64_t x = pa * 0x9E3779B97F4A7C15ull;
  return uint8_t((x >> 31) ^ (x >> 13));
}

template <typename W>
void set_bits(W &w, int lsb, int n, uint64_t v) {
  for (int i = 0; i < n; ++i) {
    int b = lsb + i;
    uint32_t m = 1u << (b % 32);
    if ((v >> i) & 1)
      w[b / 32] |= m;
    else
      w[b / 32] &= ~m;
  }
}

struct Scenario {
  std::string name;
  int ops = 200;          // store ops per context
  int ctx_n = kCtx;
  int unit_pct = 40;
  int indexed_pct = 30;   // of the rest
  int fault_pct = 0;      // check with a fault bit
  int drop_pct = 0;       // dropped or discarded at the write
  int trap_pct = 0;       // an older op traps before the store sends data
  int lost_pages = 0;     // pages whose write-port lookup finds no mapping
  int error_pages = 0;    // pages that answer SLVERR
  int miss_pct = 0;       // write-port lookups that miss
  int ready_pct = 100;    // awready, wready
  int check_ready_pct = 100;
  int lat_min = 24, lat_max = 24;
  bool aligned_unit = false;
  bool measure = false;
  bool cancel_at_close = false;  // the trap cancel meets the close of a live store
};

struct Op {
  int ctx = 0;
  int index = 0;
  int tag = 0;
  int mode = 0, size = 0;  // size 1: 32-bit elements
  uint64_t base = 0;
  int64_t stride = 0;
  uint32_t idx[32] = {};
  uint8_t data[64] = {};
  bool dropped = false;
  uint32_t fault = 0;
  bool killed = false;
  bool opened = false;
  bool checked = false;
  bool data_sent = false;
  bool retired = false;
  uint64_t closed_at = ~0ull;
  // physical ranges
  int ranges = 0;
  uint64_t lo[2] = {}, hi[2] = {};
  int elems() const { return mode == kModeUnit ? 32 : (size ? 16 : 32); }
  int esize() const { return (mode != kModeUnit && size) ? 4 : 2; }
  uint64_t va(int e) const {
    const uint64_t mask = (1ull << 48) - 1;
    if (mode == kModeUnit) return (base + 2 * e) & mask;
    if (mode == kModeStrided) return (base + uint64_t(stride) * uint64_t(e)) & mask;
    return (base + idx[e]) & mask;
  }
};

class Bench {
 public:
  Bench(const Scenario &sc, uint32_t seed) : sc_(sc), rng_(seed) {
    vctx_ = std::make_unique<VerilatedContext>();
    vctx_->randReset(2);
    vctx_->randSeed(int(seed));
    vctx_->fatalOnError(false);
    top_ = std::make_unique<Vjv_lsu_store>(vctx_.get());
    // each context's pages, on unrelated and descending physical pages
    for (int c = 0; c < kCtx; ++c)
      for (int p = 0; p < kPages; ++p) ppn_[c][p] = 0x4000 + c * 0x100 + (kPages - 1 - p) * 3;
    for (int i = 0; i < sc.lost_pages; ++i) lost_.insert({pick(sc.ctx_n), pick(kPages)});
    for (int i = 0; i < sc.error_pages; ++i) {
      int c = pick(sc.ctx_n);
      error_pa_pages_.insert(ppn_[c][pick(kPages)]);
    }
    for (int c = 0; c < sc.ctx_n; ++c)
      for (int i = 0; i < sc.ops; ++i) ops_[c].push_back(make_op(c, i));
  }

  int run() {
    top_->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
    uint64_t last_progress = 0;
    while (!done()) {
      uint64_t before = progress_;
      cycle();
      if (progress_ != before) last_progress = now_;
      if (now_ - last_progress > kHang) {
        fail("no progress for %d cycles", kHang);
        dump();
        break;
      }
      if (now_ > kLimit) {
        fail("not done after %d cycles", kLimit);
        dump();
        break;
      }
    }
    for (int i = 0; i < 40; ++i) cycle();
    final_checks();
    if (vctx_->gotError()) fail("an assertion of the bound checker failed");
    return errors_;
  }

  uint64_t now_ = 0;
  uint64_t w_beats_ = 0, first_w_ = 0, last_w_ = 0;
  int stores_written_ = 0;
  int lookup_errors_ = 0, write_errors_ = 0;

 private:
  struct Aw {
    int id;
    uint64_t addr;
    int len;
    int beat = 0;
  };
  struct Beat {
    uint8_t data[32];
    uint32_t strb;
    bool last;
  };
  struct Resp {
    uint64_t due;
    int id;
    bool error;
  };

  template <typename... A>
  void fail(const char *fmt, A... a) {
    if (errors_ < 15) {
      std::printf("  [%s cycle %llu] ", sc_.name.c_str(), (unsigned long long)now_);
      std::printf(fmt, a...);
      std::printf("\n");
    }
    ++errors_;
  }

  int pick(int n) { return int(rng_() % unsigned(n)); }

  uint64_t translate(int c, uint64_t va) const {
    return (uint64_t(ppn_[c][(va >> 12) - kVpnBase]) << 12) | (va & 0xfff);
  }

  Op make_op(int c, int i) {
    Op op;
    op.ctx = c;
    op.index = i;
    op.tag = i & 0xff;
    for (auto &b : op.data) b = uint8_t(rng_());
    op.dropped = pick(100) < sc_.drop_pct;
    if (pick(100) < sc_.unit_pct) {
      op.mode = kModeUnit;
      uint64_t off = uint64_t(pick(kPages * 4096 - 64)) & ~1ull;
      if (sc_.aligned_unit) off &= ~31ull;
      // often near a page end, so the op crosses it
      if (!sc_.aligned_unit && pick(4) == 0) off = (uint64_t(pick(kPages - 1)) << 12) + 4096 - 2 * (1 + pick(31));
      op.base = (kVpnBase << 12) + off;
    } else {
      op.mode = pick(100) < sc_.indexed_pct ? kModeIndexed : kModeStrided;
      op.size = pick(2);
      int es = op.size ? 4 : 2;
      if (op.mode == kModeStrided) {
        static const int64_t strides[] = {0, 1, 2, 3, -1, -2, 8, 16, 17, -16, 32, 64, 200, -200};
        op.stride = strides[pick(14)] * es;
        op.base = ((kVpnBase + 7) << 12) + (uint64_t(pick(4096)) & ~uint64_t(es - 1));
      } else {
        op.base = ((kVpnBase + 2) << 12) + (uint64_t(pick(4096)) & ~uint64_t(es - 1));
        for (int e = 0; e < 32; ++e) op.idx[e] = uint32_t(pick(8 * 4096)) & ~uint32_t(es - 1);
        // neighbours in one block now and then
        for (int e = 1; e < 32; ++e)
          if (pick(3) == 0) op.idx[e] = (op.idx[e - 1] + es) % (8 * 4096);
      }
    }
    if (pick(100) < sc_.fault_pct) {
      int e = pick(op.elems());
      op.fault = (op.mode != kModeUnit && op.size) ? (3u << (2 * e)) : (1u << e);
    }
    // ranges: one per page part, or the hull of the elements
    if (op.mode == kModeUnit) {
      uint64_t first = op.base, last = op.base + 63;
      if ((first >> 12) != (last >> 12)) {
        uint64_t split = last & ~0xfffull;
        op.ranges = 2;
        op.lo[0] = translate(c, first);
        op.hi[0] = translate(c, split - 1);
        op.lo[1] = translate(c, split);
        op.hi[1] = translate(c, last);
      } else {
        op.ranges = 1;
        op.lo[0] = translate(c, first);
        op.hi[0] = translate(c, last);
      }
    } else {
      op.ranges = 1;
      op.lo[0] = ~0ull;
      op.hi[0] = 0;
      for (int e = 0; e < op.elems(); ++e) {
        uint64_t pa = translate(c, op.va(e));
        op.lo[0] = std::min(op.lo[0], pa);
        op.hi[0] = std::max(op.hi[0], pa + op.esize() - 1);
      }
    }
    return op;
  }

  void dump() {
    for (int c = 0; c < sc_.ctx_n; ++c)
      std::printf("    ctx %d: written %zu opened %zu checked %zu vector unit at %zu, %zu beats and %zu retires queued\n", c,
                  next_written_[c], next_open_[c], check_next_[c], vu_next_[c], beats_[c].size(), retires_[c].size());
    std::printf("    %zu writes and %zu responses owed, store_idle %x, st_room %x\n", aws_.size(), resps_.size(),
                int(top_->store_idle), int(top_->st_room));
  }

  bool done() {
    for (int c = 0; c < sc_.ctx_n; ++c) {
      if (next_written_[c] < ops_[c].size()) return false;
      if (check_next_[c] < ops_[c].size()) return false;
      if (vu_next_[c] < ops_[c].size()) return false;
      if (!beats_[c].empty() || !retires_[c].empty()) return false;
    }
    return aws_.empty() && resps_.empty() && top_->store_idle == 0xf;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++now_;
  }

  void kill_context(int c) {
    kill_ |= 1u << c;
    for (auto &op : ops_[c])
      if (!op.retired && op.index < int(next_written_[c])) op.killed = true;
  }

  void cycle() {
    // written ops: the core writes ahead of access generation
    for (int c = 0; c < sc_.ctx_n; ++c)
      if (next_written_[c] < ops_[c].size() && next_written_[c] < next_open_[c] + 6) ++next_written_[c];

    // vector unit: traps, data and retires
    kill_ = 0;
    top_->retire_valid = 0;
    top_->retire_store = 0;
    for (int c = 0; c < sc_.ctx_n; ++c) {
      if (!retires_[c].empty() && retires_[c].front() <= now_) {
        Op &op = ops_[c][retire_op_[c].front()];
        op.retired = true;
        retires_[c].pop_front();
        retire_op_[c].pop_front();
        top_->retire_valid |= 1u << c;
        top_->retire_store |= 1u << c;
        last_retire_[c] = now_;
        ++progress_;
      } else if (pick(10) == 0) {
        top_->retire_valid |= 1u << c;  // a retire of another kind of op
      }
      if (vu_next_[c] >= next_written_[c]) continue;
      Op &op = ops_[c][vu_next_[c]];
      if (!op.checked) continue;
      if (op.dropped || op.killed) {
        ++vu_next_[c];
        continue;
      }
      bool trap = op.fault || pick(100) < sc_.trap_pct;
      if (trap) {
        // every older retire pulse comes before trap_valid, and the cancel two cycles after it
        if (!retires_[c].empty() || !beats_[c].empty() || now_ < last_retire_[c] + 3) continue;
        kill_context(c);
        ++vu_next_[c];
        continue;
      }
      for (int b = 0; b < 2; ++b) beats_[c].push_back({vu_next_[c], b});
      op.data_sent = true;
      ++vu_next_[c];
    }
    top_->kill = kill_;

    // store stream: one beat held until taken
    if (!beat_valid_) {
      for (int k = 0; k < kCtx; ++k) {
        int c = (beat_rr_ + k) % kCtx;
        if (!beats_[c].empty()) {
          beat_valid_ = true;
          beat_ctx_ = c;
          beat_rr_ = c + 1;
          break;
        }
      }
    }
    top_->s_axis_store_tvalid = beat_valid_;
    if (beat_valid_) {
      auto [opi, half] = beats_[beat_ctx_].front();
      const Op &op = ops_[beat_ctx_][opi];
      top_->s_axis_store_tid = beat_ctx_;
      top_->s_axis_store_tlast = half == 1;
      for (int w = 0; w < 8; ++w) {
        uint32_t v = 0;
        for (int b = 0; b < 4; ++b) v |= uint32_t(op.data[32 * half + 4 * w + b]) << (8 * b);
        top_->s_axis_store_tdata[w] = v;
      }
    }

    // access generation: one store at a time, open, index rows, close two cycles on
    top_->st_open_valid = 0;
    top_->st_index_valid = 0;
    top_->st_close_valid = 0;
    if (ag_rows_left_ > 0 && now_ >= ag_open_at_ + 1) {
      Op &op = ops_[ag_ctx_][ag_op_];
      int row = ag_rows_total_ - ag_rows_left_;
      top_->st_index_valid = 1;
      top_->st_index_ctx = ag_ctx_;
      for (int w = 0; w < 8; ++w) top_->st_index_data[w] = op.idx[8 * row + w];
      --ag_rows_left_;
      closes_.back().at = now_ + 2;
    }
    if (!closes_.empty() && closes_.front().at == now_) {
      Close cl = closes_.front();
      closes_.pop_front();
      {
        Op &op = ops_[cl.ctx][cl.op];
        bool dead = op.dropped || op.killed || !cl.live;
        top_->st_close_valid = 1;
        top_->st_close_ctx = cl.ctx;
        top_->st_close_fault = dead ? 0 : op.fault;
        top_->st_close_two = !dead && op.ranges == 2;
        top_->st_close_lo0 = op.lo[0];
        top_->st_close_hi0 = op.hi[0];
        top_->st_close_lo1 = op.lo[1];
        top_->st_close_hi1 = op.hi[1];
        op.closed_at = now_;
        if (dead || op.fault) op.ranges = 0;
      }
    }
    if (ag_rows_left_ == 0) {
      bool opened = false;
      for (int k = 0; k < sc_.ctx_n && !opened; ++k) {
        int c = (ag_rr_ + k) % sc_.ctx_n;
        if (next_open_[c] >= next_written_[c]) continue;
        Op &op = ops_[c][next_open_[c]];
        bool live = !op.dropped && !op.killed;
        bool index_rows = live && op.mode == kModeIndexed;
        bool room = index_rows ? ((top_->st_room_index >> c) & 1) : ((top_->st_room >> c) & 1);
        if (!room) continue;
        top_->st_open_valid = 1;
        top_->st_open_ctx = c;
        VlWide<3> req{};
        set_bits(req, 0, 1, 1);
        set_bits(req, kReqMode, 2, op.mode);
        set_bits(req, kReqSize, 1, op.size);
        set_bits(req, kReqLive, 1, live);
        set_bits(req, kReqTag, 8, op.tag);
        set_bits(req, kReqBase, 48, op.base);
        set_bits(req, kReqStride, 32, uint64_t(op.stride) & 0xffffffffull);
        for (int w = 0; w < 3; ++w) top_->st_open_req[w] = req[w];
        op.opened = true;
        opened = true;
        ag_ctx_ = c;
        ag_op_ = next_open_[c]++;
        ag_open_at_ = now_;
        ag_rows_total_ = ag_rows_left_ = index_rows ? (op.size ? 2 : 4) : 0;
        uint64_t at = now_ + 2;
        if (!closes_.empty()) at = std::max(at, closes_.back().at + 1);
        closes_.push_back({c, ag_op_, live && !((kill_ >> c) & 1), at});
        ag_rr_ = c + 1;
      }
    }

    // the cancel in the cycle a live store closes, so its range must never be used
    if (sc_.cancel_at_close && top_->st_close_valid && pick(3) == 0) {
      int c = top_->st_close_ctx;
      if (!((kill_ >> c) & 1) && retires_[c].empty() && beats_[c].empty() && now_ >= last_retire_[c] + 3) {
        kill_context(c);
        top_->kill = kill_;
        ++cancels_at_close_;
      }
    }

    // hazard probe: a live store that has not retired must be found
    probe_op_ = nullptr;
    top_->hazard_valid = pick(2);
    int pc = pick(sc_.ctx_n);
    top_->hazard_ctx = pc;
    probe_expect_ = 0;
    uint64_t probe = 0x7f0000000ull + uint64_t(pick(1000)) * 32;
    for (int tries = 0; tries < 4; ++tries) {
      if (ops_[pc].empty()) break;
      Op &op = ops_[pc][pick(int(next_open_[pc]) + 1) % ops_[pc].size()];
      if (op.ranges && op.closed_at < now_ && !op.killed && !op.dropped && !op.retired) {
        int r = pick(op.ranges);
        probe = op.lo[r] + uint64_t(pick(int(op.hi[r] - op.lo[r] + 1)));
        probe_expect_ = 1;
        probe_op_ = &op;
        break;
      }
    }
    top_->hazard_lo = probe & ~31ull;
    top_->hazard_hi = (probe & ~31ull) + 31;

    // write-port lookups answered a cycle later
    top_->tlb_w_done = lookup_valid_;
    top_->tlb_w_hit = 0;
    top_->tlb_w_map = 0;
    top_->tlb_w_write = 0;
    top_->tlb_w_read = 0;
    top_->tlb_w_ppn = 0;
    top_->tlb_w_walk_done = 0;
    for (int c = 0; c < kCtx; ++c) {
      if (walk_due_[c] && walk_due_[c] <= now_) {
        walk_due_[c] = 0;
        force_hit_[c] = true;
        top_->tlb_w_walk_done |= 1u << c;
      }
    }
    if (lookup_valid_) {
      int c = lookup_ctx_;
      uint64_t vpn = lookup_vpn_;
      bool hit = true;
      if (walk_due_[c]) {
        hit = false;
      } else if (!force_hit_[c] && pick(100) < sc_.miss_pct) {
        hit = false;
        walk_due_[c] = now_ + 2 + pick(12);
      } else {
        force_hit_[c] = false;
      }
      top_->tlb_w_hit = hit;
      if (hit) {
        bool mapped = vpn >= kVpnBase && vpn < kVpnBase + kPages;
        bool lost = mapped && lost_.count({c, int(vpn - kVpnBase)});
        if (!mapped) fail("write-port lookup of unmapped vpn %llx", (unsigned long long)vpn);
        int kind = pick(2);
        top_->tlb_w_map = mapped && !(lost && kind == 0);
        top_->tlb_w_write = mapped && !lost;
        top_->tlb_w_read = 1;
        top_->tlb_w_ppn = mapped ? ppn_[c][vpn - kVpnBase] : 0;
      }
    }

    // memory: ready signals and the next response
    top_->m_axi_awready = pick(100) < sc_.ready_pct;
    top_->m_axi_wready = pick(100) < sc_.ready_pct;
    top_->m_axis_check_tready = pick(100) < sc_.check_ready_pct;
    top_->m_axi_bvalid = 0;
    int resp_at = -1;
    for (size_t i = 0; i < resps_.size(); ++i) {
      if (resps_[i].due <= now_) {
        bool older = false;
        for (size_t j = 0; j < i; ++j) older |= resps_[j].id == resps_[i].id;
        if (!older) {
          resp_at = int(i);
          break;
        }
      }
    }
    if (resp_at >= 0) {
      top_->m_axi_bvalid = 1;
      top_->m_axi_bid = resps_[resp_at].id;
      top_->m_axi_bresp = resps_[resp_at].error ? 2 : 0;
    }

    top_->eval();
    observe(resp_at);
    tick();
    if (vctx_->gotError() && !assert_seen_) {
      assert_seen_ = true;
      fail("first checker assertion in the cycle before this one");
    }
  }

  void observe(int resp_at) {
    // hazard
    if (top_->hazard_valid && probe_expect_ && !top_->hazard_wait)
      fail("ctx %d: no hazard on the range of pending store %d", int(top_->hazard_ctx),
           probe_op_ ? probe_op_->index : -1);
    if (top_->hazard_valid && !probe_expect_ && top_->hazard_wait)
      fail("ctx %d: hazard on a block no store writes", int(top_->hazard_ctx));

    // checks
    if (top_->m_axis_check_tvalid && top_->m_axis_check_tready) {
      int c = top_->m_axis_check_tid;
      if (check_next_[c] >= next_open_[c]) {
        fail("ctx %d: check with no store closed", c);
      } else {
        Op &op = ops_[c][check_next_[c]++];
        if (op.closed_at >= now_) fail("ctx %d: check of store %d before its close", c, op.index);
        uint32_t want = op.dropped ? 0 : op.fault;
        if (!op.killed && top_->m_axis_check_tdata != want)
          fail("ctx %d store %d: check %08x, expected %08x", c, op.index, top_->m_axis_check_tdata, want);
        op.checked = true;
        ++progress_;
      }
    }

    // store beats
    if (beat_valid_ && top_->s_axis_store_tready) {
      beats_[beat_ctx_].pop_front();
      beat_valid_ = false;
      ++progress_;
    }
    if (top_->err_store_proto) fail("store protocol error %x", int(top_->err_store_proto));

    // retire scheduling: a store retires a few cycles after its data
    for (int c = 0; c < kCtx; ++c) {
      while (sched_next_[c] < vu_next_[c] && (beats_[c].empty() || beats_[c].front().first > sched_next_[c])) {
        Op &op = ops_[c][sched_next_[c]];
        if (op.data_sent) {
          uint64_t at = now_ + 1 + pick(4);
          if (!retires_[c].empty()) at = std::max(at, retires_[c].back() + 1);
          retires_[c].push_back(at);
          retire_op_[c].push_back(sched_next_[c]);
        }
        ++sched_next_[c];
      }
    }

    // lookups
    lookup_valid_ = top_->tlb_w_valid;
    lookup_ctx_ = top_->tlb_w_ctx;
    lookup_vpn_ = top_->tlb_w_vpn;

    // errors
    if (top_->err_lookup_valid) {
      ++lookup_errors_;
      int c = top_->err_lookup_ctx;
      uint64_t va = top_->err_lookup_addr;
      int page = int((va >> 12) - kVpnBase);
      if (!lost_.count({c, page})) fail("ctx %d: lookup error at %llx, a page that is mapped", c, (unsigned long long)va);
      lookup_reports_.insert({c, int(top_->err_lookup_tag), page});
    }
    if (top_->err_write_valid) {
      ++write_errors_;
      int c = top_->err_write_ctx;
      uint64_t pa = top_->err_write_addr;
      if (!error_pa_pages_.count(pa >> 12)) fail("ctx %d: write error at %llx, a page that answers OKAY", c, (unsigned long long)pa);
      write_reports_.insert({c, int(top_->err_write_tag), int(pa >> 12)});
    }

    // write address
    if (top_->m_axi_awvalid && top_->m_axi_awready) {
      Aw aw{int(top_->m_axi_awid), uint64_t(top_->m_axi_awaddr), int(top_->m_axi_awlen)};
      if (aw.addr & 31) fail("awaddr %llx not a block", (unsigned long long)aw.addr);
      if (aw.len > 2) fail("awlen %d", aw.len);
      if (((aw.addr & 0xfff) + 32 * (aw.len + 1)) > 4096) fail("write crosses a page at %llx", (unsigned long long)aw.addr);
      if (top_->m_axi_awsize != 5 || top_->m_axi_awburst != 1) fail("awsize or awburst");
      aws_.push_back(aw);
      ++progress_;
    }
    if (top_->m_axi_wvalid) {
      bool owed = false;
      for (auto &aw : aws_) owed |= aw.beat <= aw.len;
      if (!owed && !top_->m_axi_awvalid) fail("W valid before its address");
    }
    if (top_->m_axi_wvalid && top_->m_axi_wready) {
      Beat b;
      for (int i = 0; i < 32; ++i) b.data[i] = uint8_t(top_->m_axi_wdata[i / 4] >> (8 * (i % 4)));
      b.strb = top_->m_axi_wstrb;
      b.last = top_->m_axi_wlast;
      wbeats_.push_back(b);
      ++w_beats_;
      if (!first_w_) first_w_ = now_;
      last_w_ = now_;
      ++progress_;
    }
    while (!wbeats_.empty()) {
      Aw *aw = nullptr;
      for (auto &a : aws_)
        if (a.beat <= a.len) {
          aw = &a;
          break;
        }
      if (!aw) break;
      Beat &b = wbeats_.front();
      uint64_t block = aw->addr + 32 * aw->beat;
      if (b.last != (aw->beat == aw->len)) fail("wlast on beat %d of %d", aw->beat, aw->len + 1);
      bool error = error_pa_pages_.count(block >> 12);
      if (!error)
        for (int i = 0; i < 32; ++i)
          if ((b.strb >> i) & 1) mem_[block + i] = b.data[i];
      ++aw->beat;
      wbeats_.pop_front();
      if (aw->beat > aw->len) {
        uint64_t due = now_ + sc_.lat_min + pick(sc_.lat_max - sc_.lat_min + 1);
        resps_.push_back({due, aw->id, error});
      }
    }
    while (!aws_.empty() && aws_.front().beat > aws_.front().len) aws_.pop_front();

    // write responses
    if (resp_at >= 0) {
      if (!top_->m_axi_bready) fail("bready low");
      resps_.erase(resps_.begin() + resp_at);
      ++progress_;
    }
  }

  // the stores that cover a byte, for a failure report
  void explain(uint64_t pa) {
    for (int c = 0; c < sc_.ctx_n; ++c)
      for (const Op &op : ops_[c])
        for (int e = 0; e < op.elems(); ++e)
          for (int b = 0; b < op.esize(); ++b)
            if (translate(c, op.va(e) + b) == pa)
              std::printf("    ctx %d store %d mode %d size %d element %d: byte %02x%s%s%s%s%s\n", c, op.index,
                          op.mode, op.size, e,
                          op.data[(op.mode == kModeUnit) ? 2 * e + b : op.esize() * e + b],
                          op.retired ? " retired" : "", op.killed ? " killed" : "", op.dropped ? " dropped" : "",
                          op.fault ? " fault" : "", op.data_sent ? " data" : "");
  }

  void final_checks() {
    if (top_->store_idle != 0xf) fail("store_idle %x at the end", int(top_->store_idle));
    if (top_->st_room != 0xf || top_->st_room_index != 0xf)
      fail("rows or entries not returned: st_room %x st_room_index %x", int(top_->st_room), int(top_->st_room_index));

    // the model's memory: retired stores in program order, elements ascending
    std::map<uint64_t, uint8_t> want;
    for (int c = 0; c < sc_.ctx_n; ++c) {
      for (const Op &op : ops_[c]) {
        if (op.retired && (op.dropped || op.killed || op.fault))
          fail("ctx %d store %d retired though dead or faulting", c, op.index);
        if (!op.retired) continue;
        ++stores_written_;
        std::set<int> lost_hit, error_hit;
        for (int e = 0; e < op.elems(); ++e) {
          for (int b = 0; b < op.esize(); ++b) {
            uint64_t va = op.va(e) + b;
            int page = int((va >> 12) - kVpnBase);
            if (lost_.count({c, page})) {
              lost_hit.insert(page);
              continue;
            }
            uint64_t pa = translate(c, va);
            if (error_pa_pages_.count(pa >> 12)) {
              error_hit.insert(int(pa >> 12));
              continue;
            }
            int byte = (op.mode == kModeUnit) ? 2 * e + b : op.esize() * e + b;
            want[pa] = op.data[byte];
          }
        }
        for (int page : lost_hit)
          if (!lookup_reports_.count({c, op.tag, page}))
            fail("ctx %d store %d: no lookup error for lost page %d", c, op.index, page);
        for (int pp : error_hit)
          if (!write_reports_.count({c, op.tag, pp}))
            fail("ctx %d store %d: no write error for page %x", c, op.index, pp);
      }
    }
    int bad = 0;
    for (auto &[pa, v] : want) {
      auto it = mem_.find(pa);
      uint8_t got = it == mem_.end() ? mem_init(pa) : it->second;
      if (got != v && bad++ < 5) {
        fail("memory %llx: %02x, expected %02x", (unsigned long long)pa, got, v);
        if (bad == 1) explain(pa);
      }
    }
    for (auto &[pa, v] : mem_)
      if (!want.count(pa) && bad++ < 10) fail("memory %llx written by no retired store", (unsigned long long)pa);
  }

  const Scenario &sc_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> vctx_;
  std::unique_ptr<Vjv_lsu_store> top_;
  int errors_ = 0;
  uint64_t progress_ = 0;
  bool assert_seen_ = false;

  std::vector<Op> ops_[kCtx];
  int ppn_[kCtx][kPages];
  std::set<std::pair<int, int>> lost_;
  std::set<uint64_t> error_pa_pages_;
  size_t next_written_[kCtx] = {}, next_open_[kCtx] = {}, check_next_[kCtx] = {}, vu_next_[kCtx] = {};
  size_t sched_next_[kCtx] = {};
  std::deque<std::pair<size_t, int>> beats_[kCtx];
  std::deque<uint64_t> retires_[kCtx];
  std::deque<size_t> retire_op_[kCtx];
  bool beat_valid_ = false;
  int beat_ctx_ = 0, beat_rr_ = 0;
  unsigned kill_ = 0;
  uint64_t last_retire_[kCtx] = {};

 public:
  int cancels_at_close_ = 0;

 private:

  struct Close {
    int ctx;
    size_t op;
    bool live;
    uint64_t at;
  };
  std::deque<Close> closes_;
  int ag_ctx_ = 0, ag_rr_ = 0, ag_rows_left_ = 0, ag_rows_total_ = 0;
  size_t ag_op_ = 0;
  uint64_t ag_open_at_ = 0;

  int probe_expect_ = 0;
  Op *probe_op_ = nullptr;

  bool lookup_valid_ = false;
  int lookup_ctx_ = 0;
  uint64_t lookup_vpn_ = 0;
  uint64_t walk_due_[kCtx] = {};
  bool force_hit_[kCtx] = {};

  std::deque<Aw> aws_;
  std::deque<Beat> wbeats_;
  std::deque<Resp> resps_;
  std::map<uint64_t, uint8_t> mem_;
  std::set<std::tuple<int, int, int>> lookup_reports_, write_reports_;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<Scenario> list;
  Scenario s;
  s.name = "unit_stride_stream";
  s.ctx_n = 1;
  s.ops = 1000;
  s.unit_pct = 100;
  s.aligned_unit = true;
  s.measure = true;
  list.push_back(s);

  s = Scenario();
  s.name = "mixed_four_contexts";
  list.push_back(s);

  s = Scenario();
  s.name = "faults_drops_traps";
  s.fault_pct = 15;
  s.drop_pct = 10;
  s.trap_pct = 5;
  list.push_back(s);

  s = Scenario();
  s.name = "cancel_at_close";
  s.drop_pct = 5;
  s.cancel_at_close = true;
  list.push_back(s);

  s = Scenario();
  s.name = "write_errors_and_misses";
  s.lost_pages = 3;
  s.error_pages = 3;
  s.miss_pct = 20;
  list.push_back(s);

  s = Scenario();
  s.name = "backpressure";
  s.fault_pct = 5;
  s.drop_pct = 5;
  s.trap_pct = 3;
  s.miss_pct = 10;
  s.ready_pct = 40;
  s.check_ready_pct = 60;
  s.lat_min = 1;
  s.lat_max = 60;
  list.push_back(s);

  int passed = 0, failed = 0;
  uint32_t seed = 21;
  const char *only = std::getenv("LSU_STORE_TEST");
  for (const Scenario &sc : list) {
    uint32_t this_seed = seed++;
    if (only && sc.name != only) continue;
    Bench bench(sc, this_seed);
    int errors = bench.run();
    std::printf("%s %s: %d stores written, %llu W beats in %llu cycles, %d lookup and %d write errors",
                errors ? "FAIL" : "PASS", sc.name.c_str(), bench.stores_written_,
                (unsigned long long)bench.w_beats_, (unsigned long long)bench.now_, bench.lookup_errors_,
                bench.write_errors_);
    if (sc.cancel_at_close) std::printf(", %d cancels in a close cycle", bench.cancels_at_close_);
    if (sc.measure && bench.last_w_ > bench.first_w_)
      std::printf(", %.3f W beats per cycle from the first to the last",
                  double(bench.w_beats_) / double(bench.last_w_ - bench.first_w_ + 1));
    std::printf("\n");
    (errors ? failed : passed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
