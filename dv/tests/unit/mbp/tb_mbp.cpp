// ============================================================================
// tb_mbp.cpp : ids_mbp unit test against the reference model
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vids_mbp_tb.h"
#include "mbp_model.h"
#include "verilated.h"
#ifdef MBP_TRACE
#include "verilated_vcd_c.h"
#endif

using namespace mbp;

namespace {

// ============================================================================
// Bit vectors in declaration order (first field at the MSB)
// ============================================================================
struct Bits {
  std::vector<uint32_t> w;
  int nbits = 0;
  explicit Bits(int n = 0) : w((n + 31) / 32, 0), nbits(n) {}
  void set(int pos, int width, uint64_t v) {
    for (int i = 0; i < width; i++) {
      int b = pos + i;
      uint32_t bit = (v >> i) & 1;
      w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (bit << (b % 32));
    }
  }
  uint64_t get(int pos, int width) const {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
      int b = pos + i;
      v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1) << i;
    }
    return v;
  }
};

struct Packer {
  Bits bits;
  int pos;
  explicit Packer(int n) : bits(n), pos(n) {}
  void put(int64_t v, int width) {
    pos -= width;
    bits.set(pos, width, (uint64_t)v);
  }
};

struct Unpacker {
  const Bits &bits;
  int pos;
  Unpacker(const Bits &b) : bits(b), pos(b.nbits) {}
  int64_t take(int width) {
    pos -= width;
    return (int64_t)bits.get(pos, width);
  }
  int64_t take_signed(int width) {
    int64_t v = take(width);
    if (v >> (width - 1)) v -= (int64_t)1 << width;
    return v;
  }
};

template <std::size_t N>
void to_port(VlWide<N> &port, const Bits &b) {
  for (std::size_t i = 0; i < N; i++) port[i] = i < b.w.size() ? b.w[i] : 0;
}

template <std::size_t N>
Bits from_port(const VlWide<N> &port, int nbits) {
  Bits b(nbits);
  for (std::size_t i = 0; i < b.w.size() && i < N; i++) b.w[i] = port[i];
  return b;
}

Bits from_u64(uint64_t v, int nbits) {
  Bits b(nbits);
  b.set(0, nbits, v);
  return b;
}

// ============================================================================
// Record layouts of ids_pkg
// ============================================================================
Bits pack_mb(const MbSyn &m) {
  Packer p(1338);
  p.put(m.mb_addr, 16);
  p.put(m.field, 1);
  p.put(m.mb_class, 3);
  p.put(m.mb_type, 6);
  p.put(m.part, 2);
  for (int q = 3; q >= 0; q--) p.put(m.part_pred[q], 2);
  for (int q = 3; q >= 0; q--) p.put(m.sub_part[q], 2);
  p.put(m.transform_8x8, 1);
  p.put(m.i16_mode, 2);
  p.put(m.chroma_mode, 2);
  for (int b = 15; b >= 0; b--) p.put(m.prev_intra_flag[b], 1);
  for (int b = 15; b >= 0; b--) p.put(m.rem_intra_mode[b], 3);
  for (int l = 1; l >= 0; l--)
    for (int q = 3; q >= 0; q--) p.put(m.ref_idx[l][q], 5);
  for (int l = 1; l >= 0; l--)
    for (int b = 15; b >= 0; b--)
      for (int c = 1; c >= 0; c--) p.put(m.mvd[l][b][c], 16);
  p.put(m.cbp, 6);
  p.put(m.qp_delta, 7);
  p.put(m.resid, 1);
  for (int b = 15; b >= 0; b--) p.put(m.total_coeff_luma[b], 5);
  for (int c = 1; c >= 0; c--)
    for (int b = 3; b >= 0; b--) p.put(m.total_coeff_chroma[c][b], 5);
  for (int b = 15; b >= 0; b--) p.put(m.cbf_luma[b], 1);
  for (int c = 1; c >= 0; c--)
    for (int b = 3; b >= 0; b--) p.put(m.cbf_chroma_ac[c][b], 1);
  for (int c = 2; c >= 0; c--) p.put(m.cbf_dc[c], 1);
  if (p.pos != 0) {
    fprintf(stderr, "mb_syntax_t layout mismatch\n");
    exit(2);
  }
  return p.bits;
}

Bits pack_hdr(const SliceHdr &h) {
  Packer p(165);
  p.put(h.slice_num, 16);
  p.put(h.bank, 1);
  p.put(h.slice_type, 2);
  p.put(h.first_mb, 16);
  p.put(0, 16);  // frame_num
  p.put(0, 1);   // idr
  p.put(1, 2);   // nal_ref_idc
  p.put(h.mbaff, 1);
  p.put(h.direct_spatial, 1);
  p.put(h.num_ref_idx_l0_minus1, 5);
  p.put(h.num_ref_idx_l1_minus1, 5);
  p.put(0, 2);
  p.put(h.slice_qp, 6);
  p.put(h.disable_deblocking_idc, 2);
  p.put(h.filter_offset_a, 5);
  p.put(h.filter_offset_b, 5);
  p.put(0, 2);
  p.put(0, 3);
  p.put(0, 3);
  p.put((uint32_t)h.poc_top, 32);
  p.put((uint32_t)h.poc_bottom, 32);
  p.put(h.col_slot, 5);
  p.put(h.col_valid, 1);
  p.put(h.no_reference, 1);
  if (p.pos != 0) {
    fprintf(stderr, "slice_hdr_t layout mismatch\n");
    exit(2);
  }
  return p.bits;
}

struct NbMb {
  int avail, skip, intra, i_nxn, ipcm, bskipdirect, pair_field, t8x8, chroma_nz, cbp_chroma, cbf_dc;
};
struct NbEdge {
  int avail[4], tc[4], chroma_avail[2][2], tc_chroma[2][2], cbf[4], cbf_chroma[2][2], cbp_luma[2],
      ref_cond[2][2], abs_mvd[4][2][2];
};
struct NbRsp {
  int pair_a_avail, pair_a_field, pair_b_avail, pair_b_field;
  NbMb mb[2];
  NbEdge edge[2];
};

NbRsp unpack_nb(const Bits &b) {
  Unpacker u(b);
  NbRsp r;
  r.pair_a_avail = u.take(1);
  r.pair_a_field = u.take(1);
  r.pair_b_avail = u.take(1);
  r.pair_b_field = u.take(1);
  for (int s = 0; s < 2; s++) {
    NbMb &m = r.mb[s];
    m.avail = u.take(1);
    m.skip = u.take(1);
    m.intra = u.take(1);
    m.i_nxn = u.take(1);
    m.ipcm = u.take(1);
    m.bskipdirect = u.take(1);
    m.pair_field = u.take(1);
    m.t8x8 = u.take(1);
    m.chroma_nz = u.take(1);
    m.cbp_chroma = u.take(2);
    m.cbf_dc = u.take(3);
  }
  for (int s = 0; s < 2; s++) {
    NbEdge &e = r.edge[s];
    for (int i = 3; i >= 0; i--) e.avail[i] = u.take(1);
    for (int i = 3; i >= 0; i--) e.tc[i] = u.take(5);
    for (int c = 1; c >= 0; c--)
      for (int i = 1; i >= 0; i--) e.chroma_avail[c][i] = u.take(1);
    for (int c = 1; c >= 0; c--)
      for (int i = 1; i >= 0; i--) e.tc_chroma[c][i] = u.take(5);
    for (int i = 3; i >= 0; i--) e.cbf[i] = u.take(1);
    for (int c = 1; c >= 0; c--)
      for (int i = 1; i >= 0; i--) e.cbf_chroma[c][i] = u.take(1);
    for (int i = 1; i >= 0; i--) e.cbp_luma[i] = u.take(1);
    for (int l = 1; l >= 0; l--)
      for (int i = 1; i >= 0; i--) e.ref_cond[l][i] = u.take(1);
    for (int i = 3; i >= 0; i--)
      for (int l = 1; l >= 0; l--)
        for (int c = 1; c >= 0; c--) e.abs_mvd[i][l][c] = u.take(7);
  }
  return r;
}

struct Info {
  int mb_addr, mb_x, mb_y, field, bottom, mb_class, intra, t8x8, intra_mode[16], i16, cmode;
  int qp_y, qp_cb, qp_cr, cbp, resid, last, a_top, a_bot, b, c, d, a_field, b_field;
};

Info unpack_info(const Bits &bits) {
  Unpacker u(bits);
  Info i;
  i.mb_addr = u.take(16);
  i.mb_x = u.take(8);
  i.mb_y = u.take(8);
  i.field = u.take(1);
  i.bottom = u.take(1);
  i.mb_class = u.take(3);
  i.intra = u.take(1);
  i.t8x8 = u.take(1);
  for (int b = 15; b >= 0; b--) i.intra_mode[b] = u.take(4);
  i.i16 = u.take(2);
  i.cmode = u.take(2);
  i.qp_y = u.take(6);
  i.qp_cb = u.take(6);
  i.qp_cr = u.take(6);
  i.cbp = u.take(6);
  i.resid = u.take(1);
  i.last = u.take(1);
  i.a_top = u.take(1);
  i.a_bot = u.take(1);
  i.b = u.take(1);
  i.c = u.take(1);
  i.d = u.take(1);
  i.a_field = u.take(1);
  i.b_field = u.take(1);
  return i;
}

struct Dbf {
  int mb_addr, mb_x, mb_y, field, bottom, intra, t8x8, qp_y, slice_num, idc, off_a, off_b, nonzero;
  int used[2][4], slot[2][4], parity[2][4];
  int mv[2][16][2];
  int last;
};

Dbf unpack_dbf(const Bits &bits) {
  Unpacker u(bits);
  Dbf d;
  d.mb_addr = u.take(16);
  d.mb_x = u.take(8);
  d.mb_y = u.take(8);
  d.field = u.take(1);
  d.bottom = u.take(1);
  d.intra = u.take(1);
  d.t8x8 = u.take(1);
  d.qp_y = u.take(6);
  d.slice_num = u.take(16);
  d.idc = u.take(2);
  d.off_a = u.take_signed(5);
  d.off_b = u.take_signed(5);
  d.nonzero = u.take(16);
  for (int l = 1; l >= 0; l--)
    for (int q = 3; q >= 0; q--) {
      d.used[l][q] = u.take(1);
      d.slot[l][q] = u.take(5);
      d.parity[l][q] = u.take(1);
    }
  for (int l = 1; l >= 0; l--)
    for (int b = 15; b >= 0; b--)
      for (int c = 1; c >= 0; c--) d.mv[l][b][c] = u.take_signed(16);
  d.last = u.take(1);
  return d;
}

struct PartRec {
  int mb_addr, mb_x, mb_y, field, bottom, x4, y4, w4, h4, pred[2], ref[2], slot[2], parity[2];
  int mv[2][2];
  int bank, conceal, mb_last, pic_last;
  bool operator==(const PartRec &o) const { return memcmp(this, &o, sizeof(*this)) == 0; }
};

PartRec unpack_part(const Bits &bits) {
  Unpacker u(bits);
  PartRec p;
  memset(&p, 0, sizeof(p));
  p.mb_addr = u.take(16);
  p.mb_x = u.take(8);
  p.mb_y = u.take(8);
  p.field = u.take(1);
  p.bottom = u.take(1);
  p.x4 = u.take(2);
  p.y4 = u.take(2);
  p.w4 = u.take(3);
  p.h4 = u.take(3);
  for (int l = 1; l >= 0; l--) p.pred[l] = u.take(1);
  for (int l = 1; l >= 0; l--) p.ref[l] = u.take(5);
  for (int l = 1; l >= 0; l--) p.slot[l] = u.take(5);
  for (int l = 1; l >= 0; l--) p.parity[l] = u.take(1);
  for (int l = 1; l >= 0; l--)
    for (int c = 1; c >= 0; c--) p.mv[l][c] = u.take_signed(16);
  p.bank = u.take(1);
  p.conceal = u.take(1);
  p.mb_last = u.take(1);
  p.pic_last = u.take(1);
  return p;
}

