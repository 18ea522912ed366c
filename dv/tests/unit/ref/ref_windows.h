// ============================================================================
// ref_windows.h : window rows of a partition as the reference cache sends them
// ============================================================================
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

namespace unit {

inline int floor_shift(int v, int s) { return v >= 0 ? (v >> s) : -((-v + (1 << s) - 1) >> s); }
inline int clamp(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

struct Part {
  int  mb_addr = 0, mb_x = 0, mb_y = 0, field = 0, bottom = 0;
  int  x4 = 0, y4 = 0, w4 = 4, h4 = 4, pred = 1;
  int  ref_idx[2] = {0, 0}, slot[2] = {0, 0}, parity[2] = {0, 0};
  int  mv[2][2] = {{0, 0}, {0, 0}};  // [list][x, y]
  int  bank = 0;
  bool conceal = false, mb_last = false, pic_last = false;
};

struct Beat {
  bool                 two = false;
  bool                 last = false;
  int                  bytes = 0;
  std::vector<uint8_t> row[2];
};

// Plane byte of a slot: chroma rows hold interleaved CbCr
using PlaneByte = std::function<uint8_t(int slot, bool chroma, int row, int byte)>;

// Luma window (w+5)x(h+5) with a fractional vector, else w x h; chroma
// window (w/2+1)x(h/2+1) pairs. Coordinates clamp to the plane, or for field
// macroblocks to the field of the reference parity.
inline void window_beats(const Part &p, int width, int height, const PlaneByte &plane,
                         std::deque<Beat> &out) {
  const int w = 4 * p.w4, h = 4 * p.h4;
  for (int l = 0; l < 2; ++l) {
    if (!((p.pred >> l) & 1)) continue;
    const int mvx = p.mv[l][0], mvy = p.mv[l][1];
    const int slot = p.slot[l], parity = p.parity[l];
    for (int chroma = 0; chroma < 2; ++chroma) {
      int x0, y0, bytes, rows, plane_rows;
      if (!chroma) {
        const int fx = mvx & 3, fy = mvy & 3;
        const int px = p.mb_x * 16 + p.x4 * 4;
        const int py = (p.field ? (p.mb_y >> 1) * 16 : p.mb_y * 16) + p.y4 * 4;
        x0 = px + floor_shift(mvx, 2) - (fx ? 2 : 0);
        y0 = py + floor_shift(mvy, 2) - (fy ? 2 : 0);
        bytes = w + (fx ? 5 : 0);
        rows = h + (fy ? 5 : 0);
        plane_rows = height;
      } else {
        int mvcy = mvy;
        if (p.field && p.bottom && !parity) mvcy += 2;
        if (p.field && !p.bottom && parity) mvcy -= 2;
        const int cpx = p.mb_x * 8 + p.x4 * 2;
        const int cpy = (p.field ? (p.mb_y >> 1) * 8 : p.mb_y * 8) + p.y4 * 2;
        x0 = cpx + floor_shift(mvx, 3);
        y0 = cpy + floor_shift(mvcy, 3);
        bytes = w + 2;
        rows = h / 2 + 1;
        plane_rows = height / 2;
      }
      auto row_bytes = [&](int k) {
        int y = y0 + k;
        int r = p.field ? 2 * clamp(y, 0, plane_rows / 2 - 1) + parity : clamp(y, 0, plane_rows - 1);
        std::vector<uint8_t> v(bytes);
        for (int j = 0; j < bytes; ++j) {
          int xb = chroma ? 2 * clamp(x0 + j / 2, 0, width / 2 - 1) + (j & 1)
                          : clamp(x0 + j, 0, width - 1);
          v[j] = plane(slot, chroma, r, xb);
        }
        return v;
      };
      int k = 0;
      while (k < rows) {
        Beat b;
        b.bytes = bytes;
        b.two = bytes <= 13 && rows - k >= 2;
        b.row[0] = row_bytes(k);
        if (b.two) b.row[1] = row_bytes(k + 1);
        k += b.two ? 2 : 1;
        b.last = k == rows;
        out.push_back(std::move(b));
      }
    }
  }
}

}  // namespace unit
