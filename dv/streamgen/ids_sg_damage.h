// ============================================================================
// ids_sg_damage.h : seeded damage of slice NAL units
// ============================================================================
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace ids_sg {

// Damages pictures 1 and later of a stream. KINDS is "all" or a comma list of
// flip, trunc, drop, repeat, firstmb, overrun, outside, wrap and retry ("all"
// leaves out the last three). Returns false with a message on error; LOG gets
// one line per damaged slice.
bool damage_stream(uint64_t seed, const std::string &kinds, const std::vector<uint8_t> &in,
                   std::vector<uint8_t> &out, std::string &log, std::string &error);

}  // namespace ids_sg
