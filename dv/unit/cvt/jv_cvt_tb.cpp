#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vjv_cvt_tb.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 16;
constexpr int kContexts = 4;
constexpr int kModes = 5;
constexpr int kGroupWords = 16;
constexpr int kKindNarrow = 0;
constexpr int kKindWiden = 1;
constexpr int kKindMove = 2;
constexpr int kFlagOf = 1 << 2;
constexpr int kPorts = 8;
constexpr int kRows = 40;
constexpr int kRowBits = 6;
constexpr int kHalfWords = 8;
constexpr int kRamRows = 16;
constexpr int kRamWords = 4;
constexpr uint64_t kCycles = 100000;
constexpr int kReportLimit = 10;
constexpr int kAssertLimit = 20;

struct Vector {
  uint32_t in;
  uint32_t out;
  uint8_t flags;
  bool used;
};

// narrow vectors per rounding mode, widening vectors, and a sweep cursor each
struct Pool {
  std::vector<Vector> vectors;
  std::vector<size_t> overflow;
  size_t cursor = 0;
};

struct Group {
  uint64_t cycle;
  bool alive;
  uint32_t tag;
  int kind;
  uint32_t result[kGroupWords];
  uint8_t flags;
  bool ovf;
  int ovf_lane;
};

struct ReadCheck {
  bool issued = false;
  bool pending = false;
  int row = 0;
  uint32_t data[kHalfWords];
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), top_(new Vjv_cvt_tb{context}), rng_(seed) {}

  bool load(const char* path);
  int run();

 private:
  uint32_t rand32() { return static_cast<uint32_t>(rng_()); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int pick(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng_); }

  void fail(const char* what, uint64_t cycle, const std::string& detail) {
    if (failed_ < kReportLimit) std::printf("FAIL cycle %llu %s: %s\n", (unsigned long long)cycle, what, detail.c_str());
    ++failed_;
  }

  Vector& take(Pool& pool, bool overflow_heavy);
  Group make_group(uint64_t cycle);
  void drive_cvt(uint64_t cycle);
  void check_cvt(uint64_t cycle);
  void drive_vrf(uint64_t cycle);
  void check_vrf(uint64_t cycle);
  void commit_vrf();
  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }

  VerilatedContext* context_;
  std::unique_ptr<Vjv_cvt_tb> top_;
  std::mt19937_64 rng_;
  Pool narrow_[kModes];
  Pool widen_;
  std::deque<Group> inflight_;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;

  // traffic shape
  double density_ = 1.0;
  double flush_rate_ = 0.0;
  int reset_left_ = 0;
  bool was_reset_ = true;
  uint64_t delivered_ = 0;
  uint64_t dropped_ = 0;
  uint64_t overflow_groups_ = 0;
  uint64_t resets_ = 0;

  // register file shadow
  uint32_t vrf_[kPorts][kRows][kHalfWords];
  bool vrf_known_[kPorts][kRows] = {};
  ReadCheck vrf_read_[kPorts];
  uint32_t vrf_last_[kPorts][kHalfWords] = {};
  int vrf_write_row_[kPorts];
  bool vrf_write_[kPorts];
  uint32_t ram_[kRamRows][kRamWords];
  bool ram_known_[kRamRows] = {};
  ReadCheck ram_read_;
  bool ram_write_ = false;
  int ram_write_row_ = 0;
};

bool Bench::load(const char* path) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string kind;
    int mode;
    int corner;
    std::string in, out, flags;
    if (!(fields >> kind >> mode >> in >> out >> flags >> corner)) return false;
    Vector vector{static_cast<uint32_t>(std::stoul(in, nullptr, 16)),
                  static_cast<uint32_t>(std::stoul(out, nullptr, 16)),
                  static_cast<uint8_t>(std::stoul(flags, nullptr, 16)), false};
    Pool& pool = kind == "N" ? narrow_[mode] : widen_;
    if (vector.flags & kFlagOf) pool.overflow.push_back(pool.vectors.size());
    pool.vectors.push_back(vector);
  }
  for (Pool* pool : {&narrow_[0], &narrow_[1], &narrow_[2], &narrow_[3], &narrow_[4], &widen_}) {
    if (pool->vectors.empty()) return false;
    std::shuffle(pool->vectors.begin(), pool->vectors.end(), rng_);
    pool->overflow.clear();
    for (size_t i = 0; i < pool->vectors.size(); ++i)
      if (pool->vectors[i].flags & kFlagOf) pool->overflow.push_back(i);
  }
  return true;
}