ColBlk unpack_col(uint64_t v) {
  ColBlk c;
  c.mv[0] = (int16_t)(v & 0xffff);
  c.mv[1] = (int16_t)((v >> 16) & 0xffff);
  c.ref_idx = (v >> 32) & 31;
  c.slot = (v >> 40) & 31;
  c.parity = (v >> 45) & 1;
  c.list1 = (v >> 46) & 1;
  c.valid = (v >> 47) & 1;
  c.intra = (v >> 48) & 1;
  c.field = (v >> 49) & 1;
  c.reserved = (v >> 50) != 0 || ((v >> 37) & 7) != 0;
  return c;
}

const int kBlkX[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
const int kBlkY[16] = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};

// Merged partitions, as the output stage defines them
std::vector<PartRec> expected_parts(const MbOut &o) {
  struct M {
    int pred[2], ref[2], mv[2][2];
    bool operator==(const M &x) const { return memcmp(this, &x, sizeof(*this)) == 0; }
  };
  M m[16];
  for (int b = 0; b < 16; b++) {
    memset(&m[b], 0, sizeof(M));
    for (int l = 0; l < 2; l++) {
      int q = b / 4;
      m[b].pred[l] = o.pred[l][q];
      if (o.pred[l][q]) {
        m[b].ref[l] = o.ref[l][q];
        m[b].mv[l][0] = o.mv[l][b][0];
        m[b].mv[l][1] = o.mv[l][b][1];
      }
    }
  }
  auto at = [&](int x, int y) -> M & {
    for (int b = 0; b < 16; b++)
      if (kBlkX[b] == x && kBlkY[b] == y) return m[b];
    return m[0];
  };
  struct R {
    int x, y, w, h;
  };
  std::vector<R> rs;
  auto uniform = [&](int x, int y, int w, int h) {
    for (int j = y; j < y + h; j++)
      for (int i = x; i < x + w; i++)
        if (!(at(i, j) == at(x, y))) return false;
    return true;
  };
  bool q_uni[4], q_rows[4], q_cols[4];
  for (int q = 0; q < 4; q++) {
    int qx = (q % 2) * 2, qy = (q / 2) * 2;
    q_rows[q] = uniform(qx, qy, 2, 1) && uniform(qx, qy + 1, 2, 1);
    q_cols[q] = uniform(qx, qy, 1, 2) && uniform(qx + 1, qy, 1, 2);
    q_uni[q] = q_rows[q] && q_cols[q];
  }
  bool all_uni = q_uni[0] && q_uni[1] && q_uni[2] && q_uni[3];
  if (all_uni && uniform(0, 0, 4, 4)) rs.push_back({0, 0, 4, 4});
  else if (all_uni && uniform(0, 0, 4, 2) && uniform(0, 2, 4, 2)) {
    rs.push_back({0, 0, 4, 2});
    rs.push_back({0, 2, 4, 2});
  } else if (all_uni && uniform(0, 0, 2, 4) && uniform(2, 0, 2, 4)) {
    rs.push_back({0, 0, 2, 4});
    rs.push_back({2, 0, 2, 4});
  } else {
    for (int q = 0; q < 4; q++) {
      int qx = (q % 2) * 2, qy = (q / 2) * 2;
      if (q_uni[q]) rs.push_back({qx, qy, 2, 2});
      else if (q_rows[q]) {
        rs.push_back({qx, qy, 2, 1});
        rs.push_back({qx, qy + 1, 2, 1});
      } else if (q_cols[q]) {
        rs.push_back({qx, qy, 1, 2});
        rs.push_back({qx + 1, qy, 1, 2});
      } else {
        for (int s = 0; s < 4; s++) rs.push_back({qx + s % 2, qy + s / 2, 1, 1});
      }
    }
  }
  std::vector<PartRec> out;
  for (size_t i = 0; i < rs.size(); i++) {
    PartRec p;
    memset(&p, 0, sizeof(p));
    const M &mm = at(rs[i].x, rs[i].y);
    int q = (rs[i].y / 2) * 2 + rs[i].x / 2;
    p.mb_addr = o.mb_addr;
    p.mb_x = o.mb_x;
    p.mb_y = o.mb_y;
    p.field = o.field;
    p.bottom = o.bottom;
    p.x4 = rs[i].x;
    p.y4 = rs[i].y;
    p.w4 = rs[i].w;
    p.h4 = rs[i].h;
    for (int l = 0; l < 2; l++) {
      p.pred[l] = mm.pred[l];
      p.ref[l] = mm.ref[l];
      p.slot[l] = mm.pred[l] ? o.slot[l][q] : 0;
      p.parity[l] = mm.pred[l] ? o.parity[l][q] : 0;
      p.mv[l][0] = mm.mv[l][0];
      p.mv[l][1] = mm.mv[l][1];
    }
    p.bank = o.bank;
    p.conceal = o.grey || o.conceal;
    p.mb_last = i + 1 == rs.size();
    p.pic_last = 0;
    out.push_back(p);
  }
  return out;
}

// A marker record (no prediction, no concealment) ends a slice bank for
// ids_mci. ids_mbp sends one as it releases each slice, the last of the
// picture with pic_last set.
bool is_marker(const PartRec &p) { return p.pred[0] == 0 && p.pred[1] == 0 && !p.conceal; }

std::vector<PartRec> expected_parts_all(const std::vector<MbOut> &mbs) {
  std::vector<PartRec> out;
  for (auto &o : mbs)
    if (o.inter)
      for (auto &p : expected_parts(o)) out.push_back(p);
  return out;
}

// ============================================================================
// Stimulus
// ============================================================================
struct SlicePlan {
  SliceHdr hdr;
  std::vector<MbSyn> mbs;
  int end_err = 0;
};

struct PicPlan {
  PicCfg cfg;
  int type = kSliceP;
  std::vector<SlicePlan> slices;
  std::vector<int> inferred_field;  // per pair, the flag a decoder infers
  // A record past the picture's last macroblock, sent after a slice that
  // ends there; it must be dropped
  int stray_valid = 0;
  MbSyn stray;
  // Units (pairs in MBAFF) no slice covers, before a slice and after the last
  int gap_units = 0;
  int tail_units = 0;
};

std::mt19937 rng;

int rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int percent) { return rnd(0, 99) < percent; }

// Damage rates of the random pictures. +damage raises them, so that every
// picture meets uncovered pairs, slices closed by an error, dropped slices and
// pairs left after the last slice.
struct Damage {
  int gap = 10;
  int lead = 0;
  int error = 15;
  int drop = 8;
  int tail = 0;
} damage;

int rand_mvd() {
  if (chance(10)) return rnd(-2048, 2047);
  return rnd(-12, 12);
}

void fill_residual(MbSyn &m) {
  for (int b = 0; b < 16; b++) {
    int coded = (m.cbp >> (b / 4)) & 1;
    m.total_coeff_luma[b] = coded ? rnd(0, 16) : 0;
    m.cbf_luma[b] = m.total_coeff_luma[b] != 0;
  }
  int cbpc = m.cbp >> 4;
  for (int c = 0; c < 2; c++) {
    for (int b = 0; b < 4; b++) {
      m.total_coeff_chroma[c][b] = cbpc == 2 ? rnd(0, 15) : 0;
      m.cbf_chroma_ac[c][b] = m.total_coeff_chroma[c][b] != 0;
    }
    m.cbf_dc[c + 1] = cbpc != 0 && chance(70);
  }
}

MbSyn make_mb(int addr, int slice_type, int num_l0, int num_l1, bool inference) {
  MbSyn m;
  m.mb_addr = addr;
  int pick = rnd(0, 99);
  bool intra = slice_type == kSliceI || pick < 15;
  if (intra) {
    int k = rnd(0, 99);
    m.mb_class = k < 60 ? kINxN : (k < 92 ? kI16x16 : kIPcm);
    m.chroma_mode = rnd(0, 3);
    if (m.mb_class == kINxN) {
      m.transform_8x8 = chance(35);
      for (int b = 0; b < 16; b++) {
        m.prev_intra_flag[b] = chance(50);
        m.rem_intra_mode[b] = rnd(0, 7);
      }
      m.cbp = rnd(0, 47);
    } else if (m.mb_class == kI16x16) {
      m.i16_mode = rnd(0, 3);
      m.cbp = (chance(50) ? 15 : 0) | (rnd(0, 2) << 4);
      m.cbf_dc[0] = chance(60);
    } else {
      m.cbp = 47;
    }
  } else if (pick < 40) {
    m.mb_class = slice_type == kSliceB ? kBSkip : kPSkip;
    for (int q = 0; q < 4; q++) m.part_pred[q] = slice_type == kSliceB ? kDirect : kL0;
  } else {
    m.mb_class = kInter;
    bool b = slice_type == kSliceB;
    auto dir = [&]() { return b ? rnd(0, 2) : kL0; };
    int kind = rnd(0, b ? 4 : 3);
    if (kind == 4) {
      m.part = k16x16;
      for (int q = 0; q < 4; q++) m.part_pred[q] = kDirect;
    } else {
      m.part = kind;
      if (m.part == k16x16) {
        int d = dir();
        for (int q = 0; q < 4; q++) m.part_pred[q] = d;
      } else if (m.part == k16x8) {
        int d0 = dir(), d1 = dir();
        m.part_pred[0] = m.part_pred[1] = d0;
        m.part_pred[2] = m.part_pred[3] = d1;
      } else if (m.part == k8x16) {
        int d0 = dir(), d1 = dir();
        m.part_pred[0] = m.part_pred[2] = d0;
        m.part_pred[1] = m.part_pred[3] = d1;
      } else {
        for (int q = 0; q < 4; q++) {
          m.part_pred[q] = b && chance(25) ? kDirect : dir();
          m.sub_part[q] = rnd(0, 3);
        }
      }
    }
    // Reference indices and differences per partition
    int ref_any[2][4];
    for (int l = 0; l < 2; l++)
      for (int q = 0; q < 4; q++) ref_any[l][q] = rnd(0, (l ? num_l1 : num_l0) - 1);
    for (int l = 0; l < 2; l++) {
      if (m.part == k16x8) {
        ref_any[l][1] = ref_any[l][0];
        ref_any[l][3] = ref_any[l][2];
      } else if (m.part == k8x16) {
        ref_any[l][2] = ref_any[l][0];
        ref_any[l][3] = ref_any[l][1];
      } else if (m.part == k16x16) {
        for (int q = 1; q < 4; q++) ref_any[l][q] = ref_any[l][0];
      }
      for (int q = 0; q < 4; q++) {
        bool used = m.part_pred[q] != kDirect && (m.part_pred[q] == kBi || m.part_pred[q] == l);
        m.ref_idx[l][q] = used ? ref_any[l][q] : 0;
      }
    }
    // Motion vector differences, replicated over each (sub-)partition
    for (int l = 0; l < 2; l++) {
      int part_mvd[16][2];
      for (int b = 0; b < 16; b++) {
        part_mvd[b][0] = rand_mvd();
        part_mvd[b][1] = rand_mvd();
      }
      for (int b = 0; b < 16; b++) {
        int q = b / 4;
        bool used = m.part_pred[q] != kDirect && (m.part_pred[q] == kBi || m.part_pred[q] == l);
        int src;
        int x = kBlkX[b], y = kBlkY[b];
        if (m.part == k16x16) src = 0;
        else if (m.part == k16x8) src = (y / 2) * 8;
        else if (m.part == k8x16) src = (x / 2) * 4;
        else {
          int qx = (q % 2) * 2, qy = (q / 2) * 2;
          int sx = x, sy = y;
          switch (m.sub_part[q]) {
            case kSub8x8: sx = qx; sy = qy; break;
            case kSub8x4: sx = qx; break;
            case kSub4x8: sy = qy; break;
            default: break;
          }
          src = 0;
          for (int k = 0; k < 16; k++)
            if (kBlkX[k] == sx && kBlkY[k] == sy) src = k;
        }
        m.mvd[l][b][0] = used ? part_mvd[src][0] : 0;
        m.mvd[l][b][1] = used ? part_mvd[src][1] : 0;
      }
    }
    m.cbp = chance(30) ? 0 : rnd(0, 47);
    bool small_parts = false;
    if (m.part == k8x8)
      for (int q = 0; q < 4; q++)
        small_parts |= (m.part_pred[q] == kDirect) ? !inference : m.sub_part[q] != kSub8x8;
    m.transform_8x8 = !small_parts && (m.cbp & 15) && chance(40);
  }
  fill_residual(m);
  if (m.mb_class == kIPcm) {
    for (int b = 0; b < 16; b++) m.total_coeff_luma[b] = 16;
  }
  bool has_delta = m.mb_class == kI16x16 || ((m.cbp != 0) && m.mb_class != kIPcm &&
                                              m.mb_class != kPSkip && m.mb_class != kBSkip);
  m.qp_delta = has_delta ? rnd(-26, 25) : 0;
  m.resid = (m.mb_class == kIPcm || m.mb_class == kI16x16 || m.cbp != 0) &&
            m.mb_class != kPSkip && m.mb_class != kBSkip;
  return m;
}

