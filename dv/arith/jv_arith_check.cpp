#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>

#include "jv_model.h"

namespace {

constexpr int kModes = 5;
constexpr int kReportLimit = 40;

struct Tally {
  long passed = 0;
  long failed = 0;

  void check(bool ok, const std::string& what) {
    if (ok) {
      ++passed;
      return;
    }
    if (failed < kReportLimit) std::printf("MISMATCH %s\n", what.c_str());
    ++failed;
  }
};

std::string hex(unsigned long value, int digits) {
  char text[24];
  std::snprintf(text, sizeof text, "%0*lx", digits, value);
  return text;
}

// expected results worked out by hand from the rounding rules, one column per mode
struct NarrowCase {
  uint32_t input;
  uint16_t result[kModes];
  unsigned flags[kModes];
};

const NarrowCase kNarrowCases[] = {
    {0x7F7F0000u, {0x7F7F, 0x7F7F, 0x7F7F, 0x7F7F, 0x7F7F}, {0, 0, 0, 0, 0}},
    {0x7F7F0001u, {0x7F7F, 0x7F7F, 0x7F7F, 0x7F80, 0x7F7F}, {1, 1, 1, 5, 1}},
    {0x7F7F7FFFu, {0x7F7F, 0x7F7F, 0x7F7F, 0x7F80, 0x7F7F}, {1, 1, 1, 5, 1}},
    {0x7F7F8000u, {0x7F80, 0x7F7F, 0x7F7F, 0x7F80, 0x7F80}, {5, 1, 1, 5, 5}},
    {0x7F7F8001u, {0x7F80, 0x7F7F, 0x7F7F, 0x7F80, 0x7F80}, {5, 1, 1, 5, 5}},
    {0x7F7FFFFFu, {0x7F80, 0x7F7F, 0x7F7F, 0x7F80, 0x7F80}, {5, 1, 1, 5, 5}},
    {0x7F7EFFFFu, {0x7F7F, 0x7F7E, 0x7F7E, 0x7F7F, 0x7F7F}, {1, 1, 1, 1, 1}},
    {0x7F7E8000u, {0x7F7E, 0x7F7E, 0x7F7E, 0x7F7F, 0x7F7F}, {1, 1, 1, 1, 1}},
    {0xFF7F0001u, {0xFF7F, 0xFF7F, 0xFF80, 0xFF7F, 0xFF7F}, {1, 1, 5, 1, 1}},
    {0xFF7F7FFFu, {0xFF7F, 0xFF7F, 0xFF80, 0xFF7F, 0xFF7F}, {1, 1, 5, 1, 1}},
    {0xFF7F8000u, {0xFF80, 0xFF7F, 0xFF80, 0xFF7F, 0xFF80}, {5, 1, 5, 1, 5}},
    {0xFF7FFFFFu, {0xFF80, 0xFF7F, 0xFF80, 0xFF7F, 0xFF80}, {5, 1, 5, 1, 5}},
    {0x007F8000u, {0x0080, 0x007F, 0x007F, 0x0080, 0x0080}, {3, 3, 3, 3, 3}},
    {0x007FFFFFu, {0x0080, 0x007F, 0x007F, 0x0080, 0x0080}, {1, 3, 3, 1, 1}},
    {0x00008000u, {0x0000, 0x0000, 0x0000, 0x0001, 0x0001}, {3, 3, 3, 3, 3}},
    {0x80008000u, {0x8000, 0x8000, 0x8001, 0x8000, 0x8001}, {3, 3, 3, 3, 3}},
};

struct FmaCase {
  uint32_t a, b, c;
  uint32_t result[kModes];
  unsigned flags[kModes];
};

// 2^127 x 2 - (2^128 - 2^104) is 2^104 exactly, and max + 2^103 is a tie at the overflow boundary
const FmaCase kFmaCases[] = {
    {0x7F000000u, 0x40000000u, 0xFF7FFFFFu,
     {0x73800000u, 0x73800000u, 0x73800000u, 0x73800000u, 0x73800000u}, {0, 0, 0, 0, 0}},
    {0x7F7FFFFFu, 0x3F800000u, 0x73000000u,
     {0x7F800000u, 0x7F7FFFFFu, 0x7F7FFFFFu, 0x7F800000u, 0x7F800000u}, {5, 1, 1, 5, 5}},
    {0x3F800000u, 0x3F800000u, 0xBF800000u,
     {0x00000000u, 0x00000000u, 0x80000000u, 0x00000000u, 0x00000000u}, {0, 0, 0, 0, 0}},
};

void check_hand_cases(Tally* tally) {
  for (const NarrowCase& entry : kNarrowCases) {
    for (unsigned rm = 0; rm < kModes; ++rm) {
      unsigned flags = 0;
      uint16_t value = jv::narrow_bf16(entry.input, rm, &flags);
      tally->check(value == entry.result[rm] && flags == entry.flags[rm],
                   "hand N rm=" + std::to_string(rm) + " x=" + hex(entry.input, 8) + " got " +
                       hex(value, 4) + "/" + hex(flags, 2) + " want " +
                       hex(entry.result[rm], 4) + "/" + hex(entry.flags[rm], 2));
    }
  }
  for (const FmaCase& entry : kFmaCases) {
    for (unsigned rm = 0; rm < kModes; ++rm) {
      unsigned flags = 0;
      uint32_t value = jv::fma32(entry.a, entry.b, entry.c, rm, &flags);
      tally->check(value == entry.result[rm] && flags == entry.flags[rm],
                   "hand F rm=" + std::to_string(rm) + " a=" + hex(entry.a, 8) +
                       " b=" + hex(entry.b, 8) + " c=" + hex(entry.c, 8) + " got " +
                       hex(value, 8) + "/" + hex(flags, 2) + " want " +
                       hex(entry.result[rm], 8) + "/" + hex(entry.flags[rm], 2));
    }
  }
}

bool check_vectors(const char* path, Tally* tally) {
  std::ifstream in(path);
  if (!in) {
    std::printf("cannot open %s\n", path);
    return false;
  }
  long lines = 0;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string kind;
    unsigned rm = 0;
    fields >> kind >> rm;
    std::string text[5];
    int count = 0;
    while (count < 5 && fields >> text[count]) ++count;
    auto number = [&](int index) { return std::stoul(text[index], nullptr, 16); };
    ++lines;

    if ((kind == "F" || kind == "B") && count == 5) {
      unsigned flags = 0;
      uint32_t value = jv::fma32(number(0), number(1), number(2), rm, &flags);
      tally->check(value == number(3) && flags == number(4),
                   kind + " rm=" + std::to_string(rm) + " a=" + text[0] + " b=" + text[1] +
                       " c=" + text[2] + " got " + hex(value, 8) + "/" + hex(flags, 2) +
                       " want " + text[3] + "/" + text[4]);
    } else if ((kind == "N" || kind == "M") && count == 3) {
      unsigned flags = 0;
      uint16_t value = jv::narrow_bf16(number(0), rm, &flags);
      bool flags_ok = kind == "M" || flags == number(2);
      tally->check(value == number(1) && flags_ok,
                   kind + " rm=" + std::to_string(rm) + " x=" + text[0] + " got " +
                       hex(value, 4) + "/" + hex(flags, 2) + " want " + text[1] + "/" +
                       text[2]);
    } else if (kind == "W" && count == 3) {
      unsigned flags = 0;
      uint32_t value = jv::widen_bf16(static_cast<uint16_t>(number(0)), &flags);
      tally->check(value == number(1) && flags == number(2),
                   "W x=" + text[0] + " got " + hex(value, 8) + "/" + hex(flags, 2) +
                       " want " + text[1] + "/" + text[2]);
    } else {
      tally->check(false, "malformed vector line: " + line);
    }
  }
  std::printf("%ld reference vectors read from %s\n", lines, path);
  return lines > 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s vectors.txt\n", argv[0]);
    return 2;
  }
  Tally tally;
  check_hand_cases(&tally);
  if (!check_vectors(argv[1], &tally)) tally.check(false, "no reference vectors");
  std::printf("%ld passed, %ld failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
