#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjv_lsu_tlb.h"
#include "verilated.h"

namespace {

constexpr int kCtx = 4;
constexpr int kPorts = 2;
constexpr int kSlots = kCtx * kPorts;
constexpr int kEntries = 32;
constexpr int kVpnW = 36;
constexpr int kPpnW = 28;
constexpr uint64_t kVpnMask = (uint64_t(1) << kVpnW) - 1;
constexpr uint32_t kPpnMask = (uint32_t(1) << kPpnW) - 1;
constexpr int kHangCycles = 400;

struct Trans {
  bool present = false;
  uint32_t ppn = 0;
  bool read = false, write = false;
  bool operator==(const Trans &o) const {
    return present == o.present && (!present || (ppn == o.ppn && read == o.read && write == o.write));
  }
};

using Key = std::pair<int, uint64_t>;

struct Scenario {
  std::string name;
  int cycles = 4000;
  int ctx_n = kCtx;          // contexts in use
  int port_mask = 3;         // lookup ports in use
  int pages = 8;             // pages per context
  int nomap_pct = 0;         // pages with no mapping
  int issue_pct = 70;        // lookup rate per port
  int ready_pct = 70;        // walker request ready
  int lat_min = 1, lat_max = 12;
  bool lifo = false;         // walker answers the newest walk first
  int inv_pct = 0;           // invalidation rate, per mille
  int remap_pct = 0;         // share of invalidations that change the table
  int reset_pm = 0;          // reset rate, per mille
  int max_walks = -1;        // bound on walks, when the working set fits
};

// reference model of the TLB rules: cached pages, walk slots, expected results
struct Model {
  struct Cached {
    Trans value;
    uint64_t visible_from;
    bool sure;
    uint64_t epoch;
  };
  struct Slot {
    uint64_t idle_from = 0;    // first lookup cycle whose miss may start a walk
    bool want = false;         // a miss since idle names the page to walk
    uint64_t want_vpn = 0;
    bool walking = false;
    uint64_t walk_vpn = 0;
    bool overtaken = false;
    bool maybe = false;        // invalidated between the miss and the request
    bool done = false;
    uint64_t done_vpn = 0;
    uint64_t done_cycle = 0;
    Trans done_value;
  };
  struct Pending {
    uint64_t cycle;
    int port, ctx;
    uint64_t vpn;
    // expectation
    enum Kind { MISS, HIT, SERVED, EITHER } kind;
    Trans value;
  };

  std::map<Key, Cached> cache;
  uint64_t epoch = 0;
  Slot slot[kSlots];
  std::vector<Pending> pending;

  void reset(uint64_t now) {
    cache.clear();
    ++epoch;
    for (auto &s : slot) {
      s = Slot();
      s.idle_from = now;
    }
    pending.clear();
  }

  bool sure(const Cached &c) const { return c.sure && c.epoch == epoch; }

  // the lookup is judged against the state when it is made
  void lookup(uint64_t now, int port, int ctx, uint64_t vpn) {
    Slot &s = slot[ctx * kPorts + port];
    Pending p{now, port, ctx, vpn, Pending::MISS, Trans()};
    bool served = false;
    if (s.done && now > s.done_cycle) {
      if (s.done_vpn == vpn) {
        served = true;
        p.kind = Pending::SERVED;
        p.value = s.done_value;
      }
      s.done = false;
      s.idle_from = now;
    }
    if (!served) {
      auto it = cache.find(Key(ctx, vpn));
      if (it != cache.end() && it->second.visible_from <= now) {
        p.kind = sure(it->second) ? Pending::HIT : Pending::EITHER;
        p.value = it->second.value;
      }
    }
    pending.push_back(p);
  }

  void fill(uint64_t now, const Key &key, const Trans &value, bool certain) {
    auto it = cache.find(key);
    bool fresh = it == cache.end();
    if (fresh && cache.size() + 1 > size_t(kEntries)) ++epoch;
    if (!fresh && cache.size() > size_t(kEntries)) ++epoch;
    if (fresh) {
      cache[key] = Cached{value, now + 2, certain, epoch};
    } else {
      it->second.value = value;
      it->second.sure = it->second.sure && certain;
      it->second.epoch = epoch;
      if (it->second.visible_from > now + 2) it->second.visible_from = now + 2;
    }
  }

