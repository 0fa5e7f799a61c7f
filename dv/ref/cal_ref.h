#pragma once

#include <cstdint>

namespace calref {

const int kPiNum = 13;
const int kCodeNum = 128;
const int64_t kPeriod = 65536;
const int64_t kStep = 512;
const int kShortLog2 = 16;
const int kLongExtraLog2 = 7;

struct Config {
  int sample_log2 = 14;         // as written, clamped by effective_log2()
  int mono_tol = 64;            // 1/32 step
  uint32_t band_min = 62415;
  uint32_t band_max = 74898;
  int qmax = 256;
  int qmax_short = 8;
  uint32_t ratio_limit = 655;   // 2^-16
};

int effective_log2(int sample_log2);

// TONE VERDICTS
bool band_ok(uint32_t short_count, const Config &cfg);
// lowest rejecting order of the ratio check of a count over 2^k_log2 tone
// cycles, or 0 when every order up to qmax passes
int ratio_reject_order(uint64_t count, int k_log2, int qmax,
                       uint32_t ratio_limit);
bool short_ratio_ok(uint32_t short_count, const Config &cfg);
bool long_ratio_ok(uint32_t long_count, const Config &cfg);

// TABLE
struct Table {
  int64_t phase[kCodeNum + 1];  // unwrapped, code 0 after the wrap at 128
  int candidate[kCodeNum];      // 0 to 128
  int code[kCodeNum];
  int residue[kCodeNum];        // 1/32 step
  int parity[kCodeNum];         // stored even parity bit
  bool fail_mono = false;
  bool fail_gap = false;
  bool fail_span = false;

  bool checks_ok() const { return !fail_mono && !fail_gap && !fail_span; }
};

// measured phase of one code from its counts, 0 to 65,535
int64_t measured_phase(uint32_t xor_count, uint32_t early_count, int log2n);
void build_table(const uint32_t *xor_counts, const uint32_t *early_counts,
                 int log2n, int mono_tol, Table &table);
int entry_parity(int code, int residue);

}  // namespace calref