// sweep every vector in turn; overflow-heavy groups mix in extra overflows
Vector& Bench::take(Pool& pool, bool overflow_heavy) {
  if (overflow_heavy && !pool.overflow.empty() && chance(0.3))
    return pool.vectors[pool.overflow[pick(static_cast<int>(pool.overflow.size()))]];
  Vector& vector = pool.vectors[pool.cursor];
  pool.cursor = (pool.cursor + 1) % pool.vectors.size();
  vector.used = true;
  return vector;
}

Group Bench::make_group(uint64_t cycle) {
  Group group{};
  group.cycle = cycle;
  int context = pick(kContexts);
  group.tag = (rand32() & 0x7ffc) | static_cast<uint32_t>(context);
  int roll = pick(100);
  group.kind = roll < 55 ? kKindNarrow : roll < 85 ? kKindWiden : kKindMove;
  int rm = group.kind == kKindNarrow ? pick(kModes) : pick(8);
  group.ovf_lane = -1;
  uint32_t data[kGroupWords];
  for (uint32_t& word : data) word = rand32();

  if (group.kind == kKindNarrow) {
    bool heavy = chance(0.2);
    for (int lane = 0; lane < kLanes; ++lane) {
      Vector& vector = take(narrow_[rm], heavy);
      data[lane] = vector.in;
      group.result[lane / 2] |= vector.out << (16 * (lane % 2));
      group.flags |= vector.flags;
      if ((vector.flags & kFlagOf) && group.ovf_lane < 0) group.ovf_lane = lane;
    }
  } else if (group.kind == kKindWiden) {
    for (int lane = 0; lane < kLanes; ++lane) {
      Vector& vector = take(widen_, false);
      data[lane / 2] = (data[lane / 2] & ~(0xffffu << (16 * (lane % 2)))) | (vector.in << (16 * (lane % 2)));
      group.result[lane] = vector.out;
      group.flags |= vector.flags;
    }
  } else {
    std::memcpy(group.result, data, sizeof(data));
  }
  group.ovf = group.ovf_lane >= 0;
  overflow_groups_ += group.ovf;

  top_->cvt_in_tag = group.tag;
  top_->cvt_in_kind = group.kind;
  top_->cvt_in_rm = rm;
  for (int word = 0; word < kGroupWords; ++word) top_->cvt_in_data[word] = data[word];
  return group;
}

void Bench::drive_cvt(uint64_t cycle) {
  // traffic phases: gaps, back-to-back, flush storms
  if (cycle % 2000 == 0) {
    const double densities[] = {1.0, 0.8, 0.5, 0.2};
    const double flush_rates[] = {0.0, 0.01, 0.05, 0.3};
    density_ = densities[pick(4)];
    flush_rate_ = flush_rates[pick(4)];
  }
  if (cycle < 3) {
    reset_left_ = 3 - static_cast<int>(cycle);
  } else if (reset_left_ == 0 && chance(1.0 / 5000)) {
    reset_left_ = 1 + pick(4);
    ++resets_;
  }
  bool reset = reset_left_ > 0;
  if (reset) --reset_left_;
  top_->rst_n = !reset;

  uint32_t flush = 0;
  for (int context = 0; context < kContexts; ++context)
    if (chance(flush_rate_)) flush |= 1u << context;
  top_->cvt_flush = flush;

  // an access in the first cycle after every reset
  bool valid = (was_reset_ && !reset) || chance(density_);
  was_reset_ = reset;
  top_->cvt_in_valid = valid;
  if (valid) {
    Group group = make_group(cycle);
    group.alive = !reset && !(flush >> (group.tag & 3) & 1);
    inflight_.push_back(group);
  } else {
    top_->cvt_in_tag = rand32() & 0x7fff;
    top_->cvt_in_kind = pick(3);
    top_->cvt_in_rm = pick(8);
  }
}