  void invalidate(uint64_t now, int ctx, bool page, uint64_t vpn) {
    (void)now;
    for (auto it = cache.begin(); it != cache.end();) {
      if (it->first.first == ctx && (!page || it->first.second == vpn)) {
        it = cache.erase(it);
      } else {
        ++it;
      }
    }
    for (int i = 0; i < kSlots; ++i) {
      Slot &s = slot[i];
      if (i / kPorts != ctx) continue;
      if (s.walking && (!page || s.walk_vpn == vpn)) s.overtaken = true;
      if (!s.walking && s.want && (!page || s.want_vpn == vpn)) s.maybe = true;
    }
  }
};

class Bench {
 public:
  Bench(const Scenario &sc, uint32_t seed) : sc_(sc), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(int(seed));
    ctx_->fatalOnError(false);
    top_ = std::make_unique<Vjv_lsu_tlb>(ctx_.get());
    // half of every context's pages share their numbers with the other
    // contexts, and two pages differ in the lowest bit only
    std::vector<uint64_t> shared;
    for (int i = 0; i < sc.pages; ++i) shared.push_back(random_vpn());
    shared[1] = shared[0] ^ 1;
    for (int c = 0; c < kCtx; ++c) {
      for (int i = 0; i < sc.pages; ++i) {
        uint64_t vpn = i % 2 == 0 ? shared[i] : random_vpn();
        pages_[c].push_back(vpn);
        table_[c][vpn] = random_trans();
      }
    }
  }

  int run() {
    reset_cycles(3);
    for (int i = 0; i < sc_.cycles; ++i) {
      if (sc_.reset_pm && int(rng_() % 1000) < sc_.reset_pm) {
        reset_cycles(1 + rng_() % 3);
      }
      cycle();
    }
    // drain so every waiting access finishes
    for (int i = 0; i < 300; ++i) cycle(false);
    for (int c = 0; c < kCtx; ++c)
      for (int p = 0; p < kPorts; ++p)
        if (blocked_[c][p]) fail("ctx %d port %d still waits at the end", c, p);
    if (sc_.max_walks >= 0 && walks_ > sc_.max_walks)
      fail("%d walks, at most %d expected", walks_, sc_.max_walks);
    if (ctx_->gotError()) fail("an assertion of the bound checker failed");
    return errors_;
  }

  int walks_ = 0, served_ = 0, hits_ = 0, misses_ = 0, nomaps_ = 0, overtaken_ = 0, reorders_ = 0;

 private:
  struct Walk {
    int tag;
    uint64_t vpn;
    uint64_t due;
    uint64_t order;
  };

  uint64_t random_vpn() {
    uint64_t vpn;
    do {
      vpn = ((uint64_t(rng_()) << 32) | rng_()) & kVpnMask;
    } while (used_.count(vpn));
    used_[vpn] = true;
    return vpn;
  }

  Trans random_trans() {
    Trans t;
    t.present = int(rng_() % 100) >= sc_.nomap_pct;
    t.ppn = rng_() & kPpnMask;
    t.read = rng_() % 4 != 0;
    t.write = rng_() % 2;
    return t;
  }

  template <typename... A>
  void fail(const char *fmt, A... a) {
    if (errors_ < 20) {
      std::printf("  [%s cycle %llu] ", sc_.name.c_str(), (unsigned long long)now_);
      std::printf(fmt, a...);
      std::printf("\n");
    }
    ++errors_;
  }

