#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace top {

// UNIT ENABLES
// Bit order of o_unit_en (unit_e of dhk_seq_pkg)
constexpr int UNITS = 9;
constexpr const char* UNIT_NAMES[UNITS] = {"dma", "poly", "pams", "decode", "mkeccak", "xof", "rng", "cbd", "keyslot"};

using UnitCounts = std::array<uint64_t, UNITS>;

// A unit whose enabled cycles the schedule does not fix, such as one that waits on memory.
constexpr uint64_t NOT_FIXED = UINT64_MAX;

struct ProgramEnables {
  const char* program;  // IMPORT, DECAPS and so on
  int pset;
  UnitCounts cycles;
};

// ENABLE TABLE
// Enabled cycles per job of each sequencer program, as given by the clock-enable table of the
// architecture document. The rows are typed in from that table and from nowhere else. Until
// the table is written there are no rows, and every comparison fails.
inline const std::vector<ProgramEnables>& enable_table() {
  static const std::vector<ProgramEnables> rows = {};
  return rows;
}

inline const ProgramEnables* find_enables(const std::string& program, int pset) {
  for (const ProgramEnables& row : enable_table()) {
    if (program == row.program && row.pset == pset) return &row;
  }
  return nullptr;
}

}  // namespace top
