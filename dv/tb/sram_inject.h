#pragma once

#include <cstdint>
#include <vector>

#include "bench.h"

// Bit flips in the table SRAM model. A flip can last for a number of reads
// of its word, until restore(), or until the word is written again.
class SramInjector : public Agent {
 public:
  static const int kWords = 1024;

  explicit SramInjector(Bench &bench);

  // false when the model's memory or its access counters were not found
  bool found() const { return mem != nullptr; }

  // flips one stored bit; reads = 0 keeps it until restore() or a write
  void flip(int word, int bit, unsigned reads = 0);
  // undoes every flip that is still in place
  void restore();
  // flips still in place
  int active() const;
  // flips that were undone by their read budget, and reads that saw one
  unsigned spent() const { return spent_count; }

  uint32_t word(int index) const;
  uint16_t reads(int index) const;
  uint16_t writes(int index) const;

  void clk_after_edge(Bench &bench) override;

 private:
  struct Flip {
    int word;
    uint32_t mask;
    unsigned reads;      // budget, 0 for none
    uint16_t read_mark;  // read and write counts when flipped
    uint16_t write_mark;
    bool live;
  };

  Bench &bench;
  uint32_t *mem = nullptr;
  uint16_t *read_count = nullptr;
  uint16_t *write_count = nullptr;
  bool ascending = true;
  std::vector<Flip> flips;
  unsigned spent_count = 0;

  int slot(int index) const;
};

// Where one table entry sits in the SRAM: the word that a debug read of it
// reaches and the bits whose flip makes that read show a parity error.
struct EntrySpot {
  int word = -1;
  uint32_t mask = 0;
  bool ok() const { return word >= 0 && mask != 0; }
};

// Finds an entry through TBL_SEL and TBL_ENTRY. It should run while no
// lookup reaches the SRAM (no boot and no maintenance window), because each
// probe bit is flipped for the length of one debug read.
EntrySpot locate_entry(Bench &bench, SramInjector &sram, int pi, int index);