// ============================================================================
// Test bench
// ============================================================================
struct ReadBurst {
  int tag;
  uint64_t addr;
  int beats;
  int sent = 0;
  uint64_t ready_at;
  bool err = false;
};

struct WriteBurst {
  uint64_t addr;
  int tag;
  int beats;
  int got = 0;
};

class Bench {
 public:
  explicit Bench(bool small_build) : small_(small_build) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vids_mbp_tb>(ctx_.get());
  }
  ~Bench() { top_->final(); }

  int errors = 0;
  int checks = 0;
  long strays = 0;
  // +hold_out stops every back-end stream for runs of cycles, started at
  // random and after every slice marker, so that a marker waits in
  // ids_mbp_out while the sequencer reaches the next bank release.
  bool hold_out = false;
  // +mb_interval= spaces macroblock records at least that many cycles
  // apart, as slow entropy decoding does, so that the co-located prefetch
  // runs ahead of the engine and fills both staging registers.
  int mb_interval = 0;
  long marker_waits = 0;
  long gap_entries = 0;
  long col_ahead_cycles = 0;
  // Co-located records requested in B pictures whose B slices share one
  // co-located slot, and requests of a record already read in the picture
  long col_pictures = 0;
  long col_reads = 0;
  long col_rereads = 0;
  // Co-located reads at the picture end. +read_latency= answers every read
  // that many cycles after its request, +read_err= gives that percentage of
  // bursts an error response on the first beat, +axi_ids holds a request
  // while a burst of the same AXI ID is open, as ids_axi does, and
  // +read_open= caps the bursts open.
  int read_latency = 0;
  int read_err_percent = 0;
  bool axi_ids = false;
  int read_open_max = 0;
  long end_waiting = 0;
  long end_open = 0;
  long err_bursts = 0;
  uint64_t end_wait_max = 0;

  void fail(const char *what, int pic, int mb, long exp, long got) {
    if (errors < 40)
      fprintf(stderr, "MISMATCH pic %d mb %d %s: expected %ld got %ld\n", pic, mb, what, exp, got);
    errors++;
  }
  void expect(const char *what, int pic, int mb, long exp, long got) {
    checks++;
    if (exp != got) fail(what, pic, mb, exp, got);
  }

  void reset() {
    top_->rst_n = 0;
    for (int i = 0; i < 5; i++) tick();
    top_->rst_n = 1;
    tick();
    if (top_->w_mb_syntax != 1338 || top_->w_slice_hdr != 165 || top_->w_nb_ctx != 380 ||
        top_->w_mb_info != 140 || top_->w_dbf_info != 1167 || top_->w_mv_part != 136) {
      fprintf(stderr, "record widths differ from the test's field tables\n");
      exit(2);
    }
  }

  bool run_picture(const PicPlan &plan, int pic_index, int reset_after = 0);

  // A spaced run is aimed at the next record waiting staged behind the one
  // in use, and has tested nothing if that never happened.
  void col_summary() {
    printf("co-located records in B pictures of one co-located slot: %ld pictures, %ld read, %ld read "
           "again; cycles with the next record staged behind the one in use %ld\n",
           col_pictures, col_reads, col_rereads, col_ahead_cycles);
    if (mb_interval > 0 && (col_pictures == 0 || col_ahead_cycles == 0)) {
      printf("spaced run without the next co-located record staged behind the one in use\n");
      errors++;
    }
  }
  // A run aimed at reads left at the picture end has tested nothing if no
  // picture ended with a request waiting, with bursts open and with an
  // error burst among them.
  void end_summary(bool aimed) {
    printf("co-located reads at the picture end: %ld pictures with a request waiting, %ld with bursts "
           "open, %ld error bursts, longest wait for the done event %llu cycles\n",
           end_waiting, end_open, err_bursts, (unsigned long long)end_wait_max);
    if (aimed && (end_waiting == 0 || end_open == 0 || err_bursts == 0)) {
      printf("run without a picture end that leaves co-located reads behind\n");
      errors++;
    }
  }
  bool was_reset = false;
  Model model;

 private:
  bool small_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vids_mbp_tb> top_;
  uint64_t cycle_ = 0;
  std::map<uint64_t, std::array<uint8_t, 16>> mem_;
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<std::pair<uint64_t, int>> write_rsp_;
  int ready_percent_ = 70;
  int latency_ = 0;
  int hold_left_ = 0;
  bool wait_seen_ = false;

 public:
  void set_perf(int ready, int latency) {
    ready_percent_ = ready;
    latency_ = latency;
  }
  long perf_cycles[3] = {}, perf_mbs[3] = {};

 private:

  void tick() {
    top_->clk = 0;
    top_->eval();
    dump();
    top_->clk = 1;
    top_->eval();
    cycle_++;
    dump();
  }
#ifdef MBP_TRACE
  std::unique_ptr<VerilatedVcdC> vcd_;
 public:
  int trace_pic = -1;
  void trace_open() {
    Verilated::traceEverOn(true);
    vcd_ = std::make_unique<VerilatedVcdC>();
    top_->trace(vcd_.get(), 99);
    vcd_->open("mbp.vcd");
  }
  int cur_pic = 0;
  void dump() {
    if (vcd_ && cur_pic >= trace_pic) vcd_->dump(2 * cycle_ + (top_->clk ? 1 : 0));
  }
 private:
#else
  void dump() {}
#endif
  void memory_side();
  void set_dpb(const PicCfg &cfg);
  int open_reads() const {
    int n = 0;
    for (const ReadBurst &r : reads_) n += r.sent < r.beats;
    return n;
  }
};

void Bench::set_dpb(const PicCfg &cfg) {
  top_->width_mbs = cfg.width;
  top_->height_mbs = cfg.height;
  top_->mbaff = cfg.mbaff;
  top_->direct_8x8_inference = cfg.direct_8x8_inference;
  top_->entropy_coding_mode = cfg.entropy_coding_mode;
  top_->constrained_intra_pred = cfg.constrained_intra_pred;
  top_->pic_init_qp_minus26 = cfg.pic_init_qp_minus26 & 0x7f;
  top_->chroma_qp_index_offset = cfg.chroma_qp_index_offset & 0x1f;
  top_->second_chroma_qp_index_offset = cfg.second_chroma_qp_index_offset & 0x1f;
  top_->cur_slot = cfg.cur_slot;
  uint32_t valid = 0, lt = 0, ref = 0;
  for (int i = 0; i < kNumSlots; i++) {
    valid |= cfg.dpb[i].valid << i;
    lt |= cfg.dpb[i].long_term << i;
    ref |= cfg.dpb[i].ref << i;
    top_->dpb_poc_top[i] = (uint32_t)cfg.dpb[i].poc_top;
    top_->dpb_poc_bottom[i] = (uint32_t)cfg.dpb[i].poc_bottom;
  }
  top_->dpb_valid = valid;
  top_->dpb_long_term = lt;
  top_->dpb_ref = ref;
  Bits bases(kNumSlots * 40);
  for (int i = 0; i < kNumSlots; i++) bases.set(i * 40, 40, cfg.dpb[i].motion_base);
  to_port(top_->dpb_motion_base, bases);
}

// Memory agents on the co-located read and write ports
void Bench::memory_side() {
  // Read requests
  top_->rd_req_ready = chance(ready_percent_);
  if (axi_ids) {
    for (const ReadBurst &r : reads_)
      if (r.sent < r.beats && (r.tag & 7) == (top_->rd_req_tag & 7)) top_->rd_req_ready = 0;
  }
  if (read_open_max && open_reads() >= read_open_max) top_->rd_req_ready = 0;
  top_->rd_rsp_valid = 0;
  std::vector<size_t> ready_bursts;
  for (size_t i = 0; i < reads_.size(); i++)
    if (reads_[i].ready_at <= cycle_) ready_bursts.push_back(i);
  if (!ready_bursts.empty() && chance(80)) {
    ReadBurst &r = reads_[ready_bursts[rnd(0, (int)ready_bursts.size() - 1)]];
    uint64_t a = r.addr + 16 * r.sent;
    auto it = mem_.find(a);
    Bits data(128);
    if (it != mem_.end())
      for (int k = 0; k < 16; k++) data.set(k * 8, 8, it->second[k]);
    to_port(top_->rd_rsp_data, data);
    top_->rd_rsp_valid = 1;
    top_->rd_rsp_tag = r.tag;
    top_->rd_rsp_err = r.err && r.sent == 0;
    r.sent++;
    top_->rd_rsp_last = r.sent == r.beats;
  }
  // Write agents
  top_->wr_req_ready = chance(ready_percent_);
  top_->wr_dat_ready = chance(ready_percent_);
  top_->wr_rsp_valid = 0;
  if (!write_rsp_.empty() && write_rsp_.front().first <= cycle_) {
    top_->wr_rsp_valid = 1;
    top_->wr_rsp_tag = write_rsp_.front().second;
    top_->wr_rsp_err = 0;
    write_rsp_.pop_front();
  }
}

