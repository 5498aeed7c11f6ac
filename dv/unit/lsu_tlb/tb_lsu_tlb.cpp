#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <set>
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
  int stray_pct = 0;         // a waiting access is abandoned, as at a trap
  int kill_pm = 0;           // trap cancel of a context, per mille
};

// reference model of the TLB rules: cached pages, walk slots, expected results.
// Which entry a fill replaces is not modelled: once more pages may be cached
// than there are entries, a miss on any of them is accepted. Only the directed
// case recent_page_kept checks the replacement, and only that the page used
// last survives the next fill.
struct Model {
  struct Cached {
    Trans value;
    uint64_t visible_from;
    uint64_t epoch;
  };
  struct Slot {
    bool busy = false;         // a walk is owed, from the cycle after its miss to its response
    uint64_t want_vpn = 0;
    bool walking = false;      // the request has been valid
    bool overtaken = false;
    bool held = false;
    bool drop = false;         // killed while owed: the response is not held
    uint64_t held_vpn = 0;
    uint64_t held_cycle = 0;
    Trans held_value;
  };
  struct Pending {
    uint64_t cycle;
    int port, ctx;
    uint64_t vpn;
    enum Kind { MISS, HIT, SERVED, EITHER } kind;
    Trans value;
  };

  std::map<Key, Cached> cache;
  uint64_t epoch = 0;
  Slot slot[kSlots];
  std::vector<Pending> pending;
  std::set<std::pair<int, uint64_t>> kills;

  void reset() {
    cache.clear();
    ++epoch;
    for (auto &s : slot) s = Slot();
    pending.clear();
    kills.clear();
  }

  // the kill of a context drops the access port's held result, this cycle's
  // response included, and the result of a walk still owed
  void kill(uint64_t now, int ctx) {
    Slot &s = slot[ctx * kPorts];
    s.held = false;
    if (s.busy) s.drop = true;
    kills.insert(std::make_pair(ctx, now));
  }

  bool killed_at(int ctx, uint64_t cycle) const { return kills.count(std::make_pair(ctx, cycle)) != 0; }

  // a page is surely cached while no fill could have evicted it
  bool sure(const Cached &c) const { return c.epoch == epoch; }

