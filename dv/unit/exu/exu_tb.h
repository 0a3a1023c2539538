#pragma once

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

// One line of a vector file, with the fields in hexadecimal and the expected result last
struct ExuVector {
  std::vector<uint64_t> field;
  int line;
};

inline std::vector<ExuVector> exu_read_vectors(const char* path, size_t fields) {
  std::vector<ExuVector> vectors;
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open vector file %s\n", path);
    std::exit(2);
  }
  std::string text;
  int line = 0;
  while (std::getline(in, text)) {
    line++;
    std::istringstream words(text);
    ExuVector vector;
    vector.line = line;
    std::string word;
    while (words >> word) vector.field.push_back(std::strtoull(word.c_str(), nullptr, 16));
    if (vector.field.size() != fields) {
      std::fprintf(stderr, "%s:%d: %zu fields, expected %zu\n", path, line, vector.field.size(),
                   fields);
      std::exit(2);
    }
    vectors.push_back(vector);
  }
  if (vectors.empty()) {
    std::fprintf(stderr, "%s holds no vectors\n", path);
    std::exit(2);
  }
  return vectors;
}

// Mismatch bookkeeping shared by the unit testbenches
struct ExuScore {
  const char* unit;
  uint64_t checked = 0;
  uint64_t failed = 0;

  void compare(const ExuVector& vector, uint64_t got, uint64_t expected, uint64_t cycle) {
    if (got == expected) return;
    failed++;
    if (failed <= 10) {
      std::fprintf(stderr, "%s: vector line %d cycle %" PRIu64 ": got %" PRIx64
                           " expected %" PRIx64 " (fields",
                   unit, vector.line, cycle, got, expected);
      for (uint64_t field : vector.field) std::fprintf(stderr, " %" PRIx64, field);
      std::fprintf(stderr, ")\n");
    }
  }

  int finish(size_t total) {
    std::printf("%s: %" PRIu64 " vectors checked, %" PRIu64 " mismatches\n", unit, checked,
                failed);
    if (checked != total) {
      std::fprintf(stderr, "%s: %zu vectors read but %" PRIu64 " checked\n", unit, total, checked);
      return 1;
    }
    return failed ? 1 : 0;
  }
};
