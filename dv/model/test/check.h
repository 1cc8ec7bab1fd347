#pragma once

#include <cstdint>
#include <cstdio>

namespace check {
inline int failures = 0;
inline int passes = 0;
}  // namespace check

#define CHECK_EQ(actual, expected)                                                          \
  do {                                                                                      \
    long long actual_ = (long long)(actual);                                                \
    long long expected_ = (long long)(expected);                                            \
    if (actual_ == expected_) {                                                             \
      check::passes++;                                                                      \
    } else {                                                                                \
      check::failures++;                                                                    \
      std::printf("FAIL %s:%d: %s = %lld (0x%llx), expected %lld (0x%llx)\n", __FILE__,     \
                  __LINE__, #actual, actual_, (unsigned long long)actual_, expected_,       \
                  (unsigned long long)expected_);                                           \
    }                                                                                       \
  } while (0)

#define CHECK(cond)                                                            \
  do {                                                                         \
    if (cond) {                                                                \
      check::passes++;                                                         \
    } else {                                                                   \
      check::failures++;                                                       \
      std::printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #cond);              \
    }                                                                          \
  } while (0)

void test_numeric();
void test_gemm();
void test_vector();
void test_optimizer();
void test_dma();
void test_top();
void test_hazard();
