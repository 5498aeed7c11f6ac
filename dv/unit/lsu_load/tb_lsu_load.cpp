#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjv_lsu_load.h"
#include "verilated.h"

namespace {

constexpr int kCtx = 4;
constexpr int kBlock = 32;
constexpr int kSlots = 32;
constexpr int kHang = 3000;

// memory contents are a fixed function of the address
uint8_t mem_byte(uint64_t pa) {
  uint64_t x = pa * 0x9E3779B97F4A7C15ull;
  return uint8_t((x >> 29) ^ (x >> 47));
}

struct Access {
  bool read = false;
  uint64_t addr = 0;  // first block
  int len = 0;        // beats minus one
  bool unit = false;
  int block = 0, shift = 0, size = 0, count = 0;
  int elem[4] = {}, offset[4] = {};
  bool error = false;  // every beat of the read fails
  bool close = false;
  uint32_t close_fault = 0;
  bool dead = false;
};

struct Op {
  std::vector<Access> access;
  uint8_t data[64] = {};
  uint32_t mask = 0;  // expected fault slots
  bool dead = false;
};

struct Scenario {
  std::string name;
  int ops = 300;
  int unit_pct = 50;
  int fault_pct = 0;
  int error_pct = 0;
  int dead_pct = 0;
  int ready_pct = 100;
  int arready_pct = 100;
  int lat_min = 24, lat_max = 24;
  int ctx_n = kCtx;
  bool budget = false;  // check the last-read-beat to first-load-beat budget
  bool flood = false;   // every op of context 0 is dead
  bool fault_first = false;  // live ops fault at element 0, so they need no read
};

// Order of the load stream across contexts: a beat of a dead op is sent only
// when no other context has a live beat that the budget says is complete, or
// after fifteen live beats in a row; and a dead beat that the budget says is
// complete goes within sixteen cycles. Checked only with the stream always ready.
constexpr int kDeadFloor = 16;

class Bench {
 public:
  Bench(const Scenario &sc, uint32_t seed) : sc_(sc), rng_(seed) {
    vctx_ = std::make_unique<VerilatedContext>();
    vctx_->randReset(2);
    vctx_->randSeed(int(seed));
    vctx_->fatalOnError(false);
    top_ = std::make_unique<Vjv_lsu_load>(vctx_.get());
    for (int c = 0; c < sc.ctx_n; ++c)
      for (int i = 0; i < sc.ops; ++i) ops_[c].push_back(make_op(sc.flood && c == 0));
  }

  int run() {
    top_->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
    uint64_t last_progress = 0;
    while (!done()) {
      size_t before = beats_;
      cycle();
      if (beats_ != before) last_progress = now_;
      if (now_ - last_progress > kHang) {
        fail("no beat for %d cycles", kHang);
        break;
      }
    }
    if (vctx_->gotError()) fail("an assertion of the bound checker failed");
    return errors_;
  }

  size_t beats_ = 0;
  size_t dead_beats_ = 0;
  int max_live_run_ = 0;
  size_t floor_beats_ = 0;
  uint64_t now_ = 0;

 private:
  struct Pending {
    uint64_t when;
    int ctx;
    Access a;
    size_t op;
  };
  struct Read {
    int ctx;
    uint64_t addr;
    int len;
    bool error;
    uint64_t due;
    int beat;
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

