// ============================================================================
// ids_sg_frame.h : byte stream framing edits of Annex B streams
// ============================================================================
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace ids_sg {

// Applies a framing file to a stream; info gets the emulation prevention
// counts, error a message on failure
bool frame_stream(const std::string &rules_path, const std::vector<uint8_t> &in, std::vector<uint8_t> &out,
                  std::string &info, std::string &error);

}  // namespace ids_sg
