#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vjv_fma_lane.h"
#include "verilated.h"

namespace {

constexpr unsigned kFlagOf = 1 << 2;
constexpr int kReportLimit = 12;

struct Vector {
  unsigned rm, a, b, c, flags;
};

std::vector<Vector> LoadVectors(const char* path) {
  std::ifstream in(path);
  std::vector<Vector> vectors;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    Vector vector{};
    unsigned result;
    fields >> std::dec >> vector.rm >> std::hex >> vector.a >> vector.b >> vector.c >> result >> vector.flags;
    if (fields.fail()) {
      std::fprintf(stderr, "bad vector line: %s\n", line.c_str());
      std::exit(2);
    }
    vectors.push_back(vector);
  }
  if (vectors.empty()) {
    std::fprintf(stderr, "vector file %s is empty\n", path);
    std::exit(2);
  }
  return vectors;
}

// exponent field as the lane receives it, a zero field counted as one
unsigned Field(uint32_t bits) {
  const unsigned field = (bits >> 23) & 0xFF;
  return field == 0 ? 1 : field;
}

// the early overflow test of the specification, written from its text
bool SpecMark(const Vector& vector) { return Field(vector.a) + Field(vector.b) >= 380 || Field(vector.c) >= 254; }

}  // namespace

// every vector on one lane: an overflow in the reference flags must be marked, and the mark
// must be the exponent test exactly, so false marks are counted but not failed
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::vector<const char*> paths;
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] != '+') paths.push_back(argv[i]);
  }
  if (paths.size() != 2) {
    std::fprintf(stderr, "usage: %s vectors.txt random.txt\n", argv[0]);
    return 2;
  }

  auto top = std::make_unique<Vjv_fma_lane>(context.get());
  top->clk = 0;
  uint64_t passed = 0;
  uint64_t failed = 0;
  int reports = 0;
  auto report = [&](const char* what, const Vector& vector, bool mark) {
    ++failed;
    if (reports++ < kReportLimit) {
      std::printf("FAIL %s: rm %u a %08x b %08x c %08x flags %02x mark %d\n", what, vector.rm, vector.a, vector.b,
                  vector.c, vector.flags, mark);
    }
  };

  const char* names[] = {"unit vectors", "random data"};
  for (size_t set = 0; set < paths.size(); ++set) {
    const std::vector<Vector> vectors = LoadVectors(paths[set]);
    uint64_t overflows = 0;
    uint64_t marks = 0;
    uint64_t false_marks = 0;
    uint64_t missed = 0;
    for (const Vector& vector : vectors) {
      top->in_rm = vector.rm;
      top->in_a = vector.a;
      top->in_b = vector.b;
      top->in_c = vector.c;
      top->eval();
      const bool overflow = (vector.flags & kFlagOf) != 0;
      const bool mark = top->mark != 0;
      if (overflow && !mark) {
        ++missed;
        report("overflow not marked", vector, mark);
      } else if (mark != SpecMark(vector)) {
        report("mark differs from the exponent test", vector, mark);
      } else {
        ++passed;
      }
      overflows += overflow;
      marks += mark;
      false_marks += mark && !overflow;
    }
    std::printf("lane mark, %s: %zu vectors, %llu overflow, %llu marked, %llu missed, %llu false marks (%.2f%%)\n",
                names[set], vectors.size(), static_cast<unsigned long long>(overflows),
                static_cast<unsigned long long>(marks), static_cast<unsigned long long>(missed),
                static_cast<unsigned long long>(false_marks), 100.0 * false_marks / vectors.size());
  }

  top->final();
  std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(passed),
              static_cast<unsigned long long>(failed));
  return failed == 0 ? 0 : 1;
}