  // an op and the accesses that access generation would make for it
  Op make_op(bool dead) {
    Op op;
    if (dead || pick(100) < sc_.dead_pct) {
      op.dead = true;
      Access a;
      a.close = true;
      a.dead = true;
      op.access.push_back(a);
      return op;
    }
    if (pick(100) < sc_.unit_pct) {
      // unit stride, the two page parts on unrelated physical pages
      uint64_t base = (uint64_t(rng_()) << 12 | (rng_() & 0xfff)) & 0xffffffffeull;
      uint64_t second = (uint64_t(rng_()) << 12) & 0xfffffff000ull;
      int shift = int(base & 31);
      int blocks = shift ? 3 : 2;
      int first_blocks = blocks;
      uint64_t first = base & ~uint64_t(31);
      int room = int((0x1000 - (first & 0xfff)) / kBlock);
      if (room < blocks) first_blocks = room;
      for (int j = 0; j < 64; ++j) {
        uint64_t off = (first & 0xfff) + uint64_t(shift + j);
        uint64_t pa = off < 0x1000 ? (first & ~0xfffull) + off : second + (off - 0x1000);
        op.data[j] = mem_byte(pa);
      }
      Access a;
      a.read = true;
      a.unit = true;
      a.addr = first;
      a.len = first_blocks - 1;
      a.block = 0;
      a.shift = shift;
      op.access.push_back(a);
      if (first_blocks < blocks) {
        Access b = a;
        b.addr = second;
        b.len = blocks - first_blocks - 1;
        b.block = first_blocks;
        op.access.push_back(b);
      }
      for (auto &x : op.access) x.error = pick(100) < sc_.error_pct;
      uint32_t fault = 0;
      for (auto &x : op.access) {
        if (!x.error) continue;
        // every slot that the read carries
        for (int beat = 0; beat <= x.len; ++beat) {
          int blk = x.block + beat;
          for (int b = 0; b < kBlock; ++b) {
            int j = blk * kBlock + b - shift;
            if (j >= 0 && j < 64) fault |= 1u << (j / 2);
          }
        }
      }
      op.mask = fault & (~fault + 1);
      op.access.back().close = true;
      return op;
    }

    // strided, with a fault at some element
    int size = pick(2);
    int bytes = size ? 4 : 2;
    int n = size ? 16 : 32;
    static const int strides[] = {2, 4, 8, 12, 32, 64, 100, -4, -32, 0, 6};
    int stride = strides[pick(11)] * (size ? 2 : 1);
    uint64_t base = ((uint64_t(rng_()) << 12) & 0xffffff000ull) + 0x80000 + uint64_t(pick(64)) * bytes;
    int fault_at = sc_.fault_first ? 0 : pick(100) < sc_.fault_pct ? pick(n) : n;
    for (int e = 0; e < n; ++e) {
      uint64_t pa = base + uint64_t(int64_t(e) * stride);
      for (int k = 0; k < bytes; ++k) op.data[e * bytes + k] = mem_byte(pa + k);
    }
    uint32_t fault = 0;
    int e = 0;
    while (e < fault_at) {
      Access a;
      a.read = true;
      a.size = size;
      uint64_t pa = base + uint64_t(int64_t(e) * stride);
      a.addr = pa & ~uint64_t(31);
      while (e < fault_at && a.count < 4) {
        uint64_t p = base + uint64_t(int64_t(e) * stride);
        if ((p & ~uint64_t(31)) != a.addr) break;
        a.elem[a.count] = e;
        a.offset[a.count] = int(p & 31);
        ++a.count;
        ++e;
      }
      a.error = pick(100) < sc_.error_pct;
      if (a.error)
        for (int k = 0; k < a.count; ++k)
          fault |= (size ? 3u << (2 * a.elem[k]) : 1u << a.elem[k]);
      op.access.push_back(a);
    }
    uint32_t close_fault = 0;
    if (fault_at < n) {
      close_fault = size ? 3u << (2 * fault_at) : 1u << fault_at;
      Access a;
      op.access.push_back(a);
    }
    op.access.back().close = true;
    op.access.back().close_fault = close_fault;
    fault |= close_fault;
    uint32_t low = fault & (~fault + 1);
    op.mask = size ? (low | (low << 1)) : low;
    if (!fault) op.mask = 0;
    return op;
  }

  bool done() const {
    for (int c = 0; c < kCtx; ++c)
      if (next_beat_op_[c] < ops_[c].size()) return false;
    return true;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++now_;
  }

