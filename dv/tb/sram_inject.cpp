#include "sram_inject.h"

#include <algorithm>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

bool is_array(const VerilatedVar *var, int type) {
  return var && var->udims() == 1 && var->vltype() == type &&
         var->unpackedRanges()[0].elements() == SramInjector::kWords;
}

}  // namespace

SramInjector::SramInjector(Bench &bench) : bench(bench) {
  const VerilatedScopeNameMap *scopes =
      Verilated::threadContextp()->scopeNameMap();
  if (!scopes) return;
  for (const auto &item : *scopes) {
    VerilatedVar *memory = item.second->varFind("mem");
    VerilatedVar *reads = item.second->varFind("read_count");
    VerilatedVar *writes = item.second->varFind("write_count");
    if (!is_array(memory, VLVT_UINT32) || !is_array(reads, VLVT_UINT16) ||
        !is_array(writes, VLVT_UINT16))
      continue;
    const VerilatedRange &words = memory->unpackedRanges()[0];
    ascending = words.left() <= words.right();
    mem = static_cast<uint32_t *>(memory->datap());
    read_count = static_cast<uint16_t *>(reads->datap());
    write_count = static_cast<uint16_t *>(writes->datap());
    return;
  }
}

// element 0 of each array is its left bound
int SramInjector::slot(int index) const {
  return ascending ? index : kWords - 1 - index;
}

uint32_t SramInjector::word(int index) const { return mem[slot(index)]; }
uint16_t SramInjector::reads(int index) const {
  return read_count[slot(index)];
}
uint16_t SramInjector::writes(int index) const {
  return write_count[slot(index)];
}

// FLIPS
void SramInjector::flip(int index, int bit, unsigned read_budget) {
  if (!found() || index < 0 || index >= kWords || bit < 0 || bit > 31) {
    bench.error("SRAM flip of word %d bit %d not possible", index, bit);
    return;
  }
  Flip f;
  f.word = index;
  f.mask = 1u << bit;
  f.reads = read_budget;
  f.read_mark = reads(index);
  f.write_mark = writes(index);
  f.live = true;
  mem[slot(index)] ^= f.mask;
  flips.push_back(f);
}

void SramInjector::restore() {
  for (Flip &f : flips) {
    if (!f.live) continue;
    if (writes(f.word) == f.write_mark) mem[slot(f.word)] ^= f.mask;
    f.live = false;
  }
  flips.clear();
}

int SramInjector::active() const {
  int live = 0;
  for (const Flip &f : flips) live += f.live;
  return live;
}

// A word written since its flip holds fresh data, so the flip is dropped
// rather than undone.
void SramInjector::clk_after_edge(Bench &) {
  for (Flip &f : flips) {
    if (!f.live) continue;
    if (writes(f.word) != f.write_mark) {
      f.live = false;
      continue;
    }
    uint16_t seen = static_cast<uint16_t>(reads(f.word) - f.read_mark);
    if (f.reads > 0 && seen >= f.reads) {
      mem[slot(f.word)] ^= f.mask;
      f.live = false;
      spent_count++;
    }
  }
}

// ENTRY LOCATION
namespace {

// words read by one debug read of an entry; lookups running alongside can
// add words of their own
std::vector<int> words_read(Bench &bench, SramInjector &sram, int index,
                            uint32_t *entry) {
  std::vector<uint16_t> before(SramInjector::kWords);
  for (int w = 0; w < SramInjector::kWords; w++) before[w] = sram.reads(w);
  *entry = bench.apb_read(PMR_TBL_ENTRY(index));
  std::vector<int> words;
  for (int w = 0; w < SramInjector::kWords; w++)
    if (sram.reads(w) != before[w]) words.push_back(w);
  return words;
}

}  // namespace

// The word is the one that every debug read of the entry reaches.
EntrySpot locate_entry(Bench &bench, SramInjector &sram, int pi, int index) {
  EntrySpot spot;
  if (!sram.found()) {
    bench.error("table SRAM model memory not found");
    return spot;
  }
  bench.apb_write(PMR_TBL_SEL, static_cast<uint32_t>(pi));
  uint32_t clean = 0;
  std::vector<int> common = words_read(bench, sram, index, &clean);
  for (int n = 0; n < 8 && common.size() > 1; n++) {
    uint32_t again = 0;
    std::vector<int> words = words_read(bench, sram, index, &again);
    std::vector<int> kept;
    for (int w : common)
      if (std::find(words.begin(), words.end(), w) != words.end())
        kept.push_back(w);
    common = kept;
  }
  if (common.size() != 1) {
    bench.error("debug reads of pi %d entry %d reach %zu common words", pi,
                index, common.size());
    return spot;
  }
  if (clean & PMR_TBL_PARITY_ERR) {
    bench.error("pi %d entry %d shows a parity error before any flip", pi,
                index);
    return spot;
  }
  int word = common[0];
  for (int bit = 0; bit < 32; bit++) {
    sram.flip(word, bit);
    uint32_t entry = bench.apb_read(PMR_TBL_ENTRY(index));
    sram.restore();
    if (entry & PMR_TBL_PARITY_ERR) spot.mask |= 1u << bit;
  }
  spot.word = word;
  // code, residue and the parity bit itself
  if (__builtin_popcount(spot.mask) != 16)
    bench.error("pi %d entry %d: %d bits of word %d show a parity error, "
                "expected 16",
                pi, index, __builtin_popcount(spot.mask), word);
  return spot;
}
