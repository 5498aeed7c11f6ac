#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vjv_fma.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 16;
constexpr int kContexts = 4;
constexpr int kLatency = 5;
constexpr int kFlagOf = 1 << 2;
constexpr int kCtxBits = 2;
constexpr int kSeqMask = (1 << 13) - 1;
constexpr double kSendRate = 0.7;
constexpr double kFlushRate = 0.03;
constexpr int kResetLength = 3;
constexpr int kReportLimit = 12;
constexpr uint64_t kCycleLimit = 400000;

struct Lane {
  uint32_t a, b, c, result;
  uint8_t flags;
};

struct Group {
  int rm;
  Lane lanes[kLanes];
  uint8_t flags;
  bool ovf;
  int ovf_lane;
  bool mark;
};

struct Flight {
  size_t group;
  uint32_t tag;
  uint64_t cycle;
  bool killed;
};

// exponent field as the lane receives it, a zero field counted as one
unsigned Field(uint32_t bits) {
  const unsigned field = (bits >> 23) & 0xFF;
  return field == 0 ? 1 : field;
}

// the early overflow test of the specification, written from its text
bool SpecMark(const Lane& lane) { return Field(lane.a) + Field(lane.b) >= 380 || Field(lane.c) >= 254; }

std::vector<Group> LoadGroups(const char* path) {
  std::ifstream in(path);
  std::vector<Group> groups;
  std::string line;
  Group group{};
  int lane = 0;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    unsigned rm, a, b, c, result, flags;
    fields >> std::dec >> rm >> std::hex >> a >> b >> c >> result >> flags;
    if (fields.fail()) {
      std::fprintf(stderr, "bad vector line: %s\n", line.c_str());
      std::exit(2);
    }
    if (lane == 0) {
      group = Group{};
      group.rm = static_cast<int>(rm);
    } else if (group.rm != static_cast<int>(rm)) {
      std::fprintf(stderr, "rounding mode changes inside a group: %s\n", line.c_str());
      std::exit(2);
    }
    group.lanes[lane] = Lane{a, b, c, result, static_cast<uint8_t>(flags)};
    group.flags |= static_cast<uint8_t>(flags);
    group.mark |= SpecMark(group.lanes[lane]);
    if ((flags & kFlagOf) && !group.ovf) {
      group.ovf = true;
      group.ovf_lane = lane;
    }
    if (++lane == kLanes) {
      groups.push_back(group);
      lane = 0;
    }
  }
  if (lane != 0 || groups.empty()) {
    std::fprintf(stderr, "vector file %s is empty or ends inside a group\n", path);
    std::exit(2);
  }
  return groups;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* path = nullptr;
  unsigned seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) {
      seed = static_cast<unsigned>(std::stoul(arg.substr(6)));
    } else if (arg[0] != '+') {
      path = argv[i];
    }
  }
  if (!path) {
    std::fprintf(stderr, "usage: %s [+seed=N] vectors.txt\n", argv[0]);
    return 2;
  }

  const std::vector<Group> groups = LoadGroups(path);
  auto top = std::make_unique<Vjv_fma>(context.get());
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> chance(0.0, 1.0);

  std::deque<size_t> pending;
  for (size_t i = 0; i < groups.size(); ++i) pending.push_back(i);
  std::deque<Flight> flights;

  uint64_t passed = 0;
  uint64_t failed = 0;
  uint64_t flushed = 0;
  uint64_t resets = 0;
  uint64_t entered_groups = 0;
  uint64_t marked_groups = 0;
  uint64_t overflow_groups = 0;
  uint64_t false_marked_groups = 0;
  uint64_t missed_groups = 0;
  int reports = 0;
  auto fail = [&](const char* what, uint64_t cycle, const std::string& detail) {
    ++failed;
    if (reports++ < kReportLimit) {
      std::printf("FAIL cycle %llu %s %s\n", static_cast<unsigned long long>(cycle), what,
                  detail.c_str());
    }
  };
  auto check = [&](bool ok, const char* what, uint64_t cycle, const std::string& detail) {
    if (ok) {
      ++passed;
    } else {
      fail(what, cycle, detail);
    }
  };

  // mid-traffic resets at two fixed points, the first group right after each
  const size_t reset_points[] = {groups.size() / 3, 2 * groups.size() / 3};
  size_t next_reset = 0;
  int reset_left = 4;
  uint32_t flush_prev = 0;
  uint32_t seq = 0;
  uint64_t cycle = 0;
  bool first_after_reset = false;
  // the group that entered in the previous cycle, for its mark
  bool entered_prev = false;
  size_t entered_group = 0;

  top->clk = 0;
  while ((!pending.empty() || !flights.empty() || reset_left > 0) && cycle < kCycleLimit) {
    if (reset_left == 0 && next_reset < 2 && pending.size() <= groups.size() - reset_points[next_reset]) {
      reset_left = kResetLength;
      ++next_reset;
      ++resets;
    }
    const bool in_reset = reset_left > 0;
    const bool reset_ending = reset_left == 1;
    top->rst_n = in_reset ? 0 : 1;

    uint32_t flush = 0;
    for (int ctx = 0; ctx < kContexts; ++ctx) {
      if (!(flush_prev & (1u << ctx)) && chance(rng) < kFlushRate) flush |= 1u << ctx;
    }
    if (in_reset) flush = 0;
    top->flush = flush;

    // in the first cycle after each reset a group is always offered
    const bool send = !pending.empty() && (first_after_reset || chance(rng) < kSendRate);
    size_t group_index = 0;
    const uint32_t ctx = rng() % kContexts;
    uint32_t tag = ((seq & kSeqMask) << kCtxBits) | ctx;
    if (send) {
      group_index = pending.front();
      const Group& group = groups[group_index];
      top->in_valid = 1;
      top->in_tag = tag;
      top->in_rm = group.rm;
      for (int lane = 0; lane < kLanes; ++lane) {
        top->in_a[lane] = group.lanes[lane].a;
        top->in_b[lane] = group.lanes[lane].b;
        top->in_c[lane] = group.lanes[lane].c;
      }
    } else {
      top->in_valid = 0;
      top->in_tag = rng() & ((1u << 15) - 1);
      top->in_rm = rng() % 5;
      for (int lane = 0; lane < kLanes; ++lane) {
        top->in_a[lane] = rng();
        top->in_b[lane] = rng();
        top->in_c[lane] = rng();
      }
    }
    top->eval();

    // a flush kills its context's groups from the entering one back to the
    // one in writeback; a reset kills everything
    for (Flight& flight : flights) {
      if (in_reset || (flush & (1u << (flight.tag & 3)))) flight.killed = true;
    }
    if (send) {
      pending.pop_front();
      const bool killed = in_reset || (flush & (1u << ctx));
      flights.push_back(Flight{group_index, tag, cycle, killed});
      ++seq;
    }

    // the mark of the group that entered in the previous cycle, from the first clock edge on
    if (cycle > 0) {
      const bool want = entered_prev && groups[entered_group].mark;
      std::ostringstream detail;
      if (entered_prev) detail << "group " << entered_group << " ovf " << groups[entered_group].ovf;
      if (entered_prev && groups[entered_group].ovf) {
        check(top->mark != 0, "overflow group not marked", cycle, detail.str());
      }
      check((top->mark != 0) == want, want ? "mark missing" : "unexpected mark", cycle, detail.str());
      if (entered_prev) {
        const bool mark = top->mark != 0;
        const bool ovf = groups[entered_group].ovf;
        ++entered_groups;
        overflow_groups += ovf;
        marked_groups += mark;
        missed_groups += ovf && !mark;
        false_marked_groups += mark && !ovf;
      }
    }
    entered_prev = send && !in_reset && !(flush & (1u << ctx));
    entered_group = group_index;

    const Flight* due = nullptr;
    if (!flights.empty() && flights.front().cycle + kLatency == cycle) due = &flights.front();
    const bool expect = due && !due->killed;
    std::ostringstream where;
    if (expect) where << "group " << due->group << " tag " << std::hex << due->tag;
    check(top->out_valid == expect, expect ? "missing output" : "unexpected output", cycle,
          where.str());

    if (expect && top->out_valid) {
      const Group& group = groups[due->group];
      for (int lane = 0; lane < kLanes; ++lane) {
        const Lane& want = group.lanes[lane];
        const uint32_t got = top->out_result[lane];
        std::ostringstream detail;
        detail << std::hex << "group " << due->group << " lane " << lane << " rm " << group.rm
               << " a " << want.a << " b " << want.b << " c " << want.c << " want "
               << want.result << " got " << got << " lane flags " << int(want.flags);
        check(got == want.result, "result", cycle, detail.str());
      }
      std::ostringstream detail;
      detail << std::hex << "group " << due->group << " want flags " << int(group.flags)
             << " ovf " << group.ovf << " lane " << group.ovf_lane << " got flags "
             << int(top->out_flags) << " ovf " << int(top->out_ovf) << " lane "
             << int(top->out_ovf_lane);
      check(top->out_tag == due->tag, "tag", cycle, detail.str());
      check(top->out_flags == group.flags, "flags", cycle, detail.str());
      check((top->out_ovf != 0) == group.ovf, "ovf", cycle, detail.str());
      if (group.ovf) check(top->out_ovf_lane == group.ovf_lane, "ovf lane", cycle, detail.str());
    }

    // an idle output carries no flags, once the first reset edge has set the output registers
    if (!due && cycle > 0) {
      check(top->out_flags == 0 && top->out_ovf == 0 && top->out_ovf_lane == 0, "idle flags",
            cycle, "");
    }

    // retire the group in writeback; a squashed group is sent again later
    if (due) {
      if (due->killed) {
        pending.push_back(due->group);
        ++flushed;
      }
      flights.pop_front();
    }
    flush_prev = flush;
    first_after_reset = reset_ending;
    if (reset_left > 0) --reset_left;

    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    ++cycle;
    if (context->gotFinish()) break;
  }

  if (cycle >= kCycleLimit) fail("time-out", cycle, "groups still pending");
  top->final();
  std::printf("fma: %zu groups, %llu cycles, %llu squashed and resent, %llu resets\n",
              groups.size(), static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(flushed), static_cast<unsigned long long>(resets));
  std::printf("fma mark: %llu groups entered, %llu with overflow, %llu marked, %llu missed, %llu false marks\n",
              static_cast<unsigned long long>(entered_groups), static_cast<unsigned long long>(overflow_groups),
              static_cast<unsigned long long>(marked_groups), static_cast<unsigned long long>(missed_groups),
              static_cast<unsigned long long>(false_marked_groups));
  std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(passed),
              static_cast<unsigned long long>(failed));
  return failed == 0 ? 0 : 1;
}