bool Bench::run_picture(const PicPlan &plan, int pic, int reset_after) {
  was_reset = false;
  const PicCfg &cfg = plan.cfg;
  int pic_mbs = cfg.width * cfg.height;
  model.start_picture(cfg);
  set_dpb(cfg);
#ifdef MBP_TRACE
  cur_pic = pic;
#endif

  // Planned decoder events
  struct Ev {
    int kind;   // 1 slice start, 2 request, 3 mb, 4 slice end, 5 pic end, 6 stray mb
    int slice;
    int mb;
    int field;  // requests: field flag in use
    int held;   // requests: index of a held top record to take into the model first
  };
  std::vector<Ev> evs;
  int position = 0;
  for (size_t s = 0; s < plan.slices.size(); s++) {
    const std::vector<MbSyn> &mbs = plan.slices[s].mbs;
    evs.push_back({1, (int)s, -1, 0, -1});
    // Hold runs send a dropped slice's start alone, as the entropy decoders
    // do. The store keeps no spill order for macroblocks of such a slice.
    if (hold_out && plan.slices[s].hdr.first_mb < position) continue;
    position = plan.slices[s].hdr.first_mb;
    if (!mbs.empty()) position = std::max(position, mbs.back().mb_addr + 1);
    for (size_t m = 0; m < mbs.size(); m++) {
      const MbSyn &mb = mbs[m];
      bool top = cfg.mbaff && !(mb.mb_addr & 1);
      bool skip = mb.mb_class == kPSkip || mb.mb_class == kBSkip;
      // A skipped top macroblock is held until the bottom one is decoded
      if (top && skip && m + 1 < mbs.size() && mbs[m + 1].mb_class != kPSkip &&
          mbs[m + 1].mb_class != kBSkip) {
        evs.push_back({2, (int)s, (int)m, plan.inferred_field[mb.mb_addr / 2], -1});
        evs.push_back({2, (int)s, (int)m + 1, mbs[m + 1].field, (int)m});
        evs.push_back({3, (int)s, (int)m, 0, -1});
        evs.push_back({3, (int)s, (int)m + 1, 0, -1});
        m++;
        continue;
      }
      if (cfg.mbaff && !skip && chance(25)) evs.push_back({2, (int)s, (int)m, !mb.field, -1});
      evs.push_back({2, (int)s, (int)m, mb.field, -1});
      evs.push_back({3, (int)s, (int)m, 0, -1});
    }
    if (plan.slices[s].end_err) evs.push_back({4, (int)s, -1, 0, -1});
  }
  if (plan.stray_valid) evs.push_back({6, -1, -1, 0, -1});
  evs.push_back({5, -1, -1, 0, -1});

  // Nothing of an earlier picture's reads may be open at its start
  int open_before = open_reads();
  if (open_before) fail("read bursts of an earlier picture open at the picture start", pic, -1, 0, open_before);

  // Co-located reads go only to the motion buffer of a B slice's
  // RefPicList1[0], inside the picture
  std::set<int> read_slots;
  for (const SlicePlan &sp : plan.slices)
    if (sp.hdr.slice_type == kSliceB && sp.hdr.col_valid) read_slots.insert(sp.hdr.col_slot);
  auto read_in_picture = [&](uint64_t addr) {
    for (int slot : read_slots) {
      uint64_t base = cfg.dpb[slot].motion_base;
      if (addr >= base && addr < base + 128ull * pic_mbs) return true;
    }
    return false;
  };

  // Pulse the picture start
  top_->pic_start = 1;
  tick();
  top_->pic_start = 0;
  uint64_t start_cycle = cycle_;

  size_t ev = 0;
  size_t table_slice = 0;
  int table_step = 0;
  std::vector<int> table_done(plan.slices.size(), 0);
  int bank_busy[2] = {0, 0};
  int req_wait = 0;
  NbExp nb_exp;
  bool col_done = false;
  std::vector<Info> itq, ipr;
  std::vector<Dbf> dbf;
  std::vector<PartRec> refp, mcip;
  uint64_t idle = 0;
  int releases = 0;
  long concealed_at_done = -1;
  long drop_pulses = 0;
  long conceal_before = model.count_conceal;
  long dropped_before = model.count_dropped;
  std::set<uint64_t> col_addrs;
  uint64_t next_mb_cycle = 0;
  long col_reads_pic = 0;
  long col_rereads_pic = 0;
  bool slices_done = false;
  uint64_t slices_done_cycle = 0;
  int read_done_events = 0;
  bool read_outside = false;
  bool read_after_done = false;

  while (true) {
    // ------------------------------------------------------------ inputs
    top_->tab_valid = 0;
    top_->hdr_valid = 0;
    if (table_slice < plan.slices.size()) {
      const SlicePlan &sp = plan.slices[table_slice];
      int bank = sp.hdr.bank;
      int n0 = sp.hdr.num_ref_idx_l0_minus1 + 1;
      int n1 = sp.hdr.slice_type == kSliceB ? sp.hdr.num_ref_idx_l1_minus1 + 1 : 0;
      if (table_step == 0 && bank_busy[bank]) {
      } else if (table_step < n0 + n1) {
        int list = table_step >= n0;
        int idx = list ? table_step - n0 : table_step;
        top_->tab_valid = 1;
        top_->tab_bank = bank;
        top_->tab_list = list;
        top_->tab_idx = idx;
        top_->tab_entry_valid = sp.hdr.list_valid[list][idx];
        top_->tab_slot = sp.hdr.list_slot[list][idx];
        table_step++;
      } else {
        top_->hdr_valid = 1;
        to_port(top_->hdr, pack_hdr(sp.hdr));
        bank_busy[bank] = 1;
        table_done[table_slice] = 1;
        table_slice++;
        table_step = 0;
      }
    }

    top_->syn_valid = 0;
    top_->nb_req_valid = 0;
    if (ev < evs.size()) {
      const Ev &e = evs[ev];
      const SlicePlan *sp = e.slice >= 0 ? &plan.slices[e.slice] : nullptr;
      bool table_ok = !sp || table_done[e.slice];
      if (e.kind == 1 && table_ok && !top_->hdr_valid) {
        top_->syn_valid = 1;
        top_->syn_kind = kSynSliceStart;
        to_port(top_->hdr, pack_hdr(sp->hdr));
      } else if (e.kind == 2 && req_wait == 0) {
        top_->nb_req_valid = 1;
        top_->nb_req_mb_addr = sp->mbs[e.mb].mb_addr;
        top_->nb_req_field = e.field;
      } else if ((e.kind == 3 || e.kind == 6) && cycle_ >= next_mb_cycle) {
        top_->syn_valid = 1;
        top_->syn_kind = kSynMb;
        to_port(top_->syn_mb, pack_mb(e.kind == 6 ? plan.stray : sp->mbs[e.mb]));
      } else if (e.kind == 4) {
        top_->syn_valid = 1;
        top_->syn_kind = kSynSliceEnd;
        top_->syn_err = 1;
        top_->syn_next_mb = 0;
      } else if (e.kind == 5) {
        top_->syn_valid = 1;
        top_->syn_kind = kSynPicEnd;
      }
    }
    top_->itq_ready = chance(ready_percent_);
    top_->ipr_ready = chance(ready_percent_);
    top_->dbf_ready = chance(ready_percent_);
    top_->ref_ready = chance(ready_percent_);
    top_->mci_ready = chance(ready_percent_);
    if (hold_out) {
      if (hold_left_ == 0 && chance(1)) hold_left_ = rnd(20, 200);
      if (hold_left_ > 0) {
        hold_left_--;
        top_->itq_ready = 0;
        top_->ipr_ready = 0;
        top_->dbf_ready = 0;
        top_->ref_ready = 0;
        top_->mci_ready = 0;
      }
    }
    memory_side();

    // ------------------------------------------------------------ sample
    top_->clk = 0;
    top_->eval();
    dump();
    bool progress = false;
    if (hold_out && top_->marker_sent) hold_left_ = std::max(hold_left_, rnd(40, 200));
    if (top_->marker_wait && !wait_seen_) marker_waits++;
    wait_seen_ = top_->marker_wait;
    if (top_->gap_entry) gap_entries++;
    if (top_->col_ahead) col_ahead_cycles++;

    if (ev < evs.size()) {
      const Ev &e = evs[ev];
      const SlicePlan *sp = e.slice >= 0 ? &plan.slices[e.slice] : nullptr;
      if (top_->syn_valid && top_->syn_ready) {
        if (e.kind == 1) model.slice_start(sp->hdr);
        if (e.kind == 3 || e.kind == 6) {
          const MbSyn &m = e.kind == 6 ? plan.stray : sp->mbs[e.mb];
          model.syntax_update(m);
          model.decode(m);
          next_mb_cycle = cycle_ + mb_interval;
          if (e.kind == 6) strays++;
        }
        if (e.kind == 5) model.picture_end();
        ev++;
        progress = true;
      } else if (e.kind == 2 && req_wait == 0 && top_->nb_req_valid && top_->nb_req_ready) {
        if (e.held >= 0) model.syntax_update(sp->mbs[e.held]);
        nb_exp = model.neighbour_context(sp->hdr, sp->mbs[e.mb].mb_addr, e.field);
        req_wait = 1;
        progress = true;
      }
    }
    if (req_wait && top_->nb_rsp_valid) {
      const Ev &e = evs[ev];
      int addr = plan.slices[e.slice].mbs[e.mb].mb_addr;
      NbRsp r = unpack_nb(from_port(top_->nb_rsp, 380));
      const NbExp &x = nb_exp;
      expect("nb a avail", pic, addr, x.a_avail, r.mb[0].avail);
      expect("nb b avail", pic, addr, x.b_avail, r.mb[1].avail);
      expect("nb pair a avail", pic, addr, x.pair_a_avail, r.pair_a_avail);
      expect("nb pair b avail", pic, addr, x.pair_b_avail, r.pair_b_avail);
      expect("nb pair a field", pic, addr, x.pair_a_field, r.pair_a_field);
      expect("nb pair b field", pic, addr, x.pair_b_field, r.pair_b_field);
      // abs_mvd values above 32 all give the same ctxIdxInc
      auto mvd_eq = [](int a, int b) { return a > 32 ? b > 32 : a == b; };
      for (int s = 0; s < 2; s++) {
        int av = s ? x.b_avail : x.a_avail;
        const NbMb &m = r.mb[s];
        const NbEdge &g = r.edge[s];
        if (!av) {
          for (int i = 0; i < 4; i++) expect("nb edge unavailable", pic, addr, 0, g.avail[i]);
          continue;
        }
        expect("nb skip", pic, addr, x.skip[s], m.skip);
        expect("nb intra", pic, addr, x.intra[s], m.intra);
        expect("nb i_nxn", pic, addr, x.i_nxn[s], m.i_nxn);
        expect("nb ipcm", pic, addr, x.ipcm[s], m.ipcm);
        expect("nb b_skip_direct", pic, addr, x.bskipdirect[s], m.bskipdirect);
        expect("nb t8x8", pic, addr, x.t8x8[s], m.t8x8);
        expect("nb chroma_nz", pic, addr, x.chroma_nz[s], m.chroma_nz);
        expect("nb cbp chroma bin0", pic, addr, x.cbp_chroma[s] != 0, m.cbp_chroma != 0);
        expect("nb cbp chroma bin1", pic, addr, x.cbp_chroma[s] == 2, m.cbp_chroma == 2);
        for (int c = 0; c < 3; c++) expect("nb cbf dc", pic, addr, x.cbf_dc[s][c], (m.cbf_dc >> c) & 1);
        for (int i = 0; i < 4; i++) {
          expect("nb edge avail", pic, addr, x.edge_avail[s][i], g.avail[i]);
          expect("nb total coeff", pic, addr, x.tc[s][i], g.tc[i]);
          expect("nb cbf", pic, addr, x.cbf[s][i], g.cbf[i]);
          for (int l = 0; l < 2; l++)
            for (int c = 0; c < 2; c++) {
              checks++;
              if (!mvd_eq(x.abs_mvd[s][i][l][c], g.abs_mvd[i][l][c]))
                fail("nb abs mvd", pic, addr, x.abs_mvd[s][i][l][c], g.abs_mvd[i][l][c]);
            }
        }
        for (int k = 0; k < 2; k++) {
          expect("nb cbp luma cond", pic, addr, x.cbp_luma_cond[s][k], !g.cbp_luma[k]);
          for (int l = 0; l < 2; l++) expect("nb ref cond", pic, addr, x.ref_cond[s][l][k], g.ref_cond[l][k]);
          for (int c = 0; c < 2; c++) {
            expect("nb chroma total coeff", pic, addr, x.tc_chroma[s][c][k], g.tc_chroma[c][k]);
            expect("nb chroma cbf", pic, addr, x.cbf_chroma[s][c][k], g.cbf_chroma[c][k]);
          }
        }
      }
      req_wait = 0;
      ev++;
      progress = true;
    }
    if (top_->mbp_release) {
      bank_busy[top_->mbp_release_bank] = 0;
      releases++;
    }
    if (top_->itq_valid && top_->itq_ready) {
      itq.push_back(unpack_info(from_port(top_->itq_data, 140)));
      progress = true;
    }
    if (top_->ipr_valid && top_->ipr_ready) ipr.push_back(unpack_info(from_port(top_->ipr_data, 140)));
    if (top_->dbf_valid && top_->dbf_ready) dbf.push_back(unpack_dbf(from_port(top_->dbf_data, 1167)));
    if (top_->ref_valid && top_->ref_ready) refp.push_back(unpack_part(from_port(top_->ref_data, 136)));
    if (top_->mci_valid && top_->mci_ready) mcip.push_back(unpack_part(from_port(top_->mci_data, 136)));
    if (top_->col_done) {
      col_done = true;
      concealed_at_done = (long)top_->concealed_mbs;
    }
    if (top_->mbp_err & (1u << 8)) drop_pulses++;

    // Picture end and the co-located read completion
    if (top_->slices_done) {
      slices_done = true;
      slices_done_cycle = cycle_;
      end_waiting += top_->rd_req_valid;
      end_open += open_reads() > 0;
    }
    if (top_->col_rd_done) {
      read_done_events++;
      if (!slices_done) fail("co-located reads done before the picture end", pic, -1, 0, 0);
      if (top_->rd_req_valid) fail("co-located reads done with a request waiting", pic, -1, 0, 1);
      if (open_reads()) fail("co-located reads done with bursts open", pic, -1, 0, open_reads());
      if (slices_done) end_wait_max = std::max(end_wait_max, cycle_ - slices_done_cycle);
    }
    if (top_->rd_req_valid && read_done_events && !read_after_done) {
      fail("co-located read raised after the done event", pic, -1, 0, (long)top_->rd_req_addr);
      read_after_done = true;
    }
    if (top_->rd_req_valid && !read_in_picture(top_->rd_req_addr) && !read_outside) {
      fail("co-located read outside the picture's co-located records", pic, -1, 0, (long)top_->rd_req_addr);
      read_outside = true;
    }

    // Memory port handshakes
    if (top_->rd_req_valid && top_->rd_req_ready) {
      ReadBurst r;
      r.tag = top_->rd_req_tag;
      r.addr = top_->rd_req_addr;
      r.beats = top_->rd_req_len + 1;
      r.ready_at = cycle_ + (read_latency ? read_latency : latency_ ? latency_ : rnd(5, 60));
      r.err = read_err_percent && chance(read_err_percent);
      err_bursts += r.err;
      progress = true;
      // A record is one request, or two with the second half tagged odd
      if (!(r.tag & 1)) {
        col_reads_pic++;
        if (!col_addrs.insert(r.addr).second) col_rereads_pic++;
      }
      if (r.addr % 16 || (r.addr / 4096) != ((r.addr + 16 * r.beats - 1) / 4096))
        fail("read burst crosses 4 KB or is unaligned", pic, 0, 0, (long)r.addr);
      reads_.push_back(r);
    }
    if (top_->rd_rsp_valid) {
      progress = true;
      for (size_t i = 0; i < reads_.size(); i++)
        if (reads_[i].sent == reads_[i].beats) {
          reads_.erase(reads_.begin() + i);
          break;
        }
    }
    if (top_->wr_req_valid && top_->wr_req_ready) {
      WriteBurst w;
      w.addr = top_->wr_req_addr;
      w.tag = top_->wr_req_tag;
      w.beats = top_->wr_req_len + 1;
      if (w.addr % (16 * w.beats) || (w.addr / 4096) != ((w.addr + 16 * w.beats - 1) / 4096))
        fail("write burst not aligned to its size", pic, 0, 0, (long)w.addr);
      writes_.push_back(w);
    }
    if (top_->wr_dat_valid && top_->wr_dat_ready) {
      if (writes_.empty()) {
        fail("write data without request", pic, 0, 0, 0);
      } else {
        WriteBurst &w = writes_.front();
        Bits d = from_port(top_->wr_dat_data, 128);
        std::array<uint8_t, 16> line;
        for (int k = 0; k < 16; k++) line[k] = d.get(k * 8, 8);
        mem_[w.addr + 16 * w.got] = line;
        w.got++;
        if ((w.got == w.beats) != (bool)top_->wr_dat_last) fail("write last flag", pic, 0, 1, 0);
        if (w.got == w.beats) {
          write_rsp_.push_back({cycle_ + rnd(3, 40), w.tag});
          writes_.pop_front();
        }
      }
    }

    top_->clk = 1;
    top_->eval();
    cycle_++;
    dump();

    // Reset in the middle of the picture; the next picture starts in the
    // first cycle after it.
    if (reset_after && cycle_ - start_cycle >= (uint64_t)reset_after) {
      top_->rst_n = 0;
      top_->syn_valid = 0;
      top_->nb_req_valid = 0;
      top_->tab_valid = 0;
      top_->hdr_valid = 0;
      top_->rd_rsp_valid = 0;
      top_->wr_rsp_valid = 0;
      for (int i = 0; i < 3; i++) tick();
      top_->rst_n = 1;
      reads_.clear();
      writes_.clear();
      write_rsp_.clear();
      was_reset = true;
      return true;
    }

    if (progress) idle = 0;
    else idle++;
    size_t expect_parts = 0;
    if (ev >= evs.size())
      expect_parts = expected_parts_all(model.outputs()).size() + std::max<size_t>(plan.slices.size(), 1);
    // The next picture starts only once every completion is in, as in ids_cmd
    if (ev >= evs.size() && col_done && read_done_events && (int)itq.size() == pic_mbs &&
        (int)ipr.size() == pic_mbs && (int)dbf.size() == pic_mbs && refp.size() == expect_parts &&
        mcip.size() == expect_parts)
      break;
    if (idle > 20000) {
      fprintf(stderr,
              "pic %d: no progress (event %zu of %zu, itq %zu dbf %zu parts %zu col_done %d reads done %d)\n",
              pic, ev, evs.size(), itq.size(), dbf.size(), refp.size(), col_done, read_done_events);
      errors++;
      return false;
    }
  }
  perf_cycles[plan.type] += (long)(cycle_ - start_cycle);
  perf_mbs[plan.type] += pic_mbs;
  top_->rd_rsp_valid = 0;
  top_->wr_rsp_valid = 0;
  top_->rd_req_ready = 0;
  top_->wr_req_ready = 0;
  top_->wr_dat_ready = 0;
  top_->syn_valid = 0;
  top_->nb_req_valid = 0;
  top_->tab_valid = 0;
  top_->hdr_valid = 0;
  for (int i = 0; i < 20; i++) {
    tick();
    if (top_->rd_req_valid && !read_after_done) {
      fail("co-located read raised after the done event", pic, -1, 0, (long)top_->rd_req_addr);
      read_after_done = true;
    }
    if (top_->col_rd_done) read_done_events++;
  }
  expect("co-located read done events", pic, -1, 1, read_done_events);

  // ------------------------------------------------------------ checks
  const std::vector<MbOut> &exp = model.outputs();
  expect("macroblock count", pic, -1, pic_mbs, (long)exp.size());
  for (int i = 0; i < pic_mbs && i < (int)exp.size(); i++) {
    const MbOut &o = exp[i];
    for (int k = 0; k < 2; k++) {
      const Info &g = k ? ipr[i] : itq[i];
      expect("info mb_addr", pic, i, o.mb_addr, g.mb_addr);
      expect("info mb_x", pic, i, o.mb_x, g.mb_x);
      expect("info mb_y", pic, i, o.mb_y, g.mb_y);
      expect("info field", pic, i, o.field, g.field);
      expect("info bottom", pic, i, o.bottom, g.bottom);
      expect("info class", pic, i, o.mb_class, g.mb_class);
      expect("info intra", pic, i, o.intra, g.intra);
      expect("info t8x8", pic, i, o.transform_8x8, g.t8x8);
      expect("info qp_y", pic, i, o.qp_y, g.qp_y);
      expect("info qp_cb", pic, i, o.qp_cb, g.qp_cb);
      expect("info qp_cr", pic, i, o.qp_cr, g.qp_cr);
      expect("info cbp", pic, i, o.cbp, g.cbp);
      expect("info resid", pic, i, o.resid, g.resid);
      expect("info last", pic, i, o.last, g.last);
      if (o.mb_class == kINxN) {
        int bad = 0;
        for (int b = 0; b < 16; b++) {
          bad += o.intra_mode[b] != g.intra_mode[b];
          expect("info intra mode", pic, i, o.intra_mode[b], g.intra_mode[b]);
        }
        if (bad && k == 0) {
          fprintf(stderr, "  modes expected:");
          for (int b = 0; b < 16; b++) fprintf(stderr, " %d", o.intra_mode[b]);
          fprintf(stderr, "\n  modes got:     ");
          for (int b = 0; b < 16; b++) fprintf(stderr, " %d", g.intra_mode[b]);
          fprintf(stderr, "\n  field %d bottom %d t8x8 %d\n", o.field, o.bottom, o.transform_8x8);
        }
      }
      if (o.intra) {
        expect("info avail a_top", pic, i, o.av_a_top, g.a_top);
        expect("info avail a_bot", pic, i, o.av_a_bot, g.a_bot);
        expect("info avail b", pic, i, o.av_b, g.b);
        expect("info avail c", pic, i, o.av_c, g.c);
        expect("info avail d", pic, i, o.av_d, g.d);
        expect("info avail a_field", pic, i, o.a_field, g.a_field);
        expect("info avail b_field", pic, i, o.b_field, g.b_field);
      }
    }
    const Dbf &d = dbf[i];
    expect("dbf mb_addr", pic, i, o.mb_addr, d.mb_addr);
    expect("dbf mb_x", pic, i, o.mb_x, d.mb_x);
    expect("dbf mb_y", pic, i, o.mb_y, d.mb_y);
    expect("dbf field", pic, i, o.field, d.field);
    expect("dbf bottom", pic, i, o.bottom, d.bottom);
    expect("dbf intra", pic, i, o.intra, d.intra);
    expect("dbf qp_y", pic, i, o.qp_y, d.qp_y);
    expect("dbf slice_num", pic, i, o.slice_num, d.slice_num);
    expect("dbf idc", pic, i, o.idc, d.idc);
    expect("dbf offset a", pic, i, o.off_a, d.off_a);
    expect("dbf offset b", pic, i, o.off_b, d.off_b);
    expect("dbf nonzero", pic, i, o.nonzero, d.nonzero);
    expect("dbf last", pic, i, o.last, d.last);
    for (int l = 0; l < 2; l++) {
      for (int q = 0; q < 4; q++) {
        expect("dbf pred", pic, i, o.pred[l][q], d.used[l][q]);
        if (o.pred[l][q]) {
          expect("dbf slot", pic, i, o.slot[l][q], d.slot[l][q]);
          expect("dbf parity", pic, i, o.parity[l][q], d.parity[l][q]);
        }
      }
      for (int b = 0; b < 16; b++)
        if (o.pred[l][b / 4])
          for (int c = 0; c < 2; c++) expect(c ? "dbf mv y" : "dbf mv x", pic, i, o.mv[l][b][c], d.mv[l][b][c]);
    }
  }
  std::vector<PartRec> parts = expected_parts_all(exp);
  std::vector<PartRec> got, got_mci, markers;
  for (size_t i = 0; i < refp.size(); i++) {
    if (is_marker(refp[i])) markers.push_back(refp[i]);
    else got.push_back(refp[i]);
    if (i < mcip.size() && !(refp[i] == mcip[i])) fail("mci partition differs from ref", pic, refp[i].mb_addr, (long)i, -1);
  }
  expect("partition count", pic, -1, (long)parts.size(), (long)got.size());
  for (size_t i = 0; i < parts.size() && i < got.size(); i++) {
    checks++;
    if (!(parts[i] == got[i])) fail("ref partition", pic, parts[i].mb_addr, (long)i, -1);
  }
  size_t want_markers = std::max<size_t>(plan.slices.size(), 1);
  expect("slice markers", pic, -1, (long)want_markers, (long)markers.size());
  for (size_t j = 0; j < markers.size() && j < want_markers; j++) {
    checks++;
    // A picture without a slice has no bank in use, so its one marker may
    // carry either bank
    if (!plan.slices.empty()) {
      int bank = plan.slices[std::min(j, plan.slices.size() - 1)].hdr.bank;
      expect("marker bank", pic, (long)j, bank, markers[j].bank);
    }
    expect("marker pic_last", pic, (long)j, j + 1 == want_markers, markers[j].pic_last);
  }
  if (!refp.empty() && !is_marker(refp.back())) fail("picture ends without a marker", pic, -1, 0, 0);

  // Co-located records in memory
  const std::vector<ColRec> &recs = model.records();
  for (int a = 0; a < pic_mbs; a++) {
    uint64_t base = cfg.dpb[cfg.cur_slot].motion_base + (uint64_t)a * 128;
    for (int b = 0; b < 16; b++) {
      uint64_t v = 0;
      auto it = mem_.find(base + (b / 2) * 16);
      if (it == mem_.end()) {
        fail("co-located record missing", pic, a, 0, 0);
        break;
      }
      for (int k = 0; k < 8; k++) v |= (uint64_t)it->second[(b % 2) * 8 + k] << (8 * k);
      ColBlk g = unpack_col(v);
      const ColBlk &x = recs[a][b];
      expect("col intra", pic, a, x.intra, g.intra);
      expect("col field", pic, a, x.field, g.field);
      expect("col pred", pic, a, x.valid, g.valid);
      expect("col list", pic, a, x.list1, g.list1);
      expect("col ref_idx", pic, a, x.ref_idx, g.ref_idx);
      expect("col slot", pic, a, x.slot, g.slot);
      expect("col parity", pic, a, x.parity, g.parity);
      expect("col mv x", pic, a, x.mv[0], g.mv[0]);
      expect("col mv y", pic, a, x.mv[1], g.mv[1]);
      expect("col reserved bits", pic, a, 0, g.reserved);
    }
  }
  (void)releases;

  // Needs rise through the picture, so with one co-located slot no record
  // is wanted again once it has been read. A refetch comes only from a
  // change of slot between slices.
  std::set<int> col_slots;
  for (const SlicePlan &sp : plan.slices)
    if (sp.hdr.slice_type == kSliceB && sp.hdr.col_valid) col_slots.insert(sp.hdr.col_slot);
  if (col_slots.size() == 1) {
    col_pictures++;
    col_reads += col_reads_pic;
    col_rereads += col_rereads_pic;
    expect("co-located records read again", pic, -1, 0, col_rereads_pic);
  }
  expect("concealed macroblocks at col_done", pic, -1, model.count_conceal - conceal_before, concealed_at_done);
  expect("slice drop error pulses", pic, -1, model.count_dropped - dropped_before, drop_pulses);
  return errors == 0;
}

