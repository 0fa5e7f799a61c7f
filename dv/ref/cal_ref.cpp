#include "cal_ref.h"

#include <algorithm>
#include <cstdlib>

namespace calref {

namespace {

const int kFracBits = 24;
const uint64_t kFracOne = 1ull << kFracBits;
const int kFracShift = 27;     // F = N << (27 - K)
const int kLimitShift = 8;     // limit in 2^-16 against a 24-bit fraction
const int64_t kGapLimit = 1536;
const int64_t kSpanLimit = 1024;
const int kResidueMin = -128;
const int kResidueMax = 127;
const int kMonoUnits = 16;     // phase units per MONO_TOL LSB

int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift
                    : -((-value + (1ll << shift) - 1) >> shift);
}

}  // namespace

int effective_log2(int sample_log2) {
  return std::min(14, std::max(4, sample_log2));
}

// TONE VERDICTS
bool band_ok(uint32_t short_count, const Config &cfg) {
  return short_count >= cfg.band_min && short_count <= cfg.band_max;
}

int ratio_reject_order(uint64_t count, int k_log2, int qmax,
                       uint32_t ratio_limit) {
  int shift = kFracShift - k_log2;
  uint64_t fraction = (count << shift) % kFracOne;
  for (int q = 1; q <= qmax; q++) {
    uint64_t angle = (static_cast<uint64_t>(q) * fraction) % kFracOne;
    uint64_t distance = std::min(angle, kFracOne - angle);
    uint64_t left = static_cast<uint64_t>(q) * distance;
    uint64_t right = (static_cast<uint64_t>(ratio_limit) << kLimitShift) +
                     (static_cast<uint64_t>(q) * q << shift);
    if (left < right) return q;
  }
  return 0;
}

bool short_ratio_ok(uint32_t short_count, const Config &cfg) {
  return ratio_reject_order(short_count, kShortLog2, cfg.qmax_short,
                            cfg.ratio_limit) == 0;
}

bool long_ratio_ok(uint32_t long_count, const Config &cfg) {
  int k_log2 = effective_log2(cfg.sample_log2) + kLongExtraLog2;
  return ratio_reject_order(long_count, k_log2, cfg.qmax, cfg.ratio_limit) ==
         0;
}

// PHASE OF A CODE
int64_t measured_phase(uint32_t xor_count, uint32_t early_count, int log2n) {
  int64_t folded = static_cast<int64_t>(xor_count) << (15 - log2n);
  uint32_t half = 1u << (log2n - 1);
  if (early_count > half) return folded;
  return (kPeriod - folded) % kPeriod;
}

int entry_parity(int code, int residue) {
  uint32_t bits = (static_cast<uint32_t>(code) & 0x7Fu) |
                  ((static_cast<uint32_t>(residue) & 0xFFu) << 7);
  return __builtin_popcount(bits) & 1;
}

// TABLE
void build_table(const uint32_t *xor_counts, const uint32_t *early_counts,
                 int log2n, int mono_tol, Table &table) {
  // unwrap
  int64_t previous = measured_phase(xor_counts[0], early_counts[0], log2n);
  table.phase[0] = 0;
  for (int c = 1; c < kCodeNum; c++) {
    int64_t measured = measured_phase(xor_counts[c], early_counts[c], log2n);
    int16_t delta = static_cast<int16_t>(
        static_cast<uint16_t>((measured - previous) & 0xFFFF));
    table.phase[c] = table.phase[c - 1] + delta;
    previous = measured;
  }
  table.phase[kCodeNum] = kPeriod;

  // nearest of all codes, lowest code on a tie
  for (int k = 0; k < kCodeNum; k++) {
    int64_t grid = kStep * k;
    int best = 0;
    int64_t best_distance = std::llabs(table.phase[0] - grid);
    for (int c = 1; c <= kCodeNum; c++) {
      int64_t distance = std::llabs(table.phase[c] - grid);
      if (distance < best_distance) {
        best = c;
        best_distance = distance;
      }
    }
    table.candidate[k] = best;
    table.code[k] = best % kCodeNum;
    int64_t residue = floor_shift(table.phase[best] - grid + 8, 4);
    residue = std::min<int64_t>(kResidueMax,
                                std::max<int64_t>(kResidueMin, residue));
    table.residue[k] = static_cast<int>(residue);
    table.parity[k] = entry_parity(table.code[k], table.residue[k]);
  }

  // monotonic
  int64_t tolerance = static_cast<int64_t>(mono_tol) * kMonoUnits;
  int64_t highest = table.phase[0];
  table.fail_mono = false;
  for (int c = 1; c < kCodeNum; c++) {
    if (table.phase[c] < highest - tolerance) table.fail_mono = true;
    highest = std::max(highest, table.phase[c]);
  }

  // gap
  table.fail_gap = false;
  for (int k = 0; k + 1 < kCodeNum; k++) {
    int low = table.candidate[k];
    int high = table.candidate[k + 1];
    if (table.code[k] == table.code[k + 1]) continue;
    if (std::llabs(table.phase[high] - table.phase[low]) > kGapLimit)
      table.fail_gap = true;
  }
  if (kPeriod - table.phase[table.candidate[kCodeNum - 1]] > kGapLimit)
    table.fail_gap = true;

  // span
  table.fail_span =
      std::llabs(table.phase[kCodeNum - 1] + kStep - kPeriod) > kSpanLimit;
}

}  // namespace calref