void Bench::check_cvt(uint64_t cycle) {
  bool reset = !top_->rst_n;
  uint32_t flush = top_->cvt_flush;
  for (Group& group : inflight_)
    if (group.cycle < cycle && (reset || (flush >> (group.tag & 3) & 1))) group.alive = false;

  bool expected = false;
  if (!inflight_.empty() && inflight_.front().cycle + 2 == cycle) {
    Group group = inflight_.front();
    inflight_.pop_front();
    expected = group.alive;
    if (!group.alive) {
      ++dropped_;
      if (top_->cvt_out_valid) {
        fail("cvt", cycle, "dropped group delivered");
      } else {
        ++passed_;
      }
      return;
    }
    ++delivered_;
    char detail[256] = "";
    if (!top_->cvt_out_valid) {
      std::snprintf(detail, sizeof(detail), "group tag %04x missing", group.tag);
      fail("cvt", cycle, detail);
      return;
    }
    bool good = top_->cvt_out_tag == group.tag && top_->cvt_out_kind == group.kind &&
                top_->cvt_out_flags == group.flags && top_->cvt_out_ovf == group.ovf &&
                (!group.ovf || top_->cvt_out_ovf_lane == group.ovf_lane);
    for (int word = 0; word < kGroupWords; ++word)
      if (top_->cvt_out_result[word] != group.result[word]) {
        std::snprintf(detail, sizeof(detail), "kind %d word %d got %08x want %08x", group.kind, word,
                      top_->cvt_out_result[word], group.result[word]);
        good = false;
        break;
      }
    if (good) {
      ++passed_;
    } else {
      std::snprintf(detail + std::strlen(detail), sizeof(detail) - std::strlen(detail),
                    " tag %04x/%04x kind %d/%d flags %02x/%02x ovf %d/%d lane %d/%d", top_->cvt_out_tag,
                    group.tag, top_->cvt_out_kind, group.kind, top_->cvt_out_flags, group.flags,
                    top_->cvt_out_ovf, group.ovf, top_->cvt_out_ovf_lane, group.ovf_lane);
      fail("cvt", cycle, detail);
    }
  }
  if (!expected && top_->cvt_out_valid) fail("cvt", cycle, "unexpected out_valid");
}

void Bench::drive_vrf(uint64_t cycle) {
  // fill every row first, then random traffic, at times on four hot rows
  bool fill = cycle < kRows;
  int span = (cycle / 3000) % 3 == 1 ? 4 : kRows;
  uint32_t rd_en = 0;
  uint32_t wr_en = 0;
  uint64_t rd_row = 0;
  uint64_t wr_row = 0;
  for (int port = 0; port < kPorts; ++port) {
    bool read = !fill && chance(0.7);
    int read_row = pick(span);
    bool write = fill || chance(0.7);
    int write_row = fill ? static_cast<int>(cycle) : pick(span);
    if (read && write && read_row == write_row) write_row = (write_row + 1 + pick(span - 1)) % span;
    rd_en |= read << port;
    wr_en |= write << port;
    rd_row |= static_cast<uint64_t>(read_row) << (kRowBits * port);
    wr_row |= static_cast<uint64_t>(write_row) << (kRowBits * port);
    for (int word = 0; word < kHalfWords; ++word) top_->vrf_wr_data[port * kHalfWords + word] = rand32();
    vrf_write_[port] = write;
    vrf_write_row_[port] = write_row;
    vrf_read_[port].issued = read;
    vrf_read_[port].pending = read && vrf_known_[port][read_row];
    vrf_read_[port].row = read_row;
    if (vrf_read_[port].pending) std::memcpy(vrf_read_[port].data, vrf_[port][read_row], sizeof(vrf_[0][0]));
  }
  top_->vrf_rd_en = rd_en;
  top_->vrf_wr_en = wr_en;
  top_->vrf_rd_row = rd_row;
  top_->vrf_wr_row = wr_row;

  bool read = !fill && chance(0.7);
  int read_row = pick(kRamRows);
  ram_write_ = fill || chance(0.7);
  ram_write_row_ = fill ? static_cast<int>(cycle % kRamRows) : pick(kRamRows);
  if (read && ram_write_ && read_row == ram_write_row_) ram_write_row_ = (ram_write_row_ + 1) % kRamRows;
  top_->ram_rd_en = read;
  top_->ram_rd_addr = read_row;
  top_->ram_wr_en = ram_write_;
  top_->ram_wr_addr = ram_write_row_;
  for (int word = 0; word < kRamWords; ++word) top_->ram_wr_data[word] = rand32();
  ram_read_.issued = read;
  ram_read_.pending = read && ram_known_[read_row];
  ram_read_.row = read_row;
  if (ram_read_.pending) std::memcpy(ram_read_.data, ram_[read_row], sizeof(ram_[0]));
}