// ============================================================================
// Picture plans
// ============================================================================
struct SlotInfo {
  int has_motion = 0;
  int32_t poc = 0;
};

// Each slot's motion buffer has room for a picture of 256 x 256 macroblocks
constexpr uint64_t kMotionSpan = 128ull * 65536;

PicPlan make_plan(int index, int width, int height, SlotInfo slots[kNumSlots], int cur_slot,
                  bool allow_b, int mbaff, int force_type = -1) {
  PicPlan plan;
  PicCfg &cfg = plan.cfg;
  cfg.mbaff = mbaff;
  cfg.width = width;
  cfg.height = height;
  cfg.direct_8x8_inference = chance(70);
  cfg.entropy_coding_mode = chance(50);
  cfg.constrained_intra_pred = chance(30);
  cfg.pic_init_qp_minus26 = rnd(-10, 10);
  cfg.chroma_qp_index_offset = rnd(-12, 12);
  cfg.second_chroma_qp_index_offset = rnd(-12, 12);
  cfg.cur_slot = cur_slot;
  std::vector<int> refs, motion_refs;
  for (int i = 0; i < kNumSlots; i++) {
    DpbSlot &d = cfg.dpb[i];
    d.motion_base = kMotionSpan * (i + 1) + ((i % 3 == 1) ? 64 : 0);
    if (i == cur_slot) {
      d.valid = 1;
      continue;
    }
    if (i < 8) {
      d.valid = 1;
      d.ref = 1;
      d.long_term = chance(10);
      d.poc_top = slots[i].poc;
      // Field POCs of either order, so that either field can be the nearer
      d.poc_bottom = slots[i].poc + rnd(-2, 3);
      refs.push_back(i);
      if (slots[i].has_motion) motion_refs.push_back(i);
    }
  }
  int32_t cur_poc = 2 * index + 20 + rnd(-3, 3);
  int32_t bottom_delta = rnd(-1, 2);
  if (force_type >= 0) plan.type = force_type;
  else
    plan.type = (allow_b && !motion_refs.empty() && chance(60)) ? kSliceB
                                                                : (chance(15) ? kSliceI : kSliceP);

  int pic_mbs = width * height;
  int unit = mbaff ? 2 : 1;
  int addr = 0;
  int slice_num = 0;
  plan.inferred_field.assign(pic_mbs / unit + 1, 0);
  std::vector<int> pair_field(pic_mbs / unit + 1, 0);
  while (addr < pic_mbs) {
    // Occasional gap that no slice covers
    if (chance(addr > 0 ? damage.gap : damage.lead)) {
      int skip = unit * rnd(1, 3);
      if (addr + skip >= pic_mbs) plan.tail_units += (pic_mbs - addr) / unit;
      else plan.gap_units += skip / unit;
      addr += skip;
    }
    if (addr >= pic_mbs) break;
    SlicePlan sp;
    SliceHdr &h = sp.hdr;
    h.slice_num = slice_num;
    h.bank = slice_num % 2;
    slice_num++;
    h.first_mb = addr;
    h.slice_type = plan.type == kSliceB ? (chance(80) ? kSliceB : kSliceP) : plan.type;
    if (plan.type != kSliceI && chance(10)) h.slice_type = kSliceI;
    h.direct_spatial = chance(50);
    h.num_ref_idx_l0_minus1 = rnd(0, 3);
    h.num_ref_idx_l1_minus1 = rnd(0, 2);
    h.slice_qp = rnd(12, 45);
    h.disable_deblocking_idc = rnd(0, 2);
    h.filter_offset_a = rnd(-6, 6) * 2;
    h.filter_offset_b = rnd(-6, 6) * 2;
    h.poc_top = cur_poc;
    h.poc_bottom = cur_poc + bottom_delta;
    h.mbaff = mbaff;
    for (int l = 0; l < 2; l++)
      for (int i = 0; i < 16; i++) {
        h.list_slot[l][i] = refs[rnd(0, (int)refs.size() - 1)];
        h.list_valid[l][i] = 1;
      }
    if (h.slice_type == kSliceB) {
      h.list_slot[1][0] = motion_refs[rnd(0, (int)motion_refs.size() - 1)];
      h.col_slot = h.list_slot[1][0];
      h.col_valid = 1;
    }
    int count = rnd(1, std::max(1, pic_mbs / 2)) * unit;
    if (chance(30)) count = pic_mbs;
    count = std::min(count, pic_mbs - addr);
    // Pairs after the last slice that no slice covers
    bool tail = addr + count == pic_mbs && count > unit && damage.tail > 0 && chance(damage.tail);
    if (tail) {
      int left = rnd(1, std::min(3, count / unit - 1));
      count -= unit * left;
      plan.tail_units += left;
    }
    if (!mbaff) {
      for (int k = 0; k < count; k++)
        sp.mbs.push_back(make_mb(addr + k, h.slice_type, h.num_ref_idx_l0_minus1 + 1,
                                 h.num_ref_idx_l1_minus1 + 1, cfg.direct_8x8_inference));
    } else {
      int first_pair = addr / 2;
      for (int k = addr / 2; k < (addr + count) / 2; k++) {
        // Flag a decoder infers for a pair without mb_field_decoding_flag
        int inferred = 0;
        if (k % width > 0 && k - 1 >= first_pair) inferred = pair_field[k - 1];
        else if (k - width >= first_pair) inferred = pair_field[k - width];
        plan.inferred_field[k] = inferred;
        int f = chance(50);
        int n0 = (h.num_ref_idx_l0_minus1 + 1) * (f ? 2 : 1);
        int n1 = (h.num_ref_idx_l1_minus1 + 1) * (f ? 2 : 1);
        MbSyn top = make_mb(2 * k, h.slice_type, n0, n1, cfg.direct_8x8_inference);
        MbSyn bot = make_mb(2 * k + 1, h.slice_type, n0, n1, cfg.direct_8x8_inference);
        bool top_skip = top.mb_class == kPSkip || top.mb_class == kBSkip;
        bool bot_skip = bot.mb_class == kPSkip || bot.mb_class == kBSkip;
        if (top_skip && bot_skip) f = inferred;
        top.field = bot.field = f;
        pair_field[k] = f;
        sp.mbs.push_back(top);
        sp.mbs.push_back(bot);
      }
    }
    // Error part way: the rest of the slice is never sent
    if (count > 1 && chance(damage.error)) {
      int keep = rnd(0, count - 1);
      sp.mbs.resize(keep);
      sp.end_err = 1;
    }
    plan.slices.push_back(sp);
    addr += count;
    plan.stray_valid = addr == pic_mbs && !sp.end_err && chance(40);
    // A slice that repeats earlier addresses is dropped
    if (chance(damage.drop) && addr > 1) {
      SlicePlan dp;
      dp.hdr = h;
      dp.hdr.slice_num = slice_num;
      dp.hdr.bank = slice_num % 2;
      slice_num++;
      dp.hdr.first_mb = rnd(0, addr - 1) / unit * unit;
      int n = rnd(1, 3);
      for (int k = 0; k < n * unit && dp.hdr.first_mb + k < pic_mbs; k++)
        dp.mbs.push_back(make_mb(dp.hdr.first_mb + k, dp.hdr.slice_type,
                                 dp.hdr.num_ref_idx_l0_minus1 + 1, dp.hdr.num_ref_idx_l1_minus1 + 1,
                                 cfg.direct_8x8_inference));
      plan.slices.push_back(dp);
      plan.stray_valid = 0;
    }
    if (tail) break;
  }
  if (plan.stray_valid) plan.stray = make_mb(pic_mbs, plan.slices.back().hdr.slice_type, 1, 1, true);
  (void)cur_poc;
  return plan;
}

