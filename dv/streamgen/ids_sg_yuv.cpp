// ============================================================================
// ids_sg_yuv.cpp : macroblock comparison of raw I420 files
// ============================================================================
#include "ids_sg_yuv.h"

#include "ids_sg_bits.h"

namespace ids_sg {

bool load_yuv(const std::string &path, int width, int height, Yuv &yuv) {
    yuv.width  = width;
    yuv.height = height;
    return width > 0 && height > 0 && read_file(path, yuv.data);
}

bool Yuv::mb_equal(int frame, const Yuv &other, int other_frame, int mb) const {
    int            mbs_wide = width / 16;
    int            x0 = (mb % mbs_wide) * 16, y0 = (mb / mbs_wide) * 16;
    const uint8_t *a = data.data() + size_t(frame) * frame_size();
    const uint8_t *b = other.data.data() + size_t(other_frame) * other.frame_size();
    for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) {
            size_t k = size_t(y0 + y) * size_t(width) + size_t(x0 + x);
            if (a[k] != b[k]) return false;
        }
    size_t luma = size_t(width) * size_t(height);
    for (int c = 0; c < 2; ++c)
        for (int y = 0; y < 8; ++y)
            for (int x = 0; x < 8; ++x) {
                size_t k = luma + size_t(c) * luma / 4 + size_t(y0 / 2 + y) * size_t(width / 2) + size_t(x0 / 2 + x);
                if (a[k] != b[k]) return false;
            }
    return true;
}

bool first_difference(const Yuv &a, const Yuv &b, int &frame, int &mb) {
    int frames = a.frames() < b.frames() ? a.frames() : b.frames();
    int mbs    = (a.width / 16) * (a.height / 16);
    for (frame = 0; frame < frames; ++frame)
        for (mb = 0; mb < mbs; ++mb)
            if (!a.mb_equal(frame, b, frame, mb)) return true;
    mb = -1;
    return a.frames() != b.frames();
}

}  // namespace ids_sg