  void lookup(uint64_t now, int port, int ctx, uint64_t vpn) {
    Slot &s = slot[ctx * kPorts + port];
    Pending p{now, port, ctx, vpn, Pending::MISS, Trans()};
    bool served = false;
    if (s.held && now >= s.held_cycle) {
      if (s.held_vpn == vpn) {
        served = true;
        p.kind = Pending::SERVED;
        p.value = s.held_value;
      }
      s.held = false;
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

  void fill(uint64_t now, const Key &key, const Trans &value) {
    auto it = cache.find(key);
    size_t after = cache.size() + (it == cache.end() ? 1 : 0);
    if (after > size_t(kEntries)) ++epoch;
    if (getenv("TLB_TRACE")) std::printf("%llu fill c%d %llx size %zu\n", (unsigned long long)now, key.first, (unsigned long long)key.second, after);
    if (it == cache.end()) {
      cache[key] = Cached{value, now + 1, epoch};
    } else {
      it->second.value = value;
      if (after > size_t(kEntries)) it->second.epoch = epoch;
    }
  }

  void invalidate(uint64_t now, unsigned ctx_mask, bool page, uint64_t vpn) {
    for (auto it = cache.begin(); it != cache.end();) {
      if (((ctx_mask >> it->first.first) & 1) && (!page || it->first.second == vpn)) {
        it = cache.erase(it);
      } else {
        ++it;
      }
    }
    for (int i = 0; i < kSlots; ++i) {
      Slot &s = slot[i];
      if (((ctx_mask >> (i / kPorts)) & 1) && s.walking && (!page || s.want_vpn == vpn))
        s.overtaken = true;
      // a result held from an earlier cycle goes; one that arrives in this
      // cycle was in flight and still serves its access
      if (((ctx_mask >> (i / kPorts)) & 1) && s.held && s.held_cycle < now &&
          (!page || s.held_vpn == vpn))
        s.held = false;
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
    if (sc.pages > 1) shared[1] = shared[0] ^ 1;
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
      if (sc_.reset_pm && int(rng_() % 1000) < sc_.reset_pm) reset_cycles(1 + rng_() % 3);
      cycle(true);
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

  // Any least-recently-used approximation keeps the page used last: with the
  // TLB full, a page is hit, a new page is walked and filled, and the page hit
  // just before must still hit.
  int recent_page_kept(int rounds) {
    reset_cycles(3);
    std::vector<Key> held;
    for (int i = 0; i < kEntries; ++i) {
      Key k(i % kCtx, random_vpn());
      table_[k.first][k.second] = Trans{true, uint32_t(rng_() & kPpnMask), true, true};
      if (direct_lookup(k) != 0) fail("page %d of the first fill did not miss", i);
      serve_walk(k);
      held.push_back(k);
    }
    for (int i = 0; i < kEntries; ++i)
      if (direct_lookup(held[i]) != 1) fail("page %d not held after the first fill", i);
    for (int r = 0; r < rounds; ++r) {
      Key recent = held[rng_() % held.size()];
      if (direct_lookup(recent) != 1) {
        fail("round %d: the page to keep missed before the fill", r);
        continue;
      }
      Key fresh(int(rng_() % kCtx), random_vpn());
      table_[fresh.first][fresh.second] = Trans{true, uint32_t(rng_() & kPpnMask), true, false};
      if (direct_lookup(fresh) != 0) fail("round %d: a new page hit", r);
      serve_walk(fresh);
      if (direct_lookup(recent) != 1) fail("round %d: the page used last was evicted", r);
      // the evicted page is unknown, so only pages seen to hit stay in the list
      std::vector<Key> still;
      for (const Key &k : held)
        if (k == recent || direct_lookup(k) == 1) still.push_back(k);
        else serve_walk_if_any();
      held = still;
      held.push_back(fresh);
    }
    if (ctx_->gotError()) fail("an assertion of the bound checker failed");
    return errors_;
  }

  // A held walk result never outlives the kill of its context or an
  // invalidation of its page: the restarted access walks again and sees the
  // table as changed before the invalidation.
  int held_result_dropped() {
    reset_cycles(3);
    const int c = 0;
    Key a(c, random_vpn()), b(c, random_vpn()), d(c, random_vpn());
    table_[c][a.second] = Trans{true, 0x123, true, true};
    table_[c][b.second] = Trans{false, 0, false, false};
    table_[c][d.second] = Trans{false, 0, false, false};

    // walk of a dead access, then a context switch
    if (direct_lookup(a) != 0) fail("first lookup of page a hit");
    wait_walk();
    pulse(1u << c, 0, false, 0);
    answer(a, false);
    table_[c][a.second] = Trans{true, 0x456, true, false};
    pulse(0, 1u << c, false, 0);
    if (direct_lookup(a) != 0) fail("page a hit after the kill and the invalidation");
    serve_walk(a);

    // no mapping held, then the page is mapped and invalidated
    if (direct_lookup(b) != 0) fail("first lookup of page b hit");
    wait_walk();
    answer(b, true);
    table_[c][b.second] = Trans{true, 0x789, true, true};
    pulse(0, 1u << c, true, b.second);
    if (direct_lookup(b) != 0) fail("page b answered from the held result after its invalidation");
    serve_walk(b);

    // no mapping held for a dead access, then the page is mapped with no invalidation
    if (direct_lookup(d) != 0) fail("first lookup of page d hit");
    wait_walk();
    pulse(1u << c, 0, false, 0);
    answer(d, true);
    table_[c][d.second] = Trans{true, 0x0ab, true, true};
    if (direct_lookup(d) != 0) fail("page d answered from a walk of a dead access");
    serve_walk(d);

    if (ctx_->gotError()) fail("an assertion of the bound checker failed");
    return errors_;
  }

  int kills_ = 0, strays_ = 0, walks_ = 0, served_ = 0, hits_ = 0, misses_ = 0, nomaps_ = 0, overtaken_ = 0, reorders_ = 0;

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

  bool trace(uint64_t vpn) const {
    const char *t = getenv("TLB_TRACE");
    return t && strtoull(t, nullptr, 16) == vpn;
  }

  void clock() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++now_;
  }

  void idle_inputs() {
    top_->tlb_a_valid = 0;
    top_->tlb_w_valid = 0;
    top_->inval_valid = 0;
    top_->walk_rsp_valid = 0;
    top_->walk_req_ready = 0;
    top_->kill = 0;
  }

  void reset_cycles(int n) {
    for (int i = 0; i < n; ++i) {
      top_->rst_n = 0;
      idle_inputs();
      // a response during reset is ignored
      top_->walk_rsp_valid = rng_() % 2;
      top_->eval();
      clock();
    }
    top_->rst_n = 1;
    walks_out_.clear();
    model_.reset();
    for (int c = 0; c < kCtx; ++c)
      for (int p = 0; p < kPorts; ++p) {
        blocked_[c][p] = false;
        has_retry_[c][p] = false;
      }
  }

  void check_results() {
    for (int p = 0; p < kPorts; ++p) {
      bool done = p ? top_->tlb_w_done : top_->tlb_a_done;
      auto it = model_.pending.begin();
      while (it != model_.pending.end() && !(it->port == p && it->cycle + 1 == now_)) ++it;
      bool expected = it != model_.pending.end();
      if (done != expected) {
        fail("port %d done %d, lookup in the cycle before %d", p, done, expected);
        if (expected) model_.pending.erase(it);
        continue;
      }
      if (!done) continue;
      Model::Pending e = *it;
      model_.pending.erase(it);
      bool hit = p ? top_->tlb_w_hit : top_->tlb_a_hit;
      Trans got;
      got.present = p ? top_->tlb_w_map : top_->tlb_a_map;
      got.ppn = p ? top_->tlb_w_ppn : top_->tlb_a_ppn;
      got.read = p ? top_->tlb_w_read : top_->tlb_a_read;
      got.write = p ? top_->tlb_w_write : top_->tlb_a_write;
      Key key(e.ctx, e.vpn);
      if (trace(e.vpn))
        std::printf("%llu result p%d c%d %llx hit%d kind%d\n", (unsigned long long)now_, p, e.ctx,
                    (unsigned long long)e.vpn, hit, int(e.kind));

      if (!hit) {
        ++misses_;
        if (e.kind == Model::Pending::HIT || e.kind == Model::Pending::SERVED) {
          fail("port %d ctx %d vpn %llx: miss, expected %s (model holds %zu pages)", p, e.ctx,
               (unsigned long long)e.vpn, e.kind == Model::Pending::HIT ? "hit" : "the walk result",
               model_.cache.size());
        }
        // a page that could have been evicted leaves the model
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
        if (!got.present) ++nomaps_;
        if (e.kind == Model::Pending::SERVED) ++served_; else ++hits_;
      }
    }
  }

  // the first miss of a slot with no walk owed names the next walk
  void note_miss(const Model::Pending &e) {
    Model::Slot &s = model_.slot[e.ctx * kPorts + e.port];
    if (!s.busy) {
      s.busy = true;
      s.want_vpn = e.vpn;
      s.walking = false;
      s.overtaken = false;
      // a miss in the kill cycle belongs to a dead access
      s.drop = e.port == 0 && model_.killed_at(e.ctx, e.cycle);
    }
    if (!blocked_[e.ctx][e.port]) {
      blocked_[e.ctx][e.port] = true;
      blocked_since_[e.ctx][e.port] = now_;
      has_retry_[e.ctx][e.port] = true;
      retry_vpn_[e.ctx][e.port] = e.vpn;
    }
  }

  void cycle(bool traffic) {
    top_->eval();
    check_results();

    // a waiting access goes again after the walk-done pulse of its slot
    for (int c = 0; c < kCtx; ++c)
      for (int p = 0; p < kPorts; ++p) {
        unsigned pulse = p ? top_->tlb_w_walk_done : top_->tlb_a_walk_done;
        if (blocked_[c][p] && ((pulse >> c) & 1) && now_ > blocked_since_[c][p])
          blocked_[c][p] = false;
        if (blocked_[c][p] && now_ - blocked_since_[c][p] > kHangCycles) {
          fail("ctx %d port %d waits forever", c, p);
          blocked_[c][p] = false;
        }
      }

    // a request valid for the first time starts the walk's flight
    if (top_->walk_req_valid) {
      int tag = top_->walk_req_tag;
      uint64_t vpn = top_->walk_req_vpn;
      Model::Slot &s = model_.slot[tag];
      if (!s.walking) {
        if (!s.busy) {
          fail("walk for tag %d with no miss", tag);
        } else if (s.want_vpn != vpn) {
          fail("walk for tag %d names vpn %llx, the miss was %llx", tag, (unsigned long long)vpn,
               (unsigned long long)s.want_vpn);
        }
        s.walking = true;
        s.overtaken = false;
        if (trace(vpn)) std::printf("%llu walk tag%d %llx\n", (unsigned long long)now_, tag, (unsigned long long)vpn);
      }
    }

    // walker: responses in any order, one per cycle
    top_->walk_rsp_valid = 0;
    int respond_tag = -1;
    Trans respond_value;
    uint64_t respond_vpn = 0;
    size_t due = 0;
    for (const Walk &w : walks_out_) due += w.due <= now_;
    int pick = -1;
    for (size_t i = 0; i < walks_out_.size(); ++i) {
      if (walks_out_[i].due > now_) continue;
      // in reverse mode a walk waits for a younger one, up to a limit
      if (sc_.lifo && due < 2 && walks_out_[i].due + 20 > now_) continue;
      if (pick < 0 || (sc_.lifo ? walks_out_[i].order > walks_out_[pick].order : rng_() % 2 == 0))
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
      respond_value = t == table_[c].end() ? Trans() : t->second;
      respond_tag = w.tag;
      respond_vpn = w.vpn;
      top_->walk_rsp_valid = 1;
      top_->walk_rsp_tag = w.tag;
      top_->walk_rsp_ppn = respond_value.ppn;
      top_->walk_rsp_read = respond_value.read;
      top_->walk_rsp_write = respond_value.write;
      top_->walk_rsp_nomap = !respond_value.present;
      Model::Slot &s = model_.slot[w.tag];
      if (!s.walking) fail("walk response for tag %d that the model has not sent", w.tag);
      // the result is held for the slot's next lookup, this cycle's included,
      // unless a kill came while it was owed
      s.held = !s.drop;
      s.drop = false;
      s.held_vpn = w.vpn;
      s.held_cycle = now_;
      s.held_value = respond_value;
      s.busy = false;
      if (trace(w.vpn)) std::printf("%llu resp tag%d %llx present%d\n", (unsigned long long)now_, w.tag, (unsigned long long)w.vpn, respond_value.present);
    }

    // lookups, round robin over contexts that are not waiting
    top_->tlb_a_valid = 0;
    top_->tlb_w_valid = 0;
    for (int p = 0; p < kPorts; ++p) {
      if (!((sc_.port_mask >> p) & 1)) continue;
      bool want = traffic && int(rng_() % 100) < sc_.issue_pct;
      for (int k = 0; k < kCtx && (want || has_any_retry(p)); ++k) {
        int c = (turn_[p] + k) % kCtx;
        // an abandoned access leaves its walk behind, and the context goes on
        if (c < sc_.ctx_n && blocked_[c][p] && want && int(rng_() % 100) < sc_.stray_pct) {
          blocked_[c][p] = false;
          has_retry_[c][p] = false;
          ++strays_;
        }
        if (c >= sc_.ctx_n || blocked_[c][p]) continue;
        if (!want && !has_retry_[c][p]) continue;
        uint64_t vpn = has_retry_[c][p] ? retry_vpn_[c][p] : pages_[c][rng_() % pages_[c].size()];
        has_retry_[c][p] = false;
        if (p) {
          top_->tlb_w_valid = 1;
          top_->tlb_w_ctx = c;
          top_->tlb_w_vpn = vpn;
        } else {
          top_->tlb_a_valid = 1;
          top_->tlb_a_ctx = c;
          top_->tlb_a_vpn = vpn;
        }
        turn_[p] = (c + 1) % kCtx;
        model_.lookup(now_, p, c, vpn);
        if (trace(vpn)) std::printf("%llu lookup p%d c%d %llx\n", (unsigned long long)now_, p, c, (unsigned long long)vpn);
        break;
      }
    }

    // invalidations from the registers, some after a change of the table;
    // a lookup in the same cycle may still hit
    top_->inval_valid = 0;
    if (traffic && sc_.inv_pct && int(rng_() % 1000) < sc_.inv_pct) {
      unsigned mask = rng_() % 3 == 0 ? (rng_() & 15) : 1u << (rng_() % sc_.ctx_n);
      bool page = rng_() % 2;
      int c0 = rng_() % sc_.ctx_n;
      uint64_t vpn = pages_[c0][rng_() % pages_[c0].size()];
      if (int(rng_() % 100) < sc_.remap_pct) {
        for (int c = 0; c < kCtx; ++c) {
          if (!((mask >> c) & 1)) continue;
          if (page) {
            if (table_[c].count(vpn)) table_[c][vpn] = random_trans();
          } else {
            for (auto &kv : table_[c]) kv.second = random_trans();
          }
        }
      }
      top_->inval_valid = 1;
      top_->inval_ctx = mask;
      top_->inval_page = page;
      top_->inval_vpn = vpn;
      model_.invalidate(now_, mask, page, vpn);
      if (getenv("TLB_TRACE")) std::printf("%llu inv m%x page%d %llx\n", (unsigned long long)now_, mask, page, (unsigned long long)vpn);
    }

    // trap cancel: the context's waiting access on the access port is dead
    top_->kill = 0;
    if (traffic && sc_.kill_pm && int(rng_() % 1000) < sc_.kill_pm) {
      int c = rng_() % sc_.ctx_n;
      top_->kill = 1u << c;
      blocked_[c][0] = false;
      has_retry_[c][0] = false;
      ++kills_;
      model_.kill(now_, c);
    }

    // the response fills unless it has no mapping or an invalidation met it in flight
    if (respond_tag >= 0) {
      Model::Slot &s = model_.slot[respond_tag];
      if (s.overtaken) ++overtaken_;
      if (respond_value.present && !s.overtaken)
        model_.fill(now_, Key(respond_tag / kPorts, respond_vpn), respond_value);
      s.walking = false;
      s.overtaken = false;
    }

    top_->walk_req_ready = int(rng_() % 100) < sc_.ready_pct;
    top_->eval();

    if (top_->walk_req_valid && top_->walk_req_ready) {
      int tag = top_->walk_req_tag;
      ++walks_;
      uint64_t lat = sc_.lat_min + rng_() % (sc_.lat_max - sc_.lat_min + 1);
      walks_out_.push_back(Walk{tag, uint64_t(top_->walk_req_vpn), now_ + lat, order_++});
    }
    clock();
  }

  // one lookup on the access port, answered from the next cycle: 1 hit, 0 miss
  int direct_lookup(const Key &k) {
    top_->tlb_a_valid = 1;
    top_->tlb_a_ctx = k.first;
    top_->tlb_a_vpn = k.second;
    top_->tlb_w_valid = 0;
    top_->inval_valid = 0;
    top_->walk_rsp_valid = 0;
    top_->walk_req_ready = 0;
    top_->eval();
    clock();
    top_->tlb_a_valid = 0;
    top_->eval();
    int hit = top_->tlb_a_hit;
    if (hit && (top_->tlb_a_ppn != table_[k.first][k.second].ppn || !top_->tlb_a_map))
      fail("ctx %d vpn %llx: wrong translation", k.first, (unsigned long long)k.second);
    clock();
    return hit;
  }

  void wait_walk() {
    for (int i = 0; i < 20 && !top_->walk_req_valid; ++i) clock();
    if (!top_->walk_req_valid) fail("no walk request");
  }

  // one idle cycle with a kill or an invalidation
  void pulse(unsigned kill, unsigned inval_ctx, bool page, uint64_t vpn) {
    idle_inputs();
    top_->kill = kill;
    top_->inval_valid = inval_ctx != 0;
    top_->inval_ctx = inval_ctx;
    top_->inval_page = page;
    top_->inval_vpn = vpn;
    top_->eval();
    clock();
    idle_inputs();
    top_->eval();
  }

  // takes the walk request of a miss, answers it, and looks up again so the
  // held result is used and the page is cached
  void serve_walk(const Key &k) {
    for (int i = 0; i < 20 && !top_->walk_req_valid; ++i) clock();
    if (!top_->walk_req_valid || top_->walk_req_vpn != k.second) {
      fail("no walk for vpn %llx", (unsigned long long)k.second);
      return;
    }
    answer(k, false);
    if (direct_lookup(k) != 1) fail("walk result of vpn %llx not served", (unsigned long long)k.second);
  }

  void answer(const Key &k, bool nomap) {
    int tag = top_->walk_req_tag;
    top_->walk_req_ready = 1;
    top_->eval();
    clock();
    top_->walk_req_ready = 0;
    const Trans &t = table_[k.first][k.second];
    top_->walk_rsp_valid = 1;
    top_->walk_rsp_tag = tag;
    top_->walk_rsp_ppn = t.ppn;
    top_->walk_rsp_read = t.read;
    top_->walk_rsp_write = t.write;
    top_->walk_rsp_nomap = nomap;
    top_->eval();
    clock();
    top_->walk_rsp_valid = 0;
    top_->eval();
  }

  // a lookup that missed while checking the list started a walk; it is answered
  // with no mapping, so nothing is filled and nothing else is evicted
  void serve_walk_if_any() {
    for (int i = 0; i < 4 && !top_->walk_req_valid; ++i) clock();
    if (!top_->walk_req_valid) return;
    answer(Key(top_->walk_req_tag >> 1, top_->walk_req_vpn), true);
  }

  bool has_any_retry(int p) const {
    for (int c = 0; c < kCtx; ++c)
      if (has_retry_[c][p] && !blocked_[c][p]) return true;
    return false;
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
  s.stray_pct = 5;
  list.push_back(s);

  s = Scenario();
  s.name = "abandoned_walks";
  s.pages = 3;
  s.ctx_n = 2;
  s.stray_pct = 30;
  s.issue_pct = 90;
  s.lat_min = 1;
  s.lat_max = 8;
  s.cycles = 8000;
  s.nomap_pct = 20;
  s.inv_pct = 20;
  s.remap_pct = 50;
  list.push_back(s);

  s = Scenario();
  s.name = "kills_and_invalidations";
  s.pages = 4;
  s.ctx_n = 2;
  s.issue_pct = 90;
  s.lat_min = 4;
  s.lat_max = 30;
  s.nomap_pct = 30;
  s.inv_pct = 30;
  s.remap_pct = 70;
  s.kill_pm = 30;
  s.cycles = 12000;
  list.push_back(s);

  s = list[list.size() - 3];
  s.stray_pct = 5;
  s.name = "reset_in_traffic";
  s.reset_pm = 4;
  s.cycles = 10000;
  list.push_back(s);

  int passed = 0, failed = 0;
  uint32_t seed = 1;
  for (const Scenario &sc : list) {
    Bench bench(sc, seed++);
    int errors = bench.run();
    std::printf("%s %s: %d kills, %d abandoned, %d walks, %d hits, %d served, %d misses, %d faults, %d overtaken, %d reordered\n",
                errors ? "FAIL" : "PASS", sc.name.c_str(), bench.kills_, bench.strays_, bench.walks_, bench.hits_, bench.served_,
                bench.misses_, bench.nomaps_, bench.overtaken_, bench.reorders_);
    errors ? ++failed : ++passed;
  }
  {
    Scenario k;
    k.name = "recent_page_kept";
    Bench bench(k, seed++);
    int errors = bench.recent_page_kept(200);
    std::printf("%s %s\n", errors ? "FAIL" : "PASS", k.name.c_str());
    errors ? ++failed : ++passed;
  }
  {
    Scenario k;
    k.name = "held_result_dropped";
    Bench bench(k, seed++);
    int errors = bench.held_result_dropped();
    std::printf("%s %s\n", errors ? "FAIL" : "PASS", k.name.c_str());
    errors ? ++failed : ++passed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
