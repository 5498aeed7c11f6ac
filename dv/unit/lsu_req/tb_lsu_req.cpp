#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vjv_lsu_req.h"
#include "verilated.h"

namespace {

constexpr int kCtx = 4;
constexpr int kDepth = 8;
constexpr int kAfullCount = 5;
constexpr int kReqW = 93;

// request fields in the order of the request word
struct Req {
  unsigned kind, mode, size, live, tag;
  uint64_t base;
  uint32_t stride;
  bool operator==(const Req &o) const {
    return kind == o.kind && mode == o.mode && size == o.size && live == o.live && tag == o.tag &&
           base == o.base && stride == o.stride;
  }
};

// decode written from the opcode table: LD and ST are unit stride with 16-bit
// elements, 8 to 15 carry store, indexed and word in bits 1, 2 and 0
Req decode(unsigned opcode, unsigned tag, uint64_t base, uint32_t stride, unsigned mark) {
  Req r;
  if (opcode == 6 || opcode == 7) {
    r.kind = opcode == 7;
    r.mode = 0;
    r.size = 0;
  } else {
    r.kind = (opcode >> 1) & 1;
    r.mode = (opcode >> 2) & 1 ? 2 : 1;
    r.size = opcode & 1;
  }
  r.live = mark == 0;
  r.tag = tag;
  r.base = base;
  r.stride = stride;
  return r;
}

uint64_t field(const VlWide<12> &w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) v |= uint64_t((w[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) << i;
  return v;
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    vctx_ = std::make_unique<VerilatedContext>();
    vctx_->randReset(2);
    vctx_->randSeed(int(seed));
    vctx_->fatalOnError(false);
    top_ = std::make_unique<Vjv_lsu_req>(vctx_.get());
  }

  int run(const std::string &name, int cycles, int write_pct, int pop_pct, int trap_pm,
          bool break_contract, int reset_pm) {
    name_ = name;
    reset(3);
    for (int i = 0; i < cycles; ++i) {
      if (reset_pm && int(rng_() % 1000) < reset_pm) reset(1 + rng_() % 2);
      cycle(write_pct, pop_pct, trap_pm, break_contract);
    }
    if (vctx_->gotError()) fail("an assertion of the bound checker failed");
    return errors_;
  }

  int overflows_ = 0, kills_ = 0, writes_ = 0, indexed_ = 0;

 private:
  template <typename... A>
  void fail(const char *fmt, A... a) {
    if (errors_ < 15) {
      std::printf("  [%s cycle %llu] ", name_.c_str(), (unsigned long long)now_);
      std::printf(fmt, a...);
      std::printf("\n");
    }
    ++errors_;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++now_;
  }

  void reset(int n) {
    top_->rst_n = 0;
    top_->req_wr_en = 0;
    top_->head_pop = 0;
    top_->trap_valid = 0;
    top_->trap_ack = 0;
    for (int i = 0; i < n; ++i) {
      top_->eval();
      for (int c = 0; c < kCtx; ++c) {
        if (!((top_->req_afull >> c) & 1) || !((top_->req_full >> c) & 1))
          fail("ctx %d: afull or full low in reset", c);
      }
      tick();
    }
    top_->rst_n = 1;
    for (int c = 0; c < kCtx; ++c) {
      queue_[c].clear();
      trap_[c] = false;
      prev_trap_[c] = false;
      prev_ack_[c] = false;
      kill_due_[c] = false;
      overflow_due_[c] = false;
      index_due_[c] = false;
      writes_since_afull_[c] = 0;
      trap_len_[c] = 0;
    }
  }

  void cycle(int write_pct, int pop_pct, int trap_pm, bool break_contract) {
    top_->eval();

    // outputs of this cycle against the model
    unsigned kill = top_->kill;
    for (int c = 0; c < kCtx; ++c) {
      // the head already shows the kill of its cycle
      if (kill_due_[c]) {
        ++kills_;
        for (auto &r : queue_[c]) r.live = 0;
      }
      int count = int(queue_[c].size());
      if (((top_->req_afull >> c) & 1) != (count >= kAfullCount)) fail("ctx %d: afull at %d", c, count);
      if (((top_->req_full >> c) & 1) != (count == kDepth)) fail("ctx %d: full at %d", c, count);
      if (((top_->req_idle >> c) & 1) != (count == 0)) fail("ctx %d: idle at %d", c, count);
      if (((top_->head_valid >> c) & 1) != (count != 0)) fail("ctx %d: head valid at %d", c, count);
      if (((kill >> c) & 1) != kill_due_[c]) fail("ctx %d: kill %d, expected %d", c, (kill >> c) & 1, kill_due_[c]);
      if (((top_->err_overflow >> c) & 1) != overflow_due_[c]) fail("ctx %d: overflow pulse", c);
      if (((top_->index_wr >> c) & 1) != index_due_[c])
        fail("ctx %d: index_wr %d, expected %d", c, (top_->index_wr >> c) & 1, index_due_[c]);
      if (index_due_[c] && (((top_->index_wr_word >> c) & 1) != index_word_[c] ||
                            ((top_->index_wr_live >> c) & 1) != index_live_[c]))
        fail("ctx %d: index_wr word %d live %d, expected %d %d", c, (top_->index_wr_word >> c) & 1,
             (top_->index_wr_live >> c) & 1, index_word_[c], index_live_[c]);
      if (count) {
        const VlWide<12> &w = top_->head_req;
        int base = c * kReqW;
        Req got{unsigned(field(w, base + 0, 1)), unsigned(field(w, base + 1, 2)),
                unsigned(field(w, base + 3, 1)), unsigned(field(w, base + 4, 1)),
                unsigned(field(w, base + 5, 8)), field(w, base + 13, 48),
                uint32_t(field(w, base + 61, 32))};
        if (!(got == queue_[c].front()))
          fail("ctx %d: head kind %u mode %u size %u live %u tag %u, expected %u %u %u %u %u", c,
               got.kind, got.mode, got.size, got.live, got.tag, queue_[c].front().kind,
               queue_[c].front().mode, queue_[c].front().size, queue_[c].front().live,
               queue_[c].front().tag);
      }
    }

    // stimulus
    unsigned wr = 0, pop = 0, trap = 0, ack = 0;
    for (int c = 0; c < kCtx; ++c) {
      if (!queue_[c].empty() && int(rng_() % 100) < pop_pct) pop |= 1u << c;
      bool afull = (top_->req_afull >> c) & 1;
      if (!afull) writes_since_afull_[c] = 0;
      bool allowed = !afull || writes_since_afull_[c] < 3 || break_contract;
      if (allowed && int(rng_() % 100) < write_pct) {
        wr |= 1u << c;
        if (afull) ++writes_since_afull_[c];
        unsigned opc = (rng_() % 2) ? 6 + rng_() % 2 : 8 + rng_() % 8;
        unsigned tag = rng_() & 0xff;
        uint64_t base = ((uint64_t(rng_()) << 32) | rng_()) & 0xffffffffffffull;
        uint32_t stride = rng_();
        unsigned mark = rng_() % 4 ? 0 : rng_() % 4;
        set_op(c, opc, tag, base, stride, mark);
        ++writes_;
        full_before_[c] = queue_[c].size() == size_t(kDepth);
        pending_[c] = decode(opc, tag, base, stride, mark);
        // LDX and STX owe an index packet whatever their mark
        pending_indexed_[c] = opc >= 8 && ((opc >> 2) & 1);
        pending_word_[c] = opc & 1;
      }

      // trap records: valid held a few cycles, acknowledged at the end,
      // sometimes followed at once by the next record
      if (trap_[c]) {
        trap |= 1u << c;
        if (--trap_len_[c] == 0) {
          ack |= 1u << c;
          trap_[c] = rng_() % 3 == 0;
          trap_len_[c] = 1 + rng_() % 4;
        }
      } else if (int(rng_() % 1000) < trap_pm) {
        trap_[c] = true;
        trap_len_[c] = 1 + rng_() % 4;
        trap |= 1u << c;
      }
    }
    top_->req_wr_en = wr;
    top_->head_pop = pop;
    top_->trap_valid = trap;
    top_->trap_ack = ack;
    top_->eval();

    for (int c = 0; c < kCtx; ++c) {
      bool write = (wr >> c) & 1;
      overflow_due_[c] = write && full_before_[c];
      if (overflow_due_[c]) ++overflows_;
      if ((pop >> c) & 1) queue_[c].pop_front();
      if (write && !full_before_[c]) queue_[c].push_back(pending_[c]);
      index_due_[c] = write && !full_before_[c] && pending_indexed_[c];
      index_word_[c] = pending_word_[c];
      index_live_[c] = pending_[c].live;
      if (index_due_[c]) ++indexed_;
      bool tv = (trap >> c) & 1;
      kill_due_[c] = tv && (!prev_trap_[c] || prev_ack_[c]);
      prev_trap_[c] = tv;
      prev_ack_[c] = (ack >> c) & 1;
    }
    tick();
  }

  void set_op(int c, unsigned opc, unsigned tag, uint64_t base, uint32_t stride, unsigned mark) {
    top_->req_opcode = (top_->req_opcode & ~(0x1fu << (5 * c))) | (opc << (5 * c));
    top_->req_tag = (top_->req_tag & ~(0xffu << (8 * c))) | (tag << (8 * c));
    top_->req_mark = (top_->req_mark & ~(3u << (2 * c))) | (mark << (2 * c));
    for (int i = 0; i < 48; ++i) {
      int bit = c * 48 + i;
      top_->req_base[bit / 32] = (top_->req_base[bit / 32] & ~(1u << (bit % 32))) |
                                 (uint32_t((base >> i) & 1) << (bit % 32));
    }
    top_->req_stride[c] = stride;
  }

  std::string name_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> vctx_;
  std::unique_ptr<Vjv_lsu_req> top_;
  std::deque<Req> queue_[kCtx];
  bool trap_[kCtx] = {}, prev_trap_[kCtx] = {}, prev_ack_[kCtx] = {};
  bool kill_due_[kCtx] = {}, overflow_due_[kCtx] = {}, full_before_[kCtx] = {};
  bool index_due_[kCtx] = {}, index_word_[kCtx] = {}, index_live_[kCtx] = {};
  bool pending_indexed_[kCtx] = {}, pending_word_[kCtx] = {};
  Req pending_[kCtx] = {};
  int writes_since_afull_[kCtx] = {};
  int trap_len_[kCtx] = {};
  uint64_t now_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char *name;
    int cycles, write_pct, pop_pct, trap_pm;
    bool break_contract;
    int reset_pm;
  } cases[] = {
      {"contract_kept", 20000, 60, 30, 0, false, 0},
      {"contract_broken", 20000, 80, 20, 0, true, 0},
      {"traps", 20000, 50, 40, 30, false, 0},
      {"reset_in_traffic", 20000, 60, 40, 20, true, 3},
  };
  int passed = 0, failed = 0;
  uint32_t seed = 21;
  for (const Case &k : cases) {
    Bench bench(seed++);
    int errors = bench.run(k.name, k.cycles, k.write_pct, k.pop_pct, k.trap_pm, k.break_contract,
                           k.reset_pm);
    std::printf("%s %s: %d writes, %d indexed, %d overflows, %d kills\n", errors ? "FAIL" : "PASS",
                k.name, bench.writes_, bench.indexed_, bench.overflows_, bench.kills_);
    errors ? ++failed : ++passed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