  void cycle() {
    top_->eval();

    // access generation: one pick per cycle, its read and close two cycles later
    top_->ld_open_valid = 0;
    top_->rd_valid = 0;
    top_->ld_close_valid = 0;
    for (int k = 0; k < kCtx; ++k) {
      int c = (turn_ + k) % kCtx;
      if (next_access_op_[c] >= ops_[c].size() || busy_until_[c] > now_) continue;
      Op &op = ops_[c][next_access_op_[c]];
      Access &a = op.access[next_access_[c]];
      bool first = next_access_[c] == 0;
      if (first && !((top_->ld_room >> c) & 1)) continue;
      if (a.read && !((top_->rd_room >> c) & 1)) continue;
      if (first) {
        top_->ld_open_valid = 1;
        top_->ld_open_ctx = c;
      }
      pipe_.push_back(Pending{now_ + 2, c, a, next_access_op_[c]});
      if (++next_access_[c] == op.access.size()) {
        next_access_[c] = 0;
        ++next_access_op_[c];
      }
      busy_until_[c] = now_ + 1 + pick(2);
      turn_ = (c + 1) % kCtx;
      break;
    }
    for (auto it = pipe_.begin(); it != pipe_.end();) {
      if (it->when != now_) {
        ++it;
        continue;
      }
      const Access &a = it->a;
      if (a.read) {
        top_->rd_valid = 1;
        top_->rd_ctx = it->ctx;
        top_->rd_addr = a.addr;
        top_->rd_len = a.len;
        top_->rd_unit = a.unit;
        top_->rd_block = a.block;
        top_->rd_shift = a.shift;
        top_->rd_size = a.size;
        top_->rd_count = a.count;
        uint32_t elem = 0, offset = 0;
        for (int k = 0; k < 4; ++k) {
          elem |= uint32_t(a.elem[k] & 31) << (5 * k);
          offset |= uint32_t(a.offset[k] & 31) << (5 * k);
        }
        top_->rd_elem = elem;
        top_->rd_offset = offset;
        errors_of_[it->ctx].push_back(a.error);
        read_op_[it->ctx].push_back(it->op);
      }
      if (a.close) {
        close_at_[it->ctx][it->op] = now_;
        top_->ld_close_valid = 1;
        top_->ld_close_ctx = it->ctx;
        top_->ld_close_fault = a.close_fault;
        top_->ld_close_dead = a.dead;
      }
      it = pipe_.erase(it);
    }

    // memory: reads of one id in order, ids interleaved at any beat
    top_->m_axi_rvalid = 0;
    std::vector<int> due;
    for (int c = 0; c < kCtx; ++c)
      if (!reads_[c].empty() && reads_[c].front().due <= now_) due.push_back(c);
    if (!due.empty()) {
      int c = due[pick(int(due.size()))];
      Read &r = reads_[c].front();
      top_->m_axi_rvalid = 1;
      top_->m_axi_rid = c;
      uint64_t block = r.addr + uint64_t(r.beat) * kBlock;
      for (int w = 0; w < 8; ++w) {
        uint32_t word = 0;
        for (int b = 0; b < 4; ++b) word |= uint32_t(mem_byte(block + 4 * w + b)) << (8 * b);
        top_->m_axi_rdata[w] = word;
      }
      top_->m_axi_rresp = r.error ? 2 : 0;
      top_->m_axi_rlast = r.beat == r.len;
      if (r.beat == r.len) {
        size_t op = read_op_[c].front();
        read_op_[c].pop_front();
        last_read_[c][op] = now_;
        ++reads_back_[c][op];
      }
      if (++r.beat > r.len) reads_[c].pop_front();
    }

    top_->m_axi_arready = pick(100) < sc_.arready_pct;
    top_->m_axis_load_tready = pick(100) < sc_.ready_pct;
    top_->eval();
    bool order = sc_.ready_pct == 100;
    if (order) check_dead_floor();
    bool accepted = top_->m_axis_load_tvalid && top_->m_axis_load_tready;
    bool dead_beat = false;
    if (accepted) {
      int c = top_->m_axis_load_tid;
      dead_beat = next_beat_op_[c] < ops_[c].size() && ops_[c][next_beat_op_[c]].dead;
      if (order && dead_beat) check_dead_order(c);
      check_beat();
    }
    int live_run_before = live_run_;
    live_run_ = accepted && !dead_beat ? live_run_ + 1 : 0;
    if (live_run_ > max_live_run_) max_live_run_ = live_run_;
    if (dead_beat) {
      ++dead_beats_;
      if (live_run_before >= kDeadFloor - 1) ++floor_beats_;
      dead_since_ = kNone;
    }
    if (top_->m_axi_arvalid && top_->m_axi_arready) {
      int c = top_->m_axi_arid;
      if (errors_of_[c].empty()) {
        fail("read address of context %d that was never requested", c);
      } else {
        bool error = errors_of_[c].front();
        errors_of_[c].pop_front();
        uint64_t lat = sc_.lat_min + pick(sc_.lat_max - sc_.lat_min + 1);
        reads_[c].push_back(Read{c, top_->m_axi_araddr, int(top_->m_axi_arlen), error, now_ + lat, 0});
      }
    }
    tick();
  }