// A B picture of one B slice from the first macroblock whose slice data
// ends after at most three macroblocks, so the rest is concealed while the
// prefetch of its co-located records is still out.
PicPlan make_truncated_b(int index, int width, int height, SlotInfo slots[kNumSlots], int cur_slot) {
  PicPlan plan = make_plan(index, width, height, slots, cur_slot, true, 0, kSliceB);
  std::vector<int> motion_refs;
  for (int i = 0; i < 8; i++)
    if (i != cur_slot && slots[i].has_motion) motion_refs.push_back(i);
  SlicePlan sp;
  sp.hdr = plan.slices[0].hdr;
  SliceHdr &h = sp.hdr;
  h.slice_num = 0;
  h.bank = 0;
  h.first_mb = 0;
  h.slice_type = kSliceB;
  h.list_slot[1][0] = motion_refs[rnd(0, (int)motion_refs.size() - 1)];
  h.col_slot = h.list_slot[1][0];
  h.col_valid = 1;
  int pic_mbs = width * height;
  int keep = rnd(0, std::min(3, pic_mbs - 1));
  for (int k = 0; k < keep; k++)
    sp.mbs.push_back(make_mb(k, kSliceB, h.num_ref_idx_l0_minus1 + 1, h.num_ref_idx_l1_minus1 + 1,
                             plan.cfg.direct_8x8_inference));
  sp.end_err = 1;
  plan.slices.assign(1, sp);
  plan.stray_valid = 0;
  plan.gap_units = 0;
  plan.tail_units = 0;
  return plan;
}

// ============================================================================
// Pictures from a reference decoder trace
// ============================================================================
struct TraceSlice {
  SliceHdr hdr;
  int ref_pic[2][16];
  int ref_poc[2][16];
  int ref_poc_field[2][16][2];  // MBAFF: top and bottom field POCs
  int ref_lt[2][16];
  std::vector<MbSyn> mbs;
  std::vector<Target> targets;
  std::vector<int> inferred;  // MBAFF: the field flag a decoder infers, per macroblock
};

