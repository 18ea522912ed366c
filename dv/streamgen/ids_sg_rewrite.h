// ============================================================================
// ids_sg_rewrite.h : header rewriting of existing Annex B streams
// ============================================================================
#pragma once
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace ids_sg {

// Applies an edit file to a stream; returns false with a message on error
bool rewrite_stream(const std::string &edit_path, const std::vector<uint8_t> &in, std::vector<uint8_t> &out,
                    std::string &error);

// One line per NAL unit and slice header
void dump_stream(const std::vector<uint8_t> &in, FILE *out);

}  // namespace ids_sg