// reads issued last cycle; the pending flags still hold last cycle's reads here
void Bench::check_vrf(uint64_t cycle) {
  char detail[128];
  for (int port = 0; port < kPorts; ++port) {
    // the macro holds its output while no read is issued
    bool held = true;
    for (int word = 0; word < kHalfWords; ++word) {
      held &= top_->vrf_rd_data[port * kHalfWords + word] == vrf_last_[port][word];
      vrf_last_[port][word] = top_->vrf_rd_data[port * kHalfWords + word];
    }
    if (cycle > 1 && !vrf_read_[port].issued) {
      if (held) {
        ++passed_;
      } else {
        std::snprintf(detail, sizeof(detail), "port %d output changed without a read", port);
        fail("vrf", cycle, detail);
      }
    }
    if (!vrf_read_[port].pending) continue;
    bool good = true;
    for (int word = 0; word < kHalfWords; ++word)
      good &= top_->vrf_rd_data[port * kHalfWords + word] == vrf_read_[port].data[word];
    if (good) {
      ++passed_;
    } else {
      std::snprintf(detail, sizeof(detail), "port %d row %d", port, vrf_read_[port].row);
      fail("vrf", cycle, detail);
    }
  }
  if (ram_read_.pending) {
    bool good = true;
    for (int word = 0; word < kRamWords; ++word) good &= top_->ram_rd_data[word] == ram_read_.data[word];
    if (good) {
      ++passed_;
    } else {
      std::snprintf(detail, sizeof(detail), "row %d", ram_read_.row);
      fail("ram", cycle, detail);
    }
  }
}

void Bench::commit_vrf() {
  for (int port = 0; port < kPorts; ++port) {
    if (!vrf_write_[port]) continue;
    for (int word = 0; word < kHalfWords; ++word)
      vrf_[port][vrf_write_row_[port]][word] = top_->vrf_wr_data[port * kHalfWords + word];
    vrf_known_[port][vrf_write_row_[port]] = true;
  }
  if (ram_write_) {
    for (int word = 0; word < kRamWords; ++word) ram_[ram_write_row_][word] = top_->ram_wr_data[word];
    ram_known_[ram_write_row_] = true;
  }
}

int Bench::run() {
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  for (uint64_t cycle = 0; cycle < kCycles; ++cycle) {
    // last cycle's reads are checked against the outputs before this
    // cycle's inputs are applied, because rd_data only changes at the edge
    top_->eval();
    check_vrf(cycle);
    drive_cvt(cycle);
    drive_vrf(cycle);
    top_->eval();
    check_cvt(cycle);
    tick();
    commit_vrf();
  }

  size_t unused = 0;
  for (Pool* pool : {&narrow_[0], &narrow_[1], &narrow_[2], &narrow_[3], &narrow_[4], &widen_})
    for (const Vector& vector : pool->vectors) unused += !vector.used;
  if (unused) {
    fail("coverage", kCycles, std::to_string(unused) + " reference vectors never applied");
  } else {
    ++passed_;
  }
  // checker assertions that fired without stopping the run
  failed_ += context_->errorCount();
  std::printf("cvt groups: %llu delivered, %llu dropped, %llu with overflow, %llu resets in traffic\n",
              (unsigned long long)delivered_, (unsigned long long)dropped_, (unsigned long long)overflow_groups_,
              (unsigned long long)resets_);
  std::printf("%llu passed, %llu failed\n", (unsigned long long)passed_, (unsigned long long)failed_);
  return failed_ ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(kAssertLimit);
  const char* vectors = nullptr;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) {
      seed = std::strtoull(argv[i] + 6, nullptr, 0);
    } else if (argv[i][0] != '+') {
      vectors = argv[i];
    }
  }
  Bench bench(context.get(), seed);
  if (!vectors || !bench.load(vectors)) {
    std::printf("cannot read reference vectors\n0 passed, 1 failed\n");
    return 1;
  }
  return bench.run();
}