struct TracePic {
  int id = -1;
  std::vector<TraceSlice> slices;
};

long kv(const std::string &line, const char *key) {
  std::string k = std::string(" ") + key + "=";
  size_t pos = line.find(k);
  if (pos == std::string::npos) return -1;
  return strtol(line.c_str() + pos + k.size(), nullptr, 10);
}

std::string kv_str(const std::string &line, const char *key) {
  std::string k = std::string(" ") + key + "=";
  size_t pos = line.find(k);
  if (pos == std::string::npos) return "";
  size_t end = line.find(' ', pos + k.size());
  return line.substr(pos + k.size(), end == std::string::npos ? std::string::npos : end - pos - k.size());
}

std::vector<int> int_list(const std::string &text, char sep) {
  std::vector<int> v;
  size_t pos = 0;
  while (pos < text.size()) {
    v.push_back(atoi(text.c_str() + pos));
    size_t next = text.find(sep, pos);
    if (next == std::string::npos) break;
    pos = next + 1;
  }
  return v;
}

// Macroblock kinds of the trace into syntax records (tables 7-13, 7-14,
// 7-17 and 7-18 of the standard)
bool trace_mb(const std::string &type, int mb_type, const int sub[4], MbSyn &m) {
  static const int kBPairs[9][2] = {{kL0, kL0}, {kL1, kL1}, {kL0, kL1}, {kL1, kL0}, {kL0, kBi},
                                    {kL1, kBi}, {kBi, kL0}, {kBi, kL1}, {kBi, kBi}};
  static const int kBSub[13][2] = {{kDirect, kSub8x8}, {kL0, kSub8x8}, {kL1, kSub8x8}, {kBi, kSub8x8},
                                   {kL0, kSub8x4},     {kL0, kSub4x8}, {kL1, kSub8x4}, {kL1, kSub4x8},
                                   {kBi, kSub8x4},     {kBi, kSub4x8}, {kL0, kSub4x4}, {kL1, kSub4x4},
                                   {kBi, kSub4x4}};
  m.mb_type = mb_type & 63;
  if (type == "I_NxN") m.mb_class = kINxN;
  else if (type == "I_16x16") m.mb_class = kI16x16;
  else if (type == "I_PCM") m.mb_class = kIPcm;
  else if (type == "P_Skip") {
    m.mb_class = kPSkip;
  } else if (type == "B_Skip") {
    m.mb_class = kBSkip;
    for (int q = 0; q < 4; q++) m.part_pred[q] = kDirect;
  } else if (type == "B_Direct_16x16") {
    m.mb_class = kInter;
    for (int q = 0; q < 4; q++) m.part_pred[q] = kDirect;
  } else if (type == "P") {
    m.mb_class = kInter;
    m.part = mb_type == 0 ? k16x16 : (mb_type == 1 ? k16x8 : (mb_type == 2 ? k8x16 : k8x8));
    for (int q = 0; q < 4; q++) {
      m.part_pred[q] = kL0;
      m.sub_part[q] = m.part == k8x8 ? sub[q] : 0;
    }
  } else if (type == "B") {
    m.mb_class = kInter;
    if (mb_type >= 1 && mb_type <= 3) {
      m.part = k16x16;
      for (int q = 0; q < 4; q++) m.part_pred[q] = mb_type - 1;
    } else if (mb_type >= 4 && mb_type <= 21) {
      int i = mb_type - 4;
      m.part = (i % 2 == 0) ? k16x8 : k8x16;
      const int *d = kBPairs[i / 2];
      for (int q = 0; q < 4; q++) {
        int second = m.part == k16x8 ? q >= 2 : (q % 2);
        m.part_pred[q] = d[second];
      }
    } else if (mb_type == 22) {
      m.part = k8x8;
      for (int q = 0; q < 4; q++) {
        if (sub[q] < 0 || sub[q] > 12) return false;
        m.part_pred[q] = kBSub[sub[q]][0];
        m.sub_part[q] = kBSub[sub[q]][1];
      }
    } else {
      return false;
    }
  } else {
    return false;
  }
  return true;
}

bool parse_trace(const char *path, std::vector<TracePic> &pics) {
  FILE *f = fopen(path, "r");
  if (!f) return false;
  char buf[8192];
  TracePic cur;
  bool open = false;
  while (fgets(buf, sizeof(buf), f)) {
    std::string line(buf);
    if (!line.empty() && line.back() == '\n') line.pop_back();
    if (line.compare(0, 6, "SLICE ") == 0) {
      TraceSlice sl;
      SliceHdr &h = sl.hdr;
      std::string t = kv_str(line, "type");
      h.slice_type = t == "P" ? kSliceP : (t == "B" ? kSliceB : kSliceI);
      h.first_mb = kv(line, "first_mb");
      h.direct_spatial = kv(line, "direct_spatial");
      h.num_ref_idx_l0_minus1 = std::max(0L, kv(line, "num_ref_l0") - 1);
      h.num_ref_idx_l1_minus1 = std::max(0L, kv(line, "num_ref_l1") - 1);
      h.slice_qp = kv(line, "slice_qp");
      h.disable_deblocking_idc = kv(line, "disable_deblocking");
      h.filter_offset_a = 2 * kv(line, "alpha_offset");
      h.filter_offset_b = 2 * kv(line, "beta_offset");
      h.poc_top = h.poc_bottom = kv(line, "poc");
      memset(sl.ref_pic, -1, sizeof(sl.ref_pic));
      memset(sl.ref_poc, 0, sizeof(sl.ref_poc));
      memset(sl.ref_lt, 0, sizeof(sl.ref_lt));
      memset(sl.ref_poc_field, 0, sizeof(sl.ref_poc_field));
      cur.slices.push_back(sl);
      open = true;
    } else if (line.compare(0, 6, "MBAFF ") == 0 && open) {
      SliceHdr &h = cur.slices.back().hdr;
      h.mbaff = 1;
      h.first_mb = kv(line, "first_addr");
      h.poc_top = kv(line, "poc_top");
      h.poc_bottom = kv(line, "poc_bottom");
    } else if (line.compare(0, 8, "REFLIST ") == 0 && open) {
      TraceSlice &sl = cur.slices.back();
      int l = kv(line, "list"), i = kv(line, "idx");
      if (l < 0 || l > 1 || i < 0 || i > 15) continue;
      sl.hdr.list_slot[l][i] = kv(line, "slot");
      sl.hdr.list_valid[l][i] = sl.hdr.list_slot[l][i] >= 0;
      sl.ref_pic[l][i] = kv(line, "pic");
      sl.ref_poc[l][i] = kv(line, "poc");
      sl.ref_lt[l][i] = kv(line, "long_term");
      sl.ref_poc_field[l][i][0] = sl.ref_poc_field[l][i][1] = sl.ref_poc[l][i];
      if (!kv_str(line, "poc_top").empty()) {
        sl.ref_poc_field[l][i][0] = kv(line, "poc_top");
        sl.ref_poc_field[l][i][1] = kv(line, "poc_bottom");
      }
    } else if (line.compare(0, 3, "MB ") == 0 && open) {
      MbSyn m;
      m.mb_addr = atoi(line.c_str() + 3);
      std::vector<int> sub = int_list(kv_str(line, "sub"), ',');
      int subs[4] = {0, 0, 0, 0};
      for (int q = 0; q < 4 && q < (int)sub.size(); q++) subs[q] = sub[q];
      if (!trace_mb(kv_str(line, "type"), kv(line, "mb_type"), subs, m)) {
        fprintf(stderr, "trace: unknown macroblock kind: %s\n", line.c_str());
        fclose(f);
        return false;
      }
      m.cbp = kv(line, "cbp");
      m.qp_delta = kv(line, "qp_delta");
      m.transform_8x8 = kv(line, "t8x8");
      m.i16_mode = kv(line, "i16_mode");
      m.chroma_mode = kv(line, "chroma_mode");
      m.resid = m.mb_class == kIPcm || m.mb_class == kI16x16 || m.cbp != 0;
      cur.slices.back().mbs.push_back(m);
      cur.slices.back().targets.push_back(Target());
      cur.slices.back().inferred.push_back(0);
    } else if (line.compare(0, 5, "PAIR ") == 0 && open && !cur.slices.back().mbs.empty()) {
      cur.slices.back().mbs.back().field = kv(line, "field");
      cur.slices.back().inferred.back() = kv(line, "inferred");
    } else if (line.compare(0, 4, "MBS ") == 0 && open) {
      Target &t = cur.slices.back().targets.back();
      MbSyn &m = cur.slices.back().mbs.back();
      t.qp_y = kv(line, "qpy");
      t.qp_cb = kv(line, "qpcb");
      t.qp_cr = kv(line, "qpcr");
      std::vector<int> modes = int_list(kv_str(line, "ipred"), ',');
      for (int b = 0; b < 16 && b < (int)modes.size(); b++) t.modes[b] = modes[b];
      for (int l = 0; l < 2; l++) {
        std::string text = kv_str(line, l ? "l1" : "l0");
        size_t pos = 0;
        for (int b = 0; b < 16 && !text.empty(); b++) {
          int r = 0, x = 0, y = 0;
          sscanf(text.c_str() + pos, "%d:%d:%d", &r, &x, &y);
          t.ref[l][b] = r;
          t.mv[l][b][0] = x;
          t.mv[l][b][1] = y;
          size_t next = text.find(',', pos);
          if (next == std::string::npos) break;
          pos = next + 1;
        }
        for (int q = 0; q < 4; q++) m.ref_idx[l][q] = std::max(0, t.ref[l][4 * q]);
      }
    } else if (line.compare(0, 4, "PIC ") == 0) {
      cur.id = kv(line, "id");
      pics.push_back(cur);
      cur = TracePic();
      open = false;
    } else if (line.compare(0, 8, "CONCEAL ") == 0 || line.compare(0, 4, "ERR ") == 0) {
      fprintf(stderr, "trace: stream with errors is not used here: %s\n", line.c_str());
      fclose(f);
      return false;
    }
  }
  fclose(f);
  return true;
}