  void clock() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++now_;
  }

  void reset_cycles(int n) {
    for (int i = 0; i < n; ++i) {
      top_->rst_n = 0;
      top_->lookup_valid = 0;
      top_->inv_valid = 0;
      top_->s_walk_valid = 0;
      top_->m_walk_ready = 0;
      top_->eval();
      clock();
    }
    top_->rst_n = 1;
    walks_out_.clear();
    model_.reset(now_);
    for (int c = 0; c < kCtx; ++c)
      for (int p = 0; p < kPorts; ++p) {
        blocked_[c][p] = false;
        has_retry_[c][p] = false;
      }
  }

  void check_results() {
    for (int p = 0; p < kPorts; ++p) {
      bool valid = (top_->result_valid >> p) & 1;
      auto it = model_.pending.begin();
      while (it != model_.pending.end() && !(it->port == p && it->cycle + 2 == now_)) ++it;
      bool expected = it != model_.pending.end();
      if (valid != expected) {
        fail("port %d result valid %d, lookup two cycles ago %d", p, valid, expected);
        if (expected) model_.pending.erase(it);
        continue;
      }
      if (!valid) continue;
      Model::Pending e = *it;
      model_.pending.erase(it);
      bool miss = (top_->result_miss >> p) & 1;
      bool nomap = (top_->result_nomap >> p) & 1;
      Trans got;
      got.present = !nomap;
      got.ppn = uint32_t(top_->result_ppn >> (p * kPpnW)) & kPpnMask;
      got.read = (top_->result_read >> p) & 1;
      got.write = (top_->result_write >> p) & 1;
      Key key(e.ctx, e.vpn);

      if (trace(e.vpn)) std::printf("%llu result p%d c%d %llx miss%d kind%d\n", (unsigned long long)now_, p, e.ctx, (unsigned long long)e.vpn, miss, int(e.kind));
      if (miss) {
        ++misses_;
        if (e.kind == Model::Pending::HIT || e.kind == Model::Pending::SERVED) {
          fail("port %d ctx %d vpn %llx: miss, expected %s", p, e.ctx, (unsigned long long)e.vpn,
               e.kind == Model::Pending::HIT ? "hit" : "the walk result");
        }
        // a page that could have been evicted is taken out of the model
        if (e.kind == Model::Pending::EITHER) model_.cache.erase(key);
        note_miss(e);
      } else {
        if (e.kind == Model::Pending::MISS) {
          fail("port %d ctx %d vpn %llx: hit on a page not cached", p, e.ctx,
               (unsigned long long)e.vpn);
        } else if (!(got == e.value)) {
          fail("port %d ctx %d vpn %llx: translation %d/%07x/%d%d, expected %d/%07x/%d%d", p, e.ctx,
               (unsigned long long)e.vpn, got.present, got.ppn, got.read, got.write,
               e.value.present, e.value.ppn, e.value.read, e.value.write);
        }
        if (nomap) ++nomaps_;
        if (e.kind == Model::Pending::SERVED) ++served_; else ++hits_;
      }
    }
  }

  void note_miss(const Model::Pending &e) {
    Model::Slot &s = model_.slot[e.ctx * kPorts + e.port];
    if (!s.walking && !s.want && e.cycle >= s.idle_from && !s.done) {
      s.want = true;
      s.want_vpn = e.vpn;
      s.maybe = false;
    }
    if (!blocked_[e.ctx][e.port]) {
      blocked_[e.ctx][e.port] = true;
      blocked_since_[e.ctx][e.port] = now_;
      has_retry_[e.ctx][e.port] = true;
      retry_vpn_[e.ctx][e.port] = e.vpn;
    }
  }

  void cycle(bool traffic = true) {
    top_->eval();
    check_results();

    // waiting accesses go again once their slot stops waiting
    for (int c = 0; c < kCtx; ++c)
      for (int p = 0; p < kPorts; ++p) {
        int slot = c * kPorts + p;
        if (blocked_[c][p] && !((top_->walk_wait >> slot) & 1)) blocked_[c][p] = false;
        if (blocked_[c][p] && now_ - blocked_since_[c][p] > kHangCycles) {
          fail("ctx %d port %d waits forever", c, p);
          blocked_[c][p] = false;
        }
      }

    // invalidations from the registers, some after a change of the table;
    // a lookup in the same cycle already sees them
    top_->inv_valid = 0;
    if (traffic && sc_.inv_pct && int(rng_() % 1000) < sc_.inv_pct) {
      int c = rng_() % sc_.ctx_n;
      bool page = rng_() % 2;
      uint64_t vpn = pages_[c][rng_() % pages_[c].size()];
      if (int(rng_() % 100) < sc_.remap_pct) {
        if (page) {
          table_[c][vpn] = random_trans();
        } else {
          for (auto &kv : table_[c]) kv.second = random_trans();
        }
      }
      top_->inv_valid = 1;
      top_->inv_page = page;
      top_->inv_ctx = c;
      top_->inv_vpn = vpn;
      model_.invalidate(now_, c, page, vpn);
      if (getenv("TLB_TRACE")) std::printf("%llu inv c%d page%d %llx\n", (unsigned long long)now_, c, page, (unsigned long long)vpn);
    }

    // lookups, round robin over contexts that are not waiting
    uint32_t valid = 0;
    uint32_t ctx_word = 0;
    uint64_t vpn_word[kPorts] = {};
    for (int p = 0; p < kPorts; ++p) {
      if (!((sc_.port_mask >> p) & 1)) continue;
      bool want = int(rng_() % 100) < sc_.issue_pct;
      if (!traffic) want = false;
      for (int k = 0; k < kCtx && (want || has_any_retry(p)); ++k) {
        int c = (turn_[p] + k) % kCtx;
        if (c >= sc_.ctx_n || blocked_[c][p]) continue;
        if (!want && !has_retry_[c][p]) continue;
        uint64_t vpn = has_retry_[c][p] ? retry_vpn_[c][p] : pages_[c][rng_() % pages_[c].size()];
        has_retry_[c][p] = false;
        valid |= 1u << p;
        ctx_word |= uint32_t(c) << (2 * p);
        vpn_word[p] = vpn;
        turn_[p] = (c + 1) % kCtx;
        model_.lookup(now_, p, c, vpn);
        if (trace(vpn)) std::printf("%llu lookup p%d c%d %llx\n", (unsigned long long)now_, p, c, (unsigned long long)vpn);
        break;
      }
    }
    top_->lookup_valid = valid;
    top_->lookup_ctx = ctx_word;
    set_vpns(vpn_word);

    // walker: responses in any order, one per cycle
    top_->s_walk_valid = 0;
    int pick = -1;
    size_t due = 0;
    for (const Walk &w : walks_out_) due += w.due <= now_;
    for (size_t i = 0; i < walks_out_.size(); ++i) {
      if (walks_out_[i].due > now_) continue;
      // in reverse mode a walk waits for a younger one, up to a limit
      if (sc_.lifo && due < 2 && walks_out_[i].due + 20 > now_) continue;
      if (pick < 0 || (sc_.lifo ? walks_out_[i].order > walks_out_[pick].order
                                : rng_() % 2 == 0))
        pick = int(i);
    }
    if (pick >= 0) {
      Walk w = walks_out_[pick];
      for (const Walk &o : walks_out_)
        if (o.order < w.order) {
          ++reorders_;
          break;
        }
      walks_out_.erase(walks_out_.begin() + pick);
      int c = w.tag / kPorts;
      auto t = table_[c].find(w.vpn);
      Trans value = t == table_[c].end() ? Trans() : t->second;
      top_->s_walk_valid = 1;
      top_->s_walk_tag = w.tag;
      top_->s_walk_ppn = value.ppn;
      top_->s_walk_read = value.read;
      top_->s_walk_write = value.write;
      top_->s_walk_nomap = !value.present;
      Model::Slot &s = model_.slot[w.tag];
      if (trace(w.vpn)) std::printf("%llu resp tag%d %llx present%d ovt%d maybe%d\n", (unsigned long long)now_, w.tag, (unsigned long long)w.vpn, value.present, s.overtaken, s.maybe);
      if (!s.walking) fail("walk response for tag %d that the model has not sent", w.tag);
      if (s.overtaken) ++overtaken_;
      if (value.present && !s.overtaken) model_.fill(now_, Key(c, w.vpn), value, !s.maybe);
      s.walking = false;
      s.done = true;
      s.done_vpn = w.vpn;
      s.done_cycle = now_;
      s.done_value = value;
    }

    top_->m_walk_ready = int(rng_() % 100) < sc_.ready_pct;
    top_->eval();

    // walk requests must name the page of the first miss of an idle slot
    if (top_->m_walk_valid && top_->m_walk_ready) {
      int tag = top_->m_walk_tag;
      uint64_t vpn = top_->m_walk_vpn;
      ++walks_;
      if (tag >= kSlots) {
        fail("walk tag %d", tag);
      } else {
        Model::Slot &s = model_.slot[tag];
        if (s.walking || s.done) fail("second walk for tag %d", tag);
        if (!s.want) {
          fail("walk for tag %d with no miss", tag);
        } else if (s.want_vpn != vpn) {
          fail("walk for tag %d names vpn %llx, the miss was %llx", tag, (unsigned long long)vpn,
               (unsigned long long)s.want_vpn);
        }
        s.want = false;
        s.walking = true;
        s.walk_vpn = vpn;
        s.overtaken = false;
        uint64_t lat = sc_.lat_min + rng_() % (sc_.lat_max - sc_.lat_min + 1);
        walks_out_.push_back(Walk{tag, vpn, now_ + lat, order_++});
      }
    }
    clock();
  }

  bool trace(uint64_t vpn) const {
    const char *t = getenv("TLB_TRACE");
    return t && strtoull(t, nullptr, 16) == vpn;
  }

  bool has_any_retry(int p) const {
    for (int c = 0; c < kCtx; ++c)
      if (has_retry_[c][p] && !blocked_[c][p]) return true;
    return false;
  }

  void set_vpns(const uint64_t *vpn) {
    // two 36-bit fields packed into three words
    __uint128_t word = (__uint128_t)(vpn[0] & kVpnMask) | ((__uint128_t)(vpn[1] & kVpnMask) << kVpnW);
    top_->lookup_vpn[0] = uint32_t(word);
    top_->lookup_vpn[1] = uint32_t(word >> 32);
    top_->lookup_vpn[2] = uint32_t(word >> 64);
  }

  Scenario sc_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vjv_lsu_tlb> top_;
  Model model_;
  std::vector<uint64_t> pages_[kCtx];
  std::map<uint64_t, Trans> table_[kCtx];
  std::map<uint64_t, bool> used_;
  std::vector<Walk> walks_out_;
  uint64_t order_ = 0;
  uint64_t now_ = 0;
  int errors_ = 0;
  int turn_[kPorts] = {};
  bool blocked_[kCtx][kPorts] = {};
  uint64_t blocked_since_[kCtx][kPorts] = {};
  bool has_retry_[kCtx][kPorts] = {};
  uint64_t retry_vpn_[kCtx][kPorts] = {};
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<Scenario> list;

  Scenario s;
  s.name = "walk_then_hit";
  s.ctx_n = 1;
  s.port_mask = 1;
  s.pages = 4;
  s.cycles = 600;
  s.max_walks = 4;
  list.push_back(s);

  s = Scenario();
  s.name = "full_working_set";
  s.pages = 8;
  s.cycles = 6000;
  s.max_walks = 2 * kEntries;
  list.push_back(s);

  s = Scenario();
  s.name = "no_mapping";
  s.pages = 6;
  s.nomap_pct = 50;
  s.cycles = 4000;
  list.push_back(s);

  s = Scenario();
  s.name = "overtaking_invalidation";
  s.pages = 5;
  s.lat_min = 15;
  s.lat_max = 40;
  s.inv_pct = 60;
  s.remap_pct = 50;
  s.cycles = 8000;
  list.push_back(s);

  s = Scenario();
  s.name = "reverse_responses";
  s.ctx_n = 1;
  s.pages = 40;
  s.lifo = true;
  s.lat_min = 6;
  s.lat_max = 6;
  s.cycles = 4000;
  list.push_back(s);

  s = Scenario();
  s.name = "eviction";
  s.pages = 12;
  s.nomap_pct = 10;
  s.cycles = 10000;
  list.push_back(s);

  s = Scenario();
  s.name = "random_mix";
  s.pages = 10;
  s.nomap_pct = 10;
  s.inv_pct = 20;
  s.remap_pct = 50;
  s.ready_pct = 50;
  s.lat_min = 1;
  s.lat_max = 30;
  s.cycles = 20000;
  list.push_back(s);

  s = list.back();
  s.name = "reset_in_traffic";
  s.reset_pm = 4;
  s.cycles = 10000;
  list.push_back(s);

  int passed = 0, failed = 0;
  uint32_t seed = 1;
  for (const Scenario &sc : list) {
    Bench bench(sc, seed++);
    int errors = bench.run();
    std::printf("%s %s: %d walks, %d hits, %d served, %d misses, %d faults, %d overtaken, %d reordered\n",
                errors ? "FAIL" : "PASS", sc.name.c_str(), bench.walks_, bench.hits_, bench.served_,
                bench.misses_, bench.nomaps_, bench.overtaken_, bench.reorders_);
    errors ? ++failed : ++passed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
