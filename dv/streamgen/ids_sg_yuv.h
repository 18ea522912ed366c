// ============================================================================
// ids_sg_yuv.h : macroblock comparison of raw I420 files
// ============================================================================
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace ids_sg {

struct Yuv {
    int                  width  = 0;
    int                  height = 0;
    std::vector<uint8_t> data;

    size_t frame_size() const { return size_t(width) * size_t(height) * 3 / 2; }
    int    frames() const { return int(data.size() / frame_size()); }
    bool   mb_equal(int frame, const Yuv &other, int other_frame, int mb) const;
};

bool load_yuv(const std::string &path, int width, int height, Yuv &yuv);

// First differing frame and macroblock of two files; false when none differ
bool first_difference(const Yuv &a, const Yuv &b, int &frame, int &mb);

}  // namespace ids_sg