int run_trace(Bench &bench, const char *path, int width, int height, int inference, int cabac) {
  std::vector<TracePic> pics;
  if (!parse_trace(path, pics) || pics.empty()) {
    fprintf(stderr, "trace: cannot use %s\n", path);
    return 1;
  }
  // A picture keeps its slot; a picture nothing refers to takes the last slot
  std::map<int, int> slot_of;
  for (auto &p : pics)
    for (auto &sl : p.slices)
      for (int l = 0; l < 2; l++)
        for (int i = 0; i < 16; i++)
          if (sl.ref_pic[l][i] >= 0) slot_of[sl.ref_pic[l][i]] = sl.hdr.list_slot[l][i];
  Model derive;
  // chroma_qp_index_offset and its second value, from the traced QPs
  int offsets[2] = {0, 0};
  for (int c = 0; c < 2; c++) {
    for (int off = -12; off <= 12; off++) {
      bool all = true;
      for (auto &p : pics)
        for (auto &sl : p.slices)
          for (auto &t : sl.targets) {
            static const int kTab[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                                         36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};
            if (t.qp_y <= 0) continue;
            int qpi = std::min(51, std::max(0, t.qp_y + off));
            int qpc = qpi < 30 ? qpi : kTab[qpi - 30];
            all = all && qpc == (c ? t.qp_cr : t.qp_cb);
          }
      if (all) {
        offsets[c] = off;
        break;
      }
    }
  }
  int failed = 0;
  for (size_t n = 0; n < pics.size(); n++) {
    TracePic &tp = pics[n];
    PicPlan plan;
    PicCfg &cfg = plan.cfg;
    cfg.width = width;
    cfg.height = height;
    cfg.direct_8x8_inference = inference;
    cfg.entropy_coding_mode = cabac;
    cfg.chroma_qp_index_offset = offsets[0];
    cfg.second_chroma_qp_index_offset = offsets[1];
    cfg.cur_slot = slot_of.count(tp.id) ? slot_of[tp.id] : kNumSlots - 1;
    for (int i = 0; i < kNumSlots; i++)
      cfg.dpb[i].motion_base = kMotionSpan * (i + 1) + ((i % 3 == 1) ? 64 : 0);
    cfg.dpb[cfg.cur_slot].valid = 1;
    plan.type = kSliceI;
    plan.inferred_field.assign(width * height / 2 + 1, 0);
    for (auto &sl : tp.slices) {
      cfg.mbaff |= sl.hdr.mbaff;
      for (size_t i = 0; i < sl.mbs.size(); i++)
        if (sl.hdr.mbaff && !(sl.mbs[i].mb_addr & 1) && sl.mbs[i].mb_addr / 2 < (int)plan.inferred_field.size())
          plan.inferred_field[sl.mbs[i].mb_addr / 2] = sl.inferred[i];
      for (int l = 0; l < 2; l++)
        for (int i = 0; i < 16; i++) {
          if (sl.ref_pic[l][i] < 0) continue;
          DpbSlot &d = cfg.dpb[sl.hdr.list_slot[l][i]];
          d.valid = 1;
          d.ref = 1;
          d.long_term = sl.ref_lt[l][i];
          d.poc_top = sl.ref_poc_field[l][i][0];
          d.poc_bottom = sl.ref_poc_field[l][i][1];
        }
      if (sl.hdr.slice_type == kSliceB) plan.type = kSliceB;
      else if (sl.hdr.slice_type == kSliceP && plan.type != kSliceB) plan.type = kSliceP;
    }
    derive.start_picture(cfg);
    for (size_t k = 0; k < tp.slices.size(); k++) {
      TraceSlice &sl = tp.slices[k];
      SliceHdr &h = sl.hdr;
      h.slice_num = (int)k;
      h.bank = (int)k % 2;
      if (h.slice_type == kSliceB) {
        h.col_slot = h.list_slot[1][0];
        h.col_valid = 1;
      }
      SlicePlan sp;
      sp.hdr = h;
      derive.slice_start(h);
      for (size_t i = 0; i < sl.mbs.size(); i++) {
        derive.target = &sl.targets[i];
        derive.decode(sl.mbs[i]);
        sp.mbs.push_back(derive.derived);
      }
      derive.target = nullptr;
      plan.slices.push_back(sp);
    }
    derive.picture_end();
    bool ok = bench.run_picture(plan, (int)n);
    printf("trace picture %2zu: type %c slot %2d: %s\n", n, "PBI"[plan.type], cfg.cur_slot, ok ? "ok" : "FAIL");
    if (!ok) {
      failed = 1;
      break;
    }
  }
  printf("reference trace: %ld values compared, %ld differ from the model\n", derive.target_checked,
         derive.target_mismatch);
  const Model &m = bench.model;
  printf("decoded: I_NxN %ld I_16x16 %ld I_PCM %ld P_Skip %ld B_Skip %ld inter %ld\n", m.count_class[0],
         m.count_class[1], m.count_class[2], m.count_class[3], m.count_class[4], m.count_class[5]);
  printf("direct blocks: spatial %ld (colZero %ld), temporal %ld\n", m.count_spatial, m.count_colzero,
         m.count_temporal);
  printf("MBAFF direct blocks: one to one %ld, frame over field pair %ld, field over frame pair %ld\n",
         m.count_vscale[0], m.count_vscale[2], m.count_vscale[1]);
  for (int t = 0; t < 3; t++)
    if (bench.perf_mbs[t])
      printf("%c pictures: %ld macroblocks, %.1f cycles per macroblock\n", "PBI"[t], bench.perf_mbs[t],
             (double)bench.perf_cycles[t] / bench.perf_mbs[t]);
  bench.col_summary();
  printf("checks %d, errors %d\n", bench.checks, bench.errors);
  int bad = failed || bench.errors || derive.target_mismatch || derive.target_checked == 0;
  printf("%d passed, %d failed\n", bad ? 0 : 1, bad ? 1 : 0);
  return bad;
}

}  // namespace

int main(int argc, char **argv) {
  int seed = 1;
  int pictures = 40;
  int max_width = 12;
  int mbaff_percent = 0;
  int reset_percent = 0;
  int min_width = 1;
  int fixed_height = 0;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = atoi(argv[i] + 6);
    if (!strncmp(argv[i], "+pictures=", 10)) pictures = atoi(argv[i] + 10);
    if (!strncmp(argv[i], "+max_width=", 11)) max_width = atoi(argv[i] + 11);
    if (!strncmp(argv[i], "+mbaff=", 7)) mbaff_percent = atoi(argv[i] + 7);
    if (!strncmp(argv[i], "+reset=", 7)) reset_percent = atoi(argv[i] + 7);
    if (!strncmp(argv[i], "+min_width=", 11)) min_width = atoi(argv[i] + 11);
    if (!strncmp(argv[i], "+height=", 8)) fixed_height = atoi(argv[i] + 8);
    if (!strcmp(argv[i], "+damage")) damage = {50, 30, 50, 30, 50};
  }
  // +col_end runs P, truncated B and I pictures in turn
  bool col_end = false;
  rng.seed(seed);
  Bench bench(false);
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+perf", 5)) bench.set_perf(100, 200);
    if (!strncmp(argv[i], "+mb_interval=", 13)) bench.mb_interval = atoi(argv[i] + 13);
    if (!strncmp(argv[i], "+read_latency=", 14)) bench.read_latency = atoi(argv[i] + 14);
    if (!strncmp(argv[i], "+read_err=", 10)) bench.read_err_percent = atoi(argv[i] + 10);
    if (!strncmp(argv[i], "+read_open=", 11)) bench.read_open_max = atoi(argv[i] + 11);
    if (!strcmp(argv[i], "+axi_ids")) bench.axi_ids = true;
    if (!strcmp(argv[i], "+col_end")) col_end = true;
    // Dropped slices followed by a slice without a gap give two bank
    // releases with no macroblock between them.
    if (!strcmp(argv[i], "+hold_out")) {
      bench.hold_out = true;
      damage.drop = 80;
      damage.gap = 25;
    }
  }
#ifdef MBP_TRACE
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+trace_pic=", 11)) bench.trace_pic = atoi(argv[i] + 11);
  if (bench.trace_pic >= 0) bench.trace_open();
#endif
  bench.reset();
  for (int i = 1; i < argc; i++) {
    if (strncmp(argv[i], "+trace=", 7)) continue;
    int width = 0, height = 0, inference = 1, cabac = 0;
    for (int j = 1; j < argc; j++) {
      if (!strncmp(argv[j], "+width=", 7)) width = atoi(argv[j] + 7);
      if (!strncmp(argv[j], "+height=", 8)) height = atoi(argv[j] + 8);
      if (!strncmp(argv[j], "+inference=", 11)) inference = atoi(argv[j] + 11);
      if (!strncmp(argv[j], "+cabac=", 7)) cabac = atoi(argv[j] + 7);
    }
    if (width <= 0 || height <= 0) {
      fprintf(stderr, "trace mode needs +width= and +height= in macroblocks\n");
      return 1;
    }
    return run_trace(bench, argv[i] + 7, width, height, inference, cabac);
  }
  SlotInfo slots[kNumSlots];
  for (int i = 0; i < kNumSlots; i++) slots[i].poc = 2 * i;
  int passed = 0;
  int resets = 0;
  long gap_units = 0, tail_units = 0, end_errors = 0;
  int width = 1, height = 1, mbaff = 0;
  for (int p = 0; p < pictures; p++) {
    // Motion records are per picture size, so a size change forgets them
    if (p % 8 == 0) {
      width = rnd(std::min(min_width, max_width), max_width);
      mbaff = chance(mbaff_percent);
      height = mbaff ? 2 * rnd(1, 4) : rnd(1, 6);
      if (fixed_height > 0) height = fixed_height;
      for (int i = 0; i < kNumSlots; i++) slots[i].has_motion = 0;
    }
    int cur = p % 8;
    PicPlan plan;
    bool motion = false;
    for (int i = 0; i < 8; i++) motion |= i != cur && slots[i].has_motion;
    if (col_end && p % 3 == 1 && motion) plan = make_truncated_b(p, width, height, slots, cur);
    else if (col_end) plan = make_plan(p, width, height, slots, cur, false, 0, p % 3 ? kSliceI : kSliceP);
    else plan = make_plan(p, width, height, slots, cur, p > 0, mbaff);
    int reset_after = chance(reset_percent) ? rnd(5, 40 * width * height) : 0;
    bool ok = bench.run_picture(plan, p, reset_after);
    if (bench.was_reset) {
      // Motion records written before the reset are incomplete
      printf("picture %2d: reset after %d cycles\n", p, reset_after);
      for (int i = 0; i < kNumSlots; i++) slots[i].has_motion = 0;
      resets++;
      continue;
    }
    slots[cur].has_motion = 1;
    slots[cur].poc = 2 * p + 20;
    gap_units += plan.gap_units;
    tail_units += plan.tail_units;
    for (const SlicePlan &sp : plan.slices) end_errors += sp.end_err;
    printf("picture %2d: %2dx%d%s type %c slices %2zu: %s\n", p, width, height, mbaff ? " MBAFF" : "",
           "PBI"[plan.type], plan.slices.size(), ok ? "ok" : "FAIL");
    if (ok) passed++;
    else break;
  }
  const Model &m = bench.model;
  printf("decoded: I_NxN %ld I_16x16 %ld I_PCM %ld P_Skip %ld B_Skip %ld inter %ld\n", m.count_class[0],
         m.count_class[1], m.count_class[2], m.count_class[3], m.count_class[4], m.count_class[5]);
  printf("direct blocks: spatial %ld (colZero %ld), temporal %ld (long-term or intra col %ld)\n",
         m.count_spatial, m.count_colzero, m.count_temporal, m.count_long_col);
  printf("MBAFF direct blocks: one to one %ld, frame over field pair %ld, field over frame pair %ld\n",
         m.count_vscale[0], m.count_vscale[2], m.count_vscale[1]);
  printf("concealed %ld, dropped slices %ld, records past the picture end %ld\n", m.count_conceal,
         m.count_dropped, bench.strays);
  printf("uncovered %s: before a slice %ld, after the last slice %ld; slices closed by an error %ld\n",
         mbaff_percent ? "units" : "macroblocks", gap_units, tail_units, end_errors);
  printf("empty entries written %ld; bank releases held behind a pending marker %ld\n", bench.gap_entries,
         bench.marker_waits);
  printf("concealed with a QP other than SliceQPY: after a decoded macroblock %ld, ahead of the first "
         "slice %ld\n",
         m.count_conceal_run_qp, m.count_conceal_lead_qp);
  // A damage run that met none of the cases it is aimed at has tested nothing
  if (damage.tail > 0 && (gap_units == 0 || tail_units == 0 || end_errors == 0 || m.count_dropped == 0 ||
                          m.count_conceal_run_qp == 0 || m.count_conceal_lead_qp == 0)) {
    printf("damage run without every case of damage\n");
    bench.errors++;
  }
  if (bench.hold_out && (bench.marker_waits == 0 || bench.gap_entries == 0)) {
    printf("hold run without a bank release held behind a pending marker, or without empty entries\n");
    bench.errors++;
  }
  for (int t = 0; t < 3; t++)
    if (bench.perf_mbs[t])
      printf("%c pictures: %ld macroblocks, %.1f cycles per macroblock\n", "PBI"[t], bench.perf_mbs[t],
             (double)bench.perf_cycles[t] / bench.perf_mbs[t]);
  bench.col_summary();
  bench.end_summary(col_end);
  printf("checks %d, errors %d, resets %d\n", bench.checks, bench.errors, resets);
  printf("%d passed, %d failed\n", passed, pictures - passed - resets);
  return bench.errors ? 1 : 0;
}
