#pragma once

#include <cstdint>

#include "../../sw/pmr_regs.h"

inline int gray_to_binary(int gray) {
  int value = gray;
  for (int shift = 1; shift < 8; shift <<= 1) value ^= value >> shift;
  return value & static_cast<int>(PMR_CODE_MASK);
}

inline int binary_to_gray(int value) {
  return (value ^ (value >> 1)) & static_cast<int>(PMR_CODE_MASK);
}

// bits [lsb+width-1:lsb] of a wide port held in 32-bit words
template <typename Words>
inline uint32_t wide_field(const Words &words, int lsb, int width) {
  uint64_t pair = words[lsb / 32];
  if (lsb % 32 + width > 32)
    pair |= static_cast<uint64_t>(words[lsb / 32 + 1]) << 32;
  return static_cast<uint32_t>(pair >> (lsb % 32)) & ((1u << width) - 1u);
}

// gray code of interpolator pi on pi_code
template <typename Words>
inline int pi_code_field(const Words &words, int pi) {
  const int bits = static_cast<int>(PMR_CODE_BITS);
  return static_cast<int>(wide_field(words, pi * bits, bits));
}