  // cycle from which the head beat of a context is surely offered, by the budgets
  uint64_t head_ready_at(int c) const {
    if (next_beat_op_[c] >= ops_[c].size()) return kNone;
    if (beat_[c] == 1) return 0;
    size_t op = next_beat_op_[c];
    auto cl = close_at_[c].find(op);
    if (cl == close_at_[c].end()) return kNone;
    uint64_t at = cl->second;
    int reads = 0;
    for (const Access &a : ops_[c][op].access) reads += a.read;
    if (reads) {
      auto back = reads_back_[c].find(op);
      if (back == reads_back_[c].end() || back->second < reads) return kNone;
      at = std::max(at, last_read_[c].at(op));
    }
    return at + 3;
  }

  void check_dead_order(int c) {
    if (live_run_ >= kDeadFloor - 1) return;
    for (int d = 0; d < kCtx; ++d) {
      if (d == c || next_beat_op_[d] >= ops_[d].size() || ops_[d][next_beat_op_[d]].dead) continue;
      if (head_ready_at(d) <= now_)
        fail("dead beat of context %d sent ahead of a complete live beat of context %d", c, d);
    }
  }

  void check_dead_floor() {
    if (dead_since_ == kNone) {
      for (int c = 0; c < kCtx; ++c)
        if (next_beat_op_[c] < ops_[c].size() && ops_[c][next_beat_op_[c]].dead &&
            head_ready_at(c) <= now_)
          dead_since_ = now_;
    }
    if (dead_since_ != kNone && now_ - dead_since_ > uint64_t(kDeadFloor)) {
      fail("a complete dead beat has waited %d cycles", int(now_ - dead_since_));
      dead_since_ = kNone;
    }
  }

  void check_beat() {
    int c = top_->m_axis_load_tid;
    if (sc_.budget && beat_[c] == 0 && next_beat_op_[c] < ops_[c].size()) {
      auto it = last_read_[c].find(next_beat_op_[c]);
      if (it != last_read_[c].end()) {
        uint64_t wait = now_ - it->second;
        if (wait > worst_wait_) worst_wait_ = wait;
        if (wait > 3) fail("ctx %d op %zu: first beat %llu cycles after its last read beat", c,
                           next_beat_op_[c], (unsigned long long)wait);
      }
    }
    if (next_beat_op_[c] >= ops_[c].size()) {
      fail("beat of context %d with no load op", c);
      return;
    }
    const Op &op = ops_[c][next_beat_op_[c]];
    int beat = beat_[c];
    ++beats_;
    if (top_->m_axis_load_tlast != (beat == 1)) fail("ctx %d op %zu: tlast on beat %d", c, next_beat_op_[c], beat);
    uint32_t user = top_->m_axis_load_tuser;
    uint32_t want_user = (op.mask >> (16 * beat)) & 0xffff;
    if (user != want_user)
      fail("ctx %d op %zu beat %d: tuser %04x, expected %04x", c, next_beat_op_[c], beat, user,
           want_user);
    if (op.dead || op.mask == 0) {
      for (int b = 0; b < kBlock; ++b) {
        uint8_t got = uint8_t(top_->m_axis_load_tdata[b / 4] >> (8 * (b % 4)));
        uint8_t want = op.dead ? 0 : op.data[beat * kBlock + b];
        if (got != want) {
          fail("ctx %d op %zu beat %d byte %d: %02x, expected %02x", c, next_beat_op_[c], beat, b,
               got, want);
          if (getenv("LOAD_TRACE")) {
            for (size_t k = next_beat_op_[c] > 2 ? next_beat_op_[c] - 2 : 0; k <= next_beat_op_[c]; ++k) {
              const Op &o = ops_[c][k];
              std::printf("    op %zu dead %d mask %08x:", k, o.dead, o.mask);
              for (const Access &x : o.access)
                std::printf(" [%s unit%d blk%d sh%d len%d cnt%d size%d err%d close%d cf%08x]", x.read ? "rd" : "--", x.unit, x.block, x.shift, x.len, x.count, x.size, x.error, x.close, x.close_fault);
              std::printf("\n");
            }
          }
          break;
        }
      }
    }
    if (beat == 1) {
      beat_[c] = 0;
      ++next_beat_op_[c];
    } else {
      beat_[c] = 1;
    }
  }

  Scenario sc_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> vctx_;
  std::unique_ptr<Vjv_lsu_load> top_;
  std::vector<Op> ops_[kCtx];
  size_t next_access_op_[kCtx] = {};
  size_t next_access_[kCtx] = {};
  size_t next_beat_op_[kCtx] = {};
  int beat_[kCtx] = {};
  uint64_t busy_until_[kCtx] = {};
  int turn_ = 0;
  std::deque<Pending> pipe_;
  std::deque<bool> errors_of_[kCtx];
  std::deque<size_t> read_op_[kCtx];
  std::map<size_t, uint64_t> last_read_[kCtx];
  std::map<size_t, uint64_t> close_at_[kCtx];
  std::map<size_t, int> reads_back_[kCtx];
  static constexpr uint64_t kNone = ~uint64_t(0);
  uint64_t dead_since_ = kNone;
  int live_run_ = 0;

 public:
  uint64_t worst_wait_ = 0;

 private:
  std::deque<Read> reads_[kCtx];
  int errors_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<Scenario> list;
  Scenario s;
  s.name = "unit_stride";
  s.unit_pct = 100;
  s.ctx_n = 1;
  s.budget = true;
  list.push_back(s);

  s = Scenario();
  s.name = "strided";
  s.unit_pct = 0;
  list.push_back(s);

  s = Scenario();
  s.name = "faults_and_errors";
  s.fault_pct = 30;
  s.error_pct = 10;
  s.dead_pct = 10;
  list.push_back(s);

  s = Scenario();
  s.name = "backpressure";
  s.fault_pct = 10;
  s.error_pct = 5;
  s.dead_pct = 5;
  s.ready_pct = 40;
  s.arready_pct = 50;
  s.lat_min = 1;
  s.lat_max = 60;
  list.push_back(s);

  s = Scenario();
  s.name = "dead_flood";
  s.flood = true;
  s.unit_pct = 100;
  s.ops = 400;
  list.push_back(s);

  // live beats that need no read fill the stream, so dead beats go by the floor only
  s = Scenario();
  s.name = "dead_floor";
  s.flood = true;
  s.unit_pct = 0;
  s.fault_first = true;
  s.ops = 400;
  list.push_back(s);

  s = Scenario();
  s.name = "dead_mix";
  s.dead_pct = 40;
  s.fault_pct = 20;
  s.lat_min = 2;
  s.lat_max = 40;
  list.push_back(s);

  int passed = 0, failed = 0;
  uint32_t seed = 11;
  for (const Scenario &sc : list) {
    Bench bench(sc, seed++);
    int errors = bench.run();
    std::printf("%s %s: %zu beats (%zu dead) in %llu cycles", errors ? "FAIL" : "PASS",
                sc.name.c_str(), bench.beats_, bench.dead_beats_, (unsigned long long)bench.now_);
    std::printf(", %zu dead after %d live in a row", bench.floor_beats_, kDeadFloor - 1);
    if (sc.budget) std::printf(", last read beat to first load beat at most %llu cycles",
                               (unsigned long long)bench.worst_wait_);
    std::printf("\n");
    errors ? ++failed : ++passed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
