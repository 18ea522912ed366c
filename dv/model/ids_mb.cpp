// ============================================================================
// ids_mb.cpp : macroblock layer parsing and motion vector derivation
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <cstring>
#include "ids_cavlc.h"
#include "ids_decoder.h"
#include "ids_dsp.h"
#include "ids_tables.h"

namespace ids {

namespace {

// B macroblock partition prediction (1 L0, 2 L1, 3 Bi) for mb_type 0..22
const int kBPartPred[23][2] = {{0, 0}, {1, 0}, {2, 0}, {3, 0}, {1, 1}, {1, 1}, {2, 2}, {2, 2},
                               {1, 2}, {1, 2}, {2, 1}, {2, 1}, {1, 3}, {1, 3}, {2, 3}, {2, 3},
                               {3, 1}, {3, 1}, {3, 2}, {3, 2}, {3, 3}, {3, 3}, {0, 0}};
const int kBSubPred[13]  = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
// sub-partition width and height
const int kBSubW[13] = {8, 8, 8, 8, 8, 4, 8, 4, 8, 4, 4, 4, 4};
const int kBSubH[13] = {8, 8, 8, 8, 4, 8, 4, 8, 4, 8, 4, 4, 4};
const int kPSubW[4]  = {8, 8, 4, 4};
const int kPSubH[4]  = {8, 4, 8, 4};

inline int blk_of(int x, int y) { return kBlkIdx[(y >> 2) * 4 + (x >> 2)]; }

// CAVLC syntax never reads the rbsp_stop_one_bit, and the arithmetic decoder
// of a conforming CABAC slice reads it as the last bit of its final code word,
// so a read of any later bit means the slice data ended early
bool past_slice_data(const BitReader &r, bool cabac) {
    return r.overrun() || r.pos() > r.stop_bit_pos() + (cabac ? 1 : 0);
}

// CAVLC slice data is decoded from the 64 bits ahead of the position. An
// exp-Golomb code of more than 16 leading zeros is illegal, and the reader
// moves over the 2n + 1 bits it would take, or past the end for 32 zeros or
// more, which pass those 64 bits. The slice then counts as truncated exactly
// when those bits reach the stop bit.
bool read_ue(BitReader &r, uint32_t &value) {
    size_t start = r.pos();
    int    zeros = 0;
    while (zeros < 32 && r.bit() == 0) ++zeros;
    if (zeros > 16) {
        r.set_pos(zeros < 32 ? start + 2 * zeros + 1 : r.size_bits() + 1);
        return false;
    }
    r.set_pos(start);
    value = r.ue();
    return true;
}

bool read_se(BitReader &r, int &value) {
    uint32_t k = 0;
    if (!read_ue(r, k)) return false;
    value = (k & 1) ? int((k + 1) >> 1) : -int(k >> 1);
    return true;
}

// end_of_slice_flag equal to 1 leaves the stop bit read, or in the byte of the
// next unread bit
bool cabac_end_in_place(const BitReader &r) {
    size_t stop = r.stop_bit_pos();
    return r.pos() == stop + 1 || (r.pos() <= stop && stop / 8 == r.pos() / 8);
}

}  // namespace

// ============================================================================
// Neighbours (clauses 6.4.10 to 6.4.12)
// ============================================================================
// Top macroblock of the pair to the left (0), above (1), above right (2) or
// above left (3), or -1
int Decoder::pair_available(int addr, int n, bool any_slice) const {
    int pair = addr / 2, x = pair % width_mbs_, y = pair / width_mbs_;
    int nx = x, ny = y;
    if (n == 0) nx = x - 1;
    if (n == 1) ny = y - 1;
    if (n == 2) { nx = x + 1; ny = y - 1; }
    if (n == 3) { nx = x - 1; ny = y - 1; }
    if (nx < 0 || ny < 0 || nx >= width_mbs_) return -1;
    int a = 2 * (ny * width_mbs_ + nx);
    if (!any_slice && mbs_[a].slice != mbs_[addr].slice) return -1;
    return a;
}

// mb_field_decoding_flag of a pair that carries none (clause 7.4.4)
int Decoder::inferred_field(int addr) const {
    int a = pair_available(addr, 0);
    if (a < 0) a = pair_available(addr, 1);
    return a >= 0 && mbs_[a].field;
}

void Decoder::mb_origin(int addr, bool chroma, int &x, int &y, int &row_step) const {
    int size = chroma ? 8 : 16;
    if (!mbaff_) {
        x        = (addr % width_mbs_) * size;
        y        = (addr / width_mbs_) * size;
        row_step = 1;
        return;
    }
    int pair = addr / 2;
    x        = (pair % width_mbs_) * size;
    y        = (pair / width_mbs_) * 2 * size;
    row_step = mbs_[addr].field ? 2 : 1;
    y += mbs_[addr].field ? (addr & 1) : (addr & 1) * size;
}

// Neighbouring location (xn, yn) relative to the macroblock; table 6-4 in
// MBAFF frames
bool Decoder::neighbour_loc(int addr, int xn, int yn, bool chroma, int &nb_addr, int &xw, int &yw,
                            bool any_slice) const {
    int mw = chroma ? 8 : 16, mh = mw;
    if (!mbaff_) {
        int n;
        if (xn < 0 && yn < 0)
            n = 3;
        else if (xn < 0 && yn < mh)
            n = 0;
        else if (xn < mw && yn < 0)
            n = 1;
        else if (xn < mw && yn < mh)
            n = -1;
        else if (xn >= mw && yn < 0)
            n = 2;
        else
            return false;
        nb_addr = (n < 0) ? addr : mb_available(addr, n);
        if (nb_addr < 0) return false;
        xw = (xn + mw) % mw;
        yw = (yn + mh) % mh;
        return true;
    }

    if (yn > mh - 1 || (xn > mw - 1 && yn >= 0)) return false;
    bool frame = !mbs_[addr].field, top = (addr & 1) == 0;
    int  ym    = yn;
    int  na    = -1;
    auto pair  = [&](int n) { return pair_available(addr, n, any_slice); };
    if (xn >= 0 && xn < mw && yn >= 0) {
        na = addr;
    } else if (xn < 0 && yn < 0) {
        if (frame && top) {
            int p = pair(3);
            if (p < 0) return false;
            na = p + 1;
        } else if (frame) {
            int p = pair(0);
            if (p < 0) return false;
            // beside a field pair, row 7 of its bottom macroblock holds the
            // sample above left
            if (!mbs_[p].field) {
                na = p;
            } else {
                na = p + 1;
                ym = (yn + mh) >> 1;
            }
        } else if (top) {
            int p = pair(3);
            if (p < 0) return false;
            if (!mbs_[p].field) {
                na = p + 1;
                ym = 2 * yn;
            } else {
                na = p;
            }
        } else {
            int p = pair(3);
            if (p < 0) return false;
            na = p + 1;
        }
    } else if (xn < 0) {
        int p = pair(0);
        if (p < 0) return false;
        bool pf = mbs_[p].field;
        if (frame && top) {
            na = pf ? p + (yn & 1) : p;
            ym = pf ? yn >> 1 : yn;
        } else if (frame) {
            na = pf ? p + (yn & 1) : p + 1;
            ym = pf ? (yn + mh) >> 1 : yn;
        } else if (top) {
            if (pf) {
                na = p;
            } else if (yn < mh / 2) {
                na = p;
                ym = yn << 1;
            } else {
                na = p + 1;
                ym = (yn << 1) - mh;
            }
        } else {
            if (pf) {
                na = p + 1;
            } else if (yn < mh / 2) {
                na = p;
                ym = (yn << 1) + 1;
            } else {
                na = p + 1;
                ym = (yn << 1) + 1 - mh;
            }
        }
    } else {
        // above (xn < mw) or above right
        bool right = xn >= mw;
        if (frame && !top) {
            if (right) return false;
            na = addr - 1;
        } else {
            int p = pair(right ? 2 : 1);
            if (p < 0) return false;
            if (frame || !top) {
                na = p + 1;
            } else if (!mbs_[p].field) {
                na = p + 1;
                ym = 2 * yn;
            } else {
                na = p;
            }
        }
    }
    nb_addr = na;
    xw      = (xn + mw) % mw;
    yw      = (ym + mh) % mh;
    return true;
}

int Decoder::mb_available(int addr, int n) const {
    if (mbaff_) {
        // mbAddrA and mbAddrB of clause 6.4.11.1 hold luma locations (-1, 0)
        // and (0, -1)
        static const int kX[4] = {-1, 0, 16, -1}, kY[4] = {0, -1, -1, -1};
        int na, xw, yw;
        return neighbour_loc(addr, kX[n], kY[n], false, na, xw, yw) ? na : -1;
    }
    int x = addr % width_mbs_, y = addr / width_mbs_;
    int nx = x, ny = y;
    if (n == 0) nx = x - 1;
    if (n == 1) ny = y - 1;
    if (n == 2) { nx = x + 1; ny = y - 1; }
    if (n == 3) { nx = x - 1; ny = y - 1; }
    if (nx < 0 || ny < 0 || nx >= width_mbs_) return -1;
    int a = ny * width_mbs_ + nx;
    if (a > addr || mbs_[a].slice != mbs_[addr].slice) return -1;
    return a;
}

bool Decoder::neighbour_4x4(int addr, int x, int y, int &nb_addr, int &nb_blk) const {
    int xw, yw;
    if (!neighbour_loc(addr, x, y, false, nb_addr, xw, yw)) return false;
    nb_blk = blk_of(xw, yw);
    return true;
}

// ============================================================================
// Slice data (clause 7.3.4)
// ============================================================================
void Decoder::decode_slice_data(BitReader &r) {
    const Pps &pps = *pps_active_;
    int addr       = sh_.first_mb * (mbaff_ ? 2 : 1);
    mb_qp_         = pps.pic_init_qp + sh_.slice_qp_delta;
    prev_mb_had_delta_ = false;
    bool error     = false;
    int  err_flag  = 0;

    if (pps.cabac) {
        r.align();
        int model = (sh_.type() == 2) ? 0 : sh_.cabac_init_idc + 1;
        cabac_.init_contexts(model, mb_qp_);
        cabac_.init_engine(&r);
    }

    // MBAFF pair state: prevMbSkipped, and the bottom macroblock's skip and
    // field flags when CABAC read them ahead of a skipped top macroblock
    bool prev_skipped = false;
    int  bottom_skip  = -1;
    bool bottom_field = false, bottom_coded = false;

    bool more = true;
    while (more) {
        if (sh_.type() != 2 && !pps.cabac) {
            // A run past the picture skips up to its end and then fails as
            // a macroblock count overrun, however long it is
            uint32_t run   = 0;
            bool     legal = read_ue(r, run);
            if (!legal || past_slice_data(r, false)) {
                err_flag = past_slice_data(r, false) ? kErrTruncated : kErrSyntax;
                error    = true;
                break;
            }
            prev_skipped = run > 0;
            for (uint32_t i = 0; i < run && !error; ++i) {
                if (addr >= num_mbs_) {
                    err_flag = kErrMbOverrun;
                    error    = true;
                    break;
                }
                bool field = false;
                if (mbaff_) {
                    mbs_[addr].slice = slice_num_;
                    if (addr & 1)
                        field = mbs_[addr - 1].field;
                    else if (i + 1 == run && r.more_rbsp_data())
                        // the bottom macroblock follows with its mb_field_decoding_flag
                        field = r.peek(1);
                    else
                        field = inferred_field(addr);
                }
                decode_mb(r, addr, true, field, false);
                last_decoded_mb_ = addr++;
            }
            if (error) break;
            if (run > 0 && !r.more_rbsp_data()) break;
        }
        if (addr >= num_mbs_) {
            err_flag = kErrMbOverrun;
            error    = true;
            break;
        }
        bool skipped = false;
        bool field = false, coded = false;
        bool top   = (addr & 1) == 0;
        if (mbaff_) {
            mbs_[addr].slice = slice_num_;
            mbs_[addr].field = top ? inferred_field(addr) : mbs_[addr - 1].field;
            field            = mbs_[addr].field;
        }
        if (sh_.type() != 2 && pps.cabac) {
            mbs_[addr].slice = slice_num_;
            if (mbaff_ && !top && bottom_skip >= 0) {
                skipped = bottom_skip;
            } else {
                skipped = cabac_mb_skip(addr);
                if (past_slice_data(r, true)) {
                    err_flag = kErrTruncated;
                    error    = true;
                    break;
                }
            }
            if (mbaff_ && top && skipped) {
                // a skipped top macroblock takes the field flag of the bottom one
                mbs_[addr].skip      = true;
                mbs_[addr + 1]       = MbData{};
                mbs_[addr + 1].slice = slice_num_;
                mbs_[addr + 1].field = field;
                bottom_skip          = cabac_mb_skip(addr + 1);
                bottom_coded         = !bottom_skip;
                bottom_field         = bottom_skip ? field : cabac_field_flag(addr);
                // a read past the stop bit here belongs to the bottom
                // macroblock, and the top one keeps the inferred field flag
                if (!past_slice_data(r, true)) field = bottom_field;
            }
        }
        if (mbaff_ && !skipped) {
            if (!top && bottom_skip == 0) {
                field = bottom_field;
                coded = bottom_coded;
            } else if (top || prev_skipped) {
                field = pps.cabac ? cabac_field_flag(addr) : r.bit();
                coded = true;
            }
        }
        if (!top) bottom_skip = -1;
        if (!decode_mb(r, addr, skipped, field, coded)) {
            err_flag = past_slice_data(r, pps.cabac) ? kErrTruncated : kErrSyntax;
            error    = true;
            break;
        }
        if (pps.cabac) prev_skipped = skipped;
        last_decoded_mb_ = addr++;
        if (!pps.cabac) {
            more = r.more_rbsp_data();
        } else if (mbaff_ && top) {
            more = true;
        } else {
            // x264 pads the arithmetic code word up to the byte of the stop bit
            more = !cabac_.decode_terminate();
            if (past_slice_data(r, true)) {
                // the end_of_slice_flag belongs to the macroblock before it
                err_flag = kErrTruncated;
                error    = true;
                --addr;
                break;
            }
            if (!more && !cabac_end_in_place(r)) err_flag |= kErrCabacEnd;
        }
        if (past_slice_data(r, pps.cabac)) {
            err_flag = kErrTruncated;
            error    = true;
            break;
        }
        // past the picture a CAVLC P or B slice reads one more mb_skip_run
        if (more && addr >= num_mbs_ && (pps.cabac || sh_.type() == 2)) {
            err_flag = kErrMbOverrun;
            error    = true;
            break;
        }
    }

    if (err_flag & kErrCabacEnd) {
        error = true;
        --addr;
    }
    if (error) {
        // the failing macroblock and the rest of the slice are concealed when
        // the next slice starts or the picture ends
        pic_errors_ |= err_flag;
        closed_at_       = std::min(addr, num_mbs_);
        last_decoded_mb_ = closed_at_ - 1;
        if (opt_.trace) fprintf(opt_.trace, "ERR slice=%d mb=%d flags=0x%x\n", slice_num_, addr, err_flag);
    }

    // Concealment QP. A failed macroblock's mb_qp_delta does not count,
    // because the macroblock is concealed.
    if (last_decoded_mb_ >= sh_.first_mb * (mbaff_ ? 2 : 1))
        slices_[size_t(slice_num_)].conceal_qp = mbs_[size_t(last_decoded_mb_)].qp;
}

// ============================================================================
// Macroblock layer (clause 7.3.5)
// ============================================================================
bool Decoder::decode_mb(BitReader &r, int addr, bool skipped, bool field, bool field_coded) {
    MbData &mb     = mbs_[addr];
    mb             = MbData{};
    mb.slice       = slice_num_;
    mb.field       = field;
    mb.field_coded = field_coded;
    memset(mb.ref_idx, -1, sizeof(mb.ref_idx));
    memset(mb.ref_par, -1, sizeof(mb.ref_par));
    for (int l = 0; l < 2; ++l)
        for (int b = 0; b < 16; ++b) mb.ref_pic[l][b] = -1;
    memset(&coef_, 0, sizeof(coef_));
    g_range_error = 0;
    size_t bits_start = 0, bits_end = 0;

    if (skipped) {
        mb.skip     = true;
        mb.kind     = (sh_.type() == 0) ? kMbPSkip : kMbBSkip;
        mb.qp       = mb_qp_;
        prev_mb_had_delta_ = false;
    } else {
        bits_start = r.pos();
        bool ok    = pps_active_->cabac ? parse_mb_cabac(mb) : parse_mb_cavlc(r, mb);
        if (!ok || past_slice_data(r, pps_active_->cabac)) {
            mb = MbData{};
            return false;
        }
        bits_end = r.pos();
    }
    if (mb.kind == kMbIPcm) mb.qp = mb_qp_;

    // derived QP
    mb.qpc[0] = kChromaQp[clip3(0, 51, mb.qp + pps_active_->chroma_qp_offset[0])];
    mb.qpc[1] = kChromaQp[clip3(0, 51, mb.qp + pps_active_->chroma_qp_offset[1])];

    if (!mb.intra) derive_motion(mb, addr);
    reconstruct_mb(addr);
    if (g_range_error) pic_errors_ |= kErrRange;
    if (opt_.trace) trace_mb(addr);
    if (opt_.trace && opt_.trace_mb_bits && !skipped && !pps_active_->cabac)
        fprintf(opt_.trace, "MBBITS %d start=%zu end=%zu\n", addr, bits_start, bits_end);
    return true;
}

// ----------------------------------------------------------------------------
// mb_type to partition layout
// ----------------------------------------------------------------------------
namespace {

void set_inter_layout(MbData &mb, bool b_slice) {
    int t = mb.mb_type;
    if (!b_slice) {
        mb.kind      = kMbP;
        mb.num_parts = (t == 0) ? 1 : (t < 3) ? 2 : 4;
        mb.part_w    = (t == 0 || t == 1) ? 16 : 8;
        mb.part_h    = (t == 0 || t == 2) ? 16 : 8;
    } else {
        mb.kind = (t == 0) ? kMbBDirect : kMbB;
        if (t == 0 || t == 22) {
            mb.num_parts = (t == 0) ? 1 : 4;
            mb.part_w = mb.part_h = (t == 0) ? 16 : 8;
        } else if (t <= 3) {
            mb.num_parts = 1;
            mb.part_w = mb.part_h = 16;
        } else {
            mb.num_parts = 2;
            mb.part_w    = (t & 1) ? 8 : 16;
            mb.part_h    = (t & 1) ? 16 : 8;
        }
    }
}

int part_pred(const MbData &mb, bool b_slice, int part) {
    if (!b_slice) return 1;
    return kBPartPred[mb.mb_type][part];
}

int sub_pred(int sub_type, bool b_slice) { return b_slice ? kBSubPred[sub_type] : 1; }
int sub_w(int sub_type, bool b_slice) { return b_slice ? kBSubW[sub_type] : kPSubW[sub_type]; }
int sub_h(int sub_type, bool b_slice) { return b_slice ? kBSubH[sub_type] : kPSubH[sub_type]; }

void fill_ref(MbData &mb, int list, int x, int y, int w, int h, int ref) {
    for (int j = y; j < y + h; j += 4)
        for (int i = x; i < x + w; i += 4) mb.ref_idx[list][blk_of(i, j)] = int8_t(ref);
}

void fill_mvd(MbData &mb, int list, int x, int y, int w, int h, int dx, int dy) {
    for (int j = y; j < y + h; j += 4)
        for (int i = x; i < x + w; i += 4) {
            int b            = blk_of(i, j);
            mb.mvd[list][b][0] = uint8_t(std::min(std::abs(dx), 255));
            mb.mvd[list][b][1] = uint8_t(std::min(std::abs(dy), 255));
        }
}

}  // namespace

// Parsed mvd values of the current macroblock, per list and 4x4 block
static thread_local int g_mvd[2][16][2];

// ============================================================================
// CAVLC macroblock parse
// ============================================================================
bool Decoder::parse_mb_cavlc(BitReader &r, MbData &mb) {
    bool     b_slice = sh_.type() == 1;
    uint32_t code    = 0;
    if (!read_ue(r, code)) return false;
    int t          = int(code);
    int intra_base = (sh_.type() == 2) ? 0 : b_slice ? 23 : 5;
    memset(g_mvd, 0, sizeof(g_mvd));

    if (t >= intra_base) {
        t -= intra_base;
        if (t > 25) return false;
        mb.intra   = true;
        mb.mb_type = t;
        mb.kind    = (t == 0) ? kMbINxN : (t == 25) ? kMbIPcm : kMbI16;
    } else {
        mb.mb_type = t;
        set_inter_layout(mb, b_slice);
    }

    if (mb.kind == kMbIPcm) {
        r.align();
        for (int i = 0; i < 384; ++i) coef_.pcm[i] = uint8_t(r.u(8));
        mb.cbp = 0x2f;
        for (int b = 0; b < 16; ++b) mb.total_coeff[0][b] = 16;
        for (int b = 0; b < 4; ++b) mb.total_coeff[1][b] = mb.total_coeff[2][b] = 16;
        prev_mb_had_delta_ = false;
        return !r.overrun();
    }

    // field macroblocks index the field list, twice as long (clause 8.4.2.1)
    int  num_ref[2] = {sh_.num_ref_idx_active[0] << mb.field, sh_.num_ref_idx_active[1] << mb.field};
    auto read_ref   = [&](int list) -> int {
        int range = num_ref[list] - 1;
        if (range == 1) return 1 - int(r.bit());
        uint32_t value = 0;
        return read_ue(r, value) ? int(value) : -1;
    };
    bool small_parts = false;

    if (mb.kind == kMbI16) {
        mb.i16_mode    = (t - 1) % 4;
        int chroma     = ((t - 1) / 4) % 3;
        mb.cbp         = (chroma << 4) | ((t >= 13) ? 15 : 0);
    } else if (mb.kind == kMbINxN) {
        if (pps_active_->transform_8x8_mode) mb.t8x8 = r.bit();
        int n = mb.t8x8 ? 4 : 16;
        for (int i = 0; i < n; ++i) {
            int flag = r.bit();
            int rem  = flag ? -1 : int(r.u(3));
            mb.ipred[i] = int8_t(flag ? -1 : rem);
        }
    } else if (mb.num_parts == 4 && mb.kind != kMbBDirect) {
        for (int s = 0; s < 4; ++s) {
            uint32_t sub = 0;
            if (!read_ue(r, sub) || sub > (b_slice ? 12u : 3u)) return false;
            mb.sub_type[s] = int(sub);
            mb.sub_direct[s] = b_slice && mb.sub_type[s] == 0;
            if (mb.sub_direct[s] ? !sps_active_->direct_8x8_inference : sub_w(mb.sub_type[s], b_slice) * sub_h(mb.sub_type[s], b_slice) < 64)
                small_parts = true;
        }
        for (int list = 0; list < 2; ++list)
            for (int s = 0; s < 4; ++s) {
                if (mb.sub_direct[s] || !(sub_pred(mb.sub_type[s], b_slice) & (1 << list))) continue;
                int ref = (num_ref[list] > 1 && !(mb.mb_type == 4 && !b_slice)) ? read_ref(list) : 0;
                if (ref < 0 || ref >= num_ref[list]) return false;
                fill_ref(mb, list, (s & 1) * 8, (s >> 1) * 8, 8, 8, ref);
            }
        for (int list = 0; list < 2; ++list)
            for (int s = 0; s < 4; ++s) {
                if (mb.sub_direct[s] || !(sub_pred(mb.sub_type[s], b_slice) & (1 << list))) continue;
                int w = sub_w(mb.sub_type[s], b_slice), h = sub_h(mb.sub_type[s], b_slice);
                for (int y = 0; y < 8; y += h)
                    for (int x = 0; x < 8; x += w) {
                        int dx = 0, dy = 0;
                        if (!read_se(r, dx) || !read_se(r, dy)) return false;
                        int bx = (s & 1) * 8 + x, by = (s >> 1) * 8 + y;
                        for (int j = by; j < by + h; j += 4)
                            for (int i = bx; i < bx + w; i += 4) {
                                g_mvd[list][blk_of(i, j)][0] = dx;
                                g_mvd[list][blk_of(i, j)][1] = dy;
                            }
                        fill_mvd(mb, list, bx, by, w, h, dx, dy);
                    }
            }
    } else if (mb.kind != kMbBDirect) {
        for (int list = 0; list < 2; ++list)
            for (int p = 0; p < mb.num_parts; ++p) {
                if (!(part_pred(mb, b_slice, p) & (1 << list))) continue;
                int ref = num_ref[list] > 1 ? read_ref(list) : 0;
                if (ref < 0 || ref >= num_ref[list]) return false;
                int x = (mb.part_w == 8) ? p * 8 : 0, y = (mb.part_h == 8) ? p * 8 : 0;
                fill_ref(mb, list, x, y, mb.part_w, mb.part_h, ref);
            }
        for (int list = 0; list < 2; ++list)
            for (int p = 0; p < mb.num_parts; ++p) {
                if (!(part_pred(mb, b_slice, p) & (1 << list))) continue;
                int dx = 0, dy = 0;
                if (!read_se(r, dx) || !read_se(r, dy)) return false;
                int x = (mb.part_w == 8) ? p * 8 : 0, y = (mb.part_h == 8) ? p * 8 : 0;
                for (int j = y; j < y + mb.part_h; j += 4)
                    for (int i = x; i < x + mb.part_w; i += 4) {
                        g_mvd[list][blk_of(i, j)][0] = dx;
                        g_mvd[list][blk_of(i, j)][1] = dy;
                    }
                fill_mvd(mb, list, x, y, mb.part_w, mb.part_h, dx, dy);
            }
    }
    if (mb.intra) {
        uint32_t mode = 0;
        if (!read_ue(r, mode) || mode > 3) return false;
        mb.chroma_mode = int(mode);
    }

    if (mb.kind != kMbI16) {
        if (!read_ue(r, code) || code > 47) return false;
        mb.cbp = mb.intra ? kCbpIntraMe[code] : kCbpInterMe[code];
        if ((mb.cbp & 15) && pps_active_->transform_8x8_mode && !mb.intra && !small_parts &&
            (mb.kind != kMbBDirect || sps_active_->direct_8x8_inference))
            mb.t8x8 = r.bit();
    }

    mb.qp = mb_qp_;
    if ((mb.cbp & 0x3f) || mb.kind == kMbI16) {
        int delta = 0;
        if (!read_se(r, delta) || delta < -26 || delta > 25) return false;
        mb.qp_delta = delta;
        mb_qp_      = (mb_qp_ + delta + 52) % 52;
        mb.qp       = mb_qp_;
        if (!parse_residual(r, mb)) return false;
    }
    return true;
}

// ============================================================================
// Residual (clause 7.3.5.3), both entropy modes
// ============================================================================
bool Decoder::parse_residual(BitReader &r, MbData &mb) {
    bool cabac = pps_active_->cabac;
    int  addr  = int(&mb - mbs_.data());

    auto luma_nc = [&](int blk, int plane) {
        int x = kBlkX[blk] * 4, y = kBlkY[blk] * 4;
        int na = 0, nb = 0, a_addr, a_blk, b_addr, b_blk;
        bool av_a = false, av_b = false;
        if (plane == 0) {
            av_a = neighbour_4x4(addr, x - 1, y, a_addr, a_blk);
            av_b = neighbour_4x4(addr, x, y - 1, b_addr, b_blk);
        } else {
            int cx = (blk & 1) * 4, cy = (blk >> 1) * 4, xw, yw;
            av_a = neighbour_loc(addr, cx - 1, cy, true, a_addr, xw, yw);
            if (av_a) a_blk = (yw / 4) * 2 + xw / 4;
            av_b = neighbour_loc(addr, cx, cy - 1, true, b_addr, xw, yw);
            if (av_b) b_blk = (yw / 4) * 2 + xw / 4;
        }
        if (av_a) na = mbs_[a_addr].total_coeff[plane][a_blk];
        if (av_b) nb = mbs_[b_addr].total_coeff[plane][b_blk];
        if (av_a && av_b) return (na + nb + 1) >> 1;
        return av_a ? na : av_b ? nb : 0;
    };

    // luma DC of Intra_16x16
    if (mb.kind == kMbI16) {
        int count = 0;
        if (cabac) {
            if (!cabac_residual_block(addr, mb, 0, 0, coef_.luma_dc, 16, count)) return false;
        } else {
            if (!cavlc_residual_block(r, luma_nc(0, 0), 0, 15, 16, coef_.luma_dc, &count)) return false;
        }
    }

    // luma AC or 4x4 / 8x8 blocks
    for (int b8 = 0; b8 < 4; ++b8) {
        if (!(mb.cbp & (1 << b8))) continue;
        if (mb.t8x8 && cabac) {
            int count = 0;
            if (!cabac_residual_block(addr, mb, 5, b8, coef_.luma8[b8], 64, count)) return false;
            for (int k = 0; k < 4; ++k) mb.total_coeff[0][b8 * 4 + k] = uint8_t(count);
            continue;
        }
        for (int k = 0; k < 4; ++k) {
            int blk = b8 * 4 + k, count = 0;
            int levels[16];
            bool ac = mb.kind == kMbI16;
            if (cabac) {
                if (!cabac_residual_block(addr, mb, ac ? 1 : 2, blk, levels, ac ? 15 : 16, count)) return false;
            } else {
                if (!cavlc_residual_block(r, luma_nc(blk, 0), 0, ac ? 14 : 15, ac ? 15 : 16, levels, &count))
                    return false;
            }
            mb.total_coeff[0][blk] = uint8_t(count);
            if (mb.t8x8) {
                for (int i = 0; i < 16; ++i) coef_.luma8[b8][4 * i + k] = levels[i];
            } else if (ac) {
                for (int i = 0; i < 15; ++i) coef_.luma[blk][i + 1] = levels[i];
            } else {
                for (int i = 0; i < 16; ++i) coef_.luma[blk][i] = levels[i];
            }
        }
    }

    // chroma DC
    if (mb.cbp & 0x30) {
        for (int c = 0; c < 2; ++c) {
            int count = 0;
            if (cabac) {
                if (!cabac_residual_block(addr, mb, 3, c, coef_.chroma_dc[c], 4, count)) return false;
            } else {
                if (!cavlc_residual_block(r, -1, 0, 3, 4, coef_.chroma_dc[c], &count)) return false;
            }
        }
    }

    // chroma AC
    if (mb.cbp & 0x20) {
        for (int c = 0; c < 2; ++c) {
            for (int blk = 0; blk < 4; ++blk) {
                int count = 0;
                int levels[16];
                if (cabac) {
                    if (!cabac_residual_block(addr, mb, 4, c * 4 + blk, levels, 15, count)) return false;
                } else {
                    if (!cavlc_residual_block(r, luma_nc(blk, c + 1), 0, 14, 15, levels, &count)) return false;
                }
                mb.total_coeff[c + 1][blk] = uint8_t(count);
                for (int i = 0; i < 15; ++i) coef_.chroma_ac[c][blk][i + 1] = levels[i];
            }
        }
    }
    return !r.overrun();
}

// ============================================================================
// CABAC macroblock parse
// ============================================================================
bool Decoder::parse_mb_cabac(MbData &mb) {
    bool b_slice = sh_.type() == 1;
    int  addr    = int(&mb - mbs_.data());
    memset(g_mvd, 0, sizeof(g_mvd));

    int t = cabac_mb_type(addr);
    if (t < 0) return false;
    int intra_base = (sh_.type() == 2) ? 0 : b_slice ? 23 : 5;
    if (t >= intra_base) {
        t -= intra_base;
        mb.intra   = true;
        mb.mb_type = t;
        mb.kind    = (t == 0) ? kMbINxN : (t == 25) ? kMbIPcm : kMbI16;
    } else {
        mb.mb_type = t;
        set_inter_layout(mb, b_slice);
    }

    if (mb.kind == kMbIPcm) {
        reader_->align();
        for (int i = 0; i < 384; ++i) coef_.pcm[i] = uint8_t(reader_->u(8));
        cabac_.init_engine(reader_);
        mb.cbp = 0x2f;
        mb.cbf_luma = 0xffff;
        mb.cbf_dc = 7;
        mb.cbf_cb = mb.cbf_cr = 15;
        for (int b = 0; b < 16; ++b) mb.total_coeff[0][b] = 16;
        prev_mb_had_delta_ = false;
        return !reader_->overrun();
    }

    int  num_ref[2]  = {sh_.num_ref_idx_active[0] << mb.field, sh_.num_ref_idx_active[1] << mb.field};
    bool small_parts = false;

    if (mb.kind == kMbI16) {
        mb.i16_mode = (t - 1) % 4;
        int chroma  = ((t - 1) / 4) % 3;
        mb.cbp      = (chroma << 4) | ((t >= 13) ? 15 : 0);
    } else if (mb.kind == kMbINxN) {
        if (pps_active_->transform_8x8_mode) {
            int inc = 0;
            int a = mb_available(addr, 0), b = mb_available(addr, 1);
            if (a >= 0 && mbs_[a].t8x8) ++inc;
            if (b >= 0 && mbs_[b].t8x8) ++inc;
            mb.t8x8 = cabac_.decode_decision(399 + inc);
        }
        int n = mb.t8x8 ? 4 : 16;
        for (int i = 0; i < n; ++i) {
            int flag = cabac_.decode_decision(68);
            int rem  = -1;
            if (!flag) {
                rem = cabac_.decode_decision(69);
                rem |= cabac_.decode_decision(69) << 1;
                rem |= cabac_.decode_decision(69) << 2;
            }
            mb.ipred[i] = int8_t(rem);
        }
    } else if (mb.num_parts == 4 && mb.kind != kMbBDirect) {
        for (int s = 0; s < 4; ++s) {
            mb.sub_type[s]   = cabac_sub_mb_type();
            mb.sub_direct[s] = b_slice && mb.sub_type[s] == 0;
            if (mb.sub_direct[s] ? !sps_active_->direct_8x8_inference : sub_w(mb.sub_type[s], b_slice) * sub_h(mb.sub_type[s], b_slice) < 64)
                small_parts = true;
        }
        for (int list = 0; list < 2; ++list)
            for (int s = 0; s < 4; ++s) {
                if (mb.sub_direct[s] || !(sub_pred(mb.sub_type[s], b_slice) & (1 << list))) continue;
                int ref = num_ref[list] > 1 ? cabac_ref_idx(addr, mb, list, s * 4) : 0;
                if (ref >= num_ref[list]) return false;
                fill_ref(mb, list, (s & 1) * 8, (s >> 1) * 8, 8, 8, ref);
            }
        for (int list = 0; list < 2; ++list)
            for (int s = 0; s < 4; ++s) {
                if (mb.sub_direct[s] || !(sub_pred(mb.sub_type[s], b_slice) & (1 << list))) continue;
                int w = sub_w(mb.sub_type[s], b_slice), h = sub_h(mb.sub_type[s], b_slice);
                for (int y = 0; y < 8; y += h)
                    for (int x = 0; x < 8; x += w) {
                        int bx = (s & 1) * 8 + x, by = (s >> 1) * 8 + y;
                        int blk = blk_of(bx, by);
                        int dx  = cabac_mvd(addr, mb, list, blk, 0);
                        int dy  = cabac_mvd(addr, mb, list, blk, 1);
                        for (int j = by; j < by + h; j += 4)
                            for (int i = bx; i < bx + w; i += 4) {
                                g_mvd[list][blk_of(i, j)][0] = dx;
                                g_mvd[list][blk_of(i, j)][1] = dy;
                            }
                        fill_mvd(mb, list, bx, by, w, h, dx, dy);
                    }
            }
    } else if (mb.kind != kMbBDirect) {
        for (int list = 0; list < 2; ++list)
            for (int p = 0; p < mb.num_parts; ++p) {
                if (!(part_pred(mb, b_slice, p) & (1 << list))) continue;
                int x = (mb.part_w == 8) ? p * 8 : 0, y = (mb.part_h == 8) ? p * 8 : 0;
                int ref = num_ref[list] > 1 ? cabac_ref_idx(addr, mb, list, blk_of(x, y)) : 0;
                if (ref >= num_ref[list]) return false;
                fill_ref(mb, list, x, y, mb.part_w, mb.part_h, ref);
            }
        for (int list = 0; list < 2; ++list)
            for (int p = 0; p < mb.num_parts; ++p) {
                if (!(part_pred(mb, b_slice, p) & (1 << list))) continue;
                int x = (mb.part_w == 8) ? p * 8 : 0, y = (mb.part_h == 8) ? p * 8 : 0;
                int blk = blk_of(x, y);
                int dx  = cabac_mvd(addr, mb, list, blk, 0);
                int dy  = cabac_mvd(addr, mb, list, blk, 1);
                for (int j = y; j < y + mb.part_h; j += 4)
                    for (int i = x; i < x + mb.part_w; i += 4) {
                        g_mvd[list][blk_of(i, j)][0] = dx;
                        g_mvd[list][blk_of(i, j)][1] = dy;
                    }
                fill_mvd(mb, list, x, y, mb.part_w, mb.part_h, dx, dy);
            }
    }
    if (mb.intra) mb.chroma_mode = cabac_chroma_mode(addr);

    if (mb.kind != kMbI16) {
        mb.cbp = cabac_cbp(addr, mb);
        if ((mb.cbp & 15) && pps_active_->transform_8x8_mode && !mb.intra && !small_parts &&
            (mb.kind != kMbBDirect || sps_active_->direct_8x8_inference)) {
            int inc = 0;
            int a = mb_available(addr, 0), b = mb_available(addr, 1);
            if (a >= 0 && mbs_[a].t8x8) ++inc;
            if (b >= 0 && mbs_[b].t8x8) ++inc;
            mb.t8x8 = cabac_.decode_decision(399 + inc);
        }
    }

    mb.qp = mb_qp_;
    if ((mb.cbp & 0x3f) || mb.kind == kMbI16) {
        int delta = cabac_qp_delta();
        if (delta < -26 || delta > 25) return false;
        mb.qp_delta        = delta;
        prev_mb_had_delta_ = delta != 0;
        mb_qp_             = (mb_qp_ + delta + 52) % 52;
        mb.qp              = mb_qp_;
        if (!parse_residual(*reader_, mb)) return false;
    } else {
        prev_mb_had_delta_ = false;
    }
    return !reader_->overrun();
}

// ----------------------------------------------------------------------------
// CABAC syntax elements (clause 9.3.3.1)
// ----------------------------------------------------------------------------
int Decoder::cabac_mb_skip(int addr) {
    int inc = 0;
    int a = mb_available(addr, 0), b = mb_available(addr, 1);
    if (a >= 0 && !mbs_[a].skip) ++inc;
    if (b >= 0 && !mbs_[b].skip) ++inc;
    return cabac_.decode_decision((sh_.type() == 0 ? 11 : 24) + inc);
}

int Decoder::cabac_field_flag(int addr) {
    int inc = 0;
    int a = pair_available(addr, 0), b = pair_available(addr, 1);
    if (a >= 0 && mbs_[a].field) ++inc;
    if (b >= 0 && mbs_[b].field) ++inc;
    return cabac_.decode_decision(70 + inc);
}

int Decoder::cabac_mb_type_i(int off, bool slice_i, int addr) {
    int b0;
    if (slice_i) {
        int inc = 0;
        int a = mb_available(addr, 0), b = mb_available(addr, 1);
        if (a >= 0 && mbs_[a].kind != kMbINxN) ++inc;
        if (b >= 0 && mbs_[b].kind != kMbINxN) ++inc;
        b0 = cabac_.decode_decision(off + inc);
    } else {
        b0 = cabac_.decode_decision(off);
    }
    if (!b0) return 0;
    if (cabac_.decode_terminate()) return 25;
    int o1 = slice_i ? off + 3 : off + 1;
    int luma = cabac_.decode_decision(o1);
    int chroma = cabac_.decode_decision(o1 + 1);
    if (chroma) chroma += cabac_.decode_decision(slice_i ? off + 5 : off + 2);
    int pa = slice_i ? (chroma ? off + 6 : off + 6) : off + 3;
    int pb = slice_i ? off + 7 : off + 3;
    int pred = cabac_.decode_decision(pa) << 1;
    pred |= cabac_.decode_decision(pb);
    return 1 + pred + 4 * chroma + 12 * luma;
}

int Decoder::cabac_mb_type(int addr) {
    int type = sh_.type();
    if (type == 2) return cabac_mb_type_i(3, true, addr);
    if (type == 0) {
        if (cabac_.decode_decision(14)) return 5 + cabac_mb_type_i(17, false, addr);
        if (!cabac_.decode_decision(15)) return cabac_.decode_decision(16) ? 3 : 0;
        return cabac_.decode_decision(17) ? 1 : 2;
    }
    int inc = 0;
    int a = mb_available(addr, 0), b = mb_available(addr, 1);
    if (a >= 0 && !(mbs_[a].kind == kMbBSkip || mbs_[a].kind == kMbBDirect)) ++inc;
    if (b >= 0 && !(mbs_[b].kind == kMbBSkip || mbs_[b].kind == kMbBDirect)) ++inc;
    if (!cabac_.decode_decision(27 + inc)) return 0;
    if (!cabac_.decode_decision(27 + 3)) return 1 + cabac_.decode_decision(27 + 5);
    int bits = cabac_.decode_decision(27 + 4) << 3;
    bits |= cabac_.decode_decision(27 + 5) << 2;
    bits |= cabac_.decode_decision(27 + 5) << 1;
    bits |= cabac_.decode_decision(27 + 5);
    if (bits < 8) return bits + 3;
    if (bits == 13) return 23 + cabac_mb_type_i(32, false, addr);
    if (bits == 14) return 11;
    if (bits == 15) return 22;
    bits = (bits << 1) | cabac_.decode_decision(27 + 5);
    return bits - 4;
}

int Decoder::cabac_sub_mb_type() {
    if (sh_.type() == 0) {
        if (cabac_.decode_decision(21)) return 0;
        if (!cabac_.decode_decision(22)) return 1;
        return cabac_.decode_decision(23) ? 2 : 3;
    }
    if (!cabac_.decode_decision(36)) return 0;
    if (!cabac_.decode_decision(37)) return 1 + cabac_.decode_decision(39);
    int type = 3;
    if (cabac_.decode_decision(38)) {
        if (cabac_.decode_decision(39)) return 11 + cabac_.decode_decision(39);
        type += 4;
    }
    type += 2 * cabac_.decode_decision(39);
    type += cabac_.decode_decision(39);
    return type;
}

int Decoder::cabac_ref_idx(int addr, const MbData &mb, int list, int blk) {
    int x = kBlkX[blk] * 4, y = kBlkY[blk] * 4;
    int inc = 0;
    for (int n = 0; n < 2; ++n) {
        int na, nb;
        if (!neighbour_4x4(addr, n == 0 ? x - 1 : x, n == 0 ? y : y - 1, na, nb)) continue;
        const MbData &m = (na == addr) ? mb : mbs_[na];
        if (m.skip || m.intra || m.kind == kMbBDirect) continue;
        if (m.kind == kMbB && m.mb_type == 22 && m.sub_direct[nb >> 2]) continue;
        // a frame macroblock sees a field neighbour's index halved
        int zero_limit = (!mb.field && m.field) ? 1 : 0;
        if (m.ref_idx[list][nb] > zero_limit) inc += (n == 0) ? 1 : 2;
    }
    int ref = 0;
    int ctx = 54 + inc;
    while (cabac_.decode_decision(ctx)) {
        ++ref;
        ctx = 54 + (ref == 1 ? 4 : 5);
        if (ref > 32) return 99;
    }
    return ref;
}

int Decoder::cabac_mvd(int addr, const MbData &mb, int list, int blk, int comp) {
    int x = kBlkX[blk] * 4, y = kBlkY[blk] * 4;
    int sum = 0;
    for (int n = 0; n < 2; ++n) {
        int na, nb;
        if (!neighbour_4x4(addr, n == 0 ? x - 1 : x, n == 0 ? y : y - 1, na, nb)) continue;
        const MbData &m = (na == addr) ? mb : mbs_[na];
        int abs_mvd     = m.mvd[list][nb][comp];
        if (comp && !mb.field && m.field) abs_mvd *= 2;
        if (comp && mb.field && !m.field) abs_mvd /= 2;
        sum += abs_mvd;
    }
    int base = comp ? 47 : 40;
    int inc  = sum < 3 ? 0 : sum > 32 ? 2 : 1;
    if (!cabac_.decode_decision(base + inc)) return 0;
    int prefix = 1;
    while (prefix < 9 && cabac_.decode_decision(base + std::min(prefix + 2, 6))) ++prefix;
    int value = prefix;
    if (prefix >= 9) {
        int k = 3;
        while (cabac_.decode_bypass()) {
            value += 1 << k;
            if (++k > 24) return 0;
        }
        while (k--) value += cabac_.decode_bypass() << k;
    }
    return cabac_.decode_bypass() ? -value : value;
}

int Decoder::cabac_cbp(int addr, const MbData &mb) {
    int cbp = 0;
    for (int b8 = 0; b8 < 4; ++b8) {
        int x = (b8 & 1) * 8, y = (b8 >> 1) * 8;
        int cond[2] = {0, 0};
        for (int n = 0; n < 2; ++n) {
            int na, nb;
            if (!neighbour_4x4(addr, n == 0 ? x - 1 : x, n == 0 ? y : y - 1, na, nb)) continue;
            int b8n = nb >> 2;
            if (na == addr) {
                cond[n] = ((cbp >> b8n) & 1) == 0;
                continue;
            }
            const MbData &m = mbs_[na];
            if (m.kind == kMbIPcm) continue;
            if (!m.skip && ((m.cbp >> b8n) & 1)) continue;
            cond[n] = 1;
        }
        cbp |= cabac_.decode_decision(73 + cond[0] + 2 * cond[1]) << b8;
    }
    int a = mb_available(addr, 0), b = mb_available(addr, 1);
    auto chroma_cond = [&](int n, int level) {
        if (n < 0) return 0;
        const MbData &m = mbs_[n];
        if (m.kind == kMbIPcm) return 1;
        if (m.skip) return 0;
        return level == 0 ? ((m.cbp >> 4) != 0 ? 1 : 0) : ((m.cbp >> 4) == 2 ? 1 : 0);
    };
    if (cabac_.decode_decision(77 + chroma_cond(a, 0) + 2 * chroma_cond(b, 0))) {
        cbp |= (1 + cabac_.decode_decision(77 + 4 + chroma_cond(a, 1) + 2 * chroma_cond(b, 1))) << 4;
    }
    (void)mb;
    return cbp;
}

int Decoder::cabac_qp_delta() {
    int inc = prev_mb_had_delta_ ? 1 : 0;
    int k   = 0;
    int ctx = 60 + inc;
    while (cabac_.decode_decision(ctx)) {
        ++k;
        ctx = 60 + (k == 1 ? 2 : 3);
        if (k > 200) return 999;
    }
    return (k & 1) ? (k + 1) / 2 : -(k / 2);
}

int Decoder::cabac_chroma_mode(int addr) {
    int inc = 0;
    int a = mb_available(addr, 0), b = mb_available(addr, 1);
    if (a >= 0 && mbs_[a].intra && mbs_[a].kind != kMbIPcm && mbs_[a].chroma_mode != 0) ++inc;
    if (b >= 0 && mbs_[b].intra && mbs_[b].kind != kMbIPcm && mbs_[b].chroma_mode != 0) ++inc;
    if (!cabac_.decode_decision(64 + inc)) return 0;
    if (!cabac_.decode_decision(64 + 3)) return 1;
    return cabac_.decode_decision(64 + 3) ? 3 : 2;
}

int Decoder::cabac_cbf_ctx(int addr, const MbData &mb, int cat, int blk) {
    int cond[2] = {0, 0};
    for (int n = 0; n < 2; ++n) {
        int na = -1, nb = 0;
        bool found;
        if (cat == 0 || cat == 3) {
            na    = mb_available(addr, n);
            found = na >= 0;
        } else if (cat == 4) {
            int c = blk & 3;
            int cx = (c & 1) * 4, cy = (c >> 1) * 4, xw, yw;
            found = neighbour_loc(addr, n == 0 ? cx - 1 : cx, n == 0 ? cy : cy - 1, true, na, xw, yw);
            if (found) nb = (yw / 4) * 2 + xw / 4;
        } else {
            int x = kBlkX[blk] * 4, y = kBlkY[blk] * 4;
            found = neighbour_4x4(addr, n == 0 ? x - 1 : x, n == 0 ? y : y - 1, na, nb);
        }
        if (!found) {
            cond[n] = mb.intra ? 1 : 0;
            continue;
        }
        const MbData &m = (na == addr) ? mb : mbs_[na];
        if (m.kind == kMbIPcm) {
            cond[n] = 1;
            continue;
        }
        if (na != addr && m.skip) continue;
        switch (cat) {
        case 0: cond[n] = (m.kind == kMbI16) ? (m.cbf_dc & 1) : 0; break;
        case 1:
        case 2:
            if (!((m.cbp >> (nb >> 2)) & 1)) break;
            cond[n] = m.t8x8 ? 1 : (m.cbf_luma >> nb) & 1;
            break;
        case 3:
            if ((m.cbp >> 4) == 0) break;
            cond[n] = (m.cbf_dc >> (1 + blk)) & 1;
            break;
        case 4:
            if ((m.cbp >> 4) != 2) break;
            cond[n] = ((blk >> 2) ? m.cbf_cr : m.cbf_cb) >> nb & 1;
            break;
        }
    }
    return cond[0] + 2 * cond[1];
}

bool Decoder::cabac_residual_block(int addr, MbData &mb, int cat, int blk, int *levels, int max_coeff, int &count) {
    static const int kCbfOff[5]  = {0, 4, 8, 12, 16};
    static const int kSigOff[5]  = {0, 15, 29, 44, 47};
    static const int kAbsOff[5]  = {0, 10, 20, 30, 39};
    for (int i = 0; i < max_coeff; ++i) levels[i] = 0;
    count = 0;

    if (cat != 5) {
        int cbf = cabac_.decode_decision(85 + kCbfOff[cat] + cabac_cbf_ctx(addr, mb, cat, blk));
        if (!cbf) return true;
        if (cat == 0) mb.cbf_dc |= 1;
        if (cat == 1 || cat == 2) mb.cbf_luma |= 1u << blk;
        if (cat == 3) mb.cbf_dc |= 2 << blk;
        if (cat == 4) {
            if (blk >> 2) mb.cbf_cr |= 1 << (blk & 3);
            else mb.cbf_cb |= 1 << (blk & 3);
        }
    } else {
        mb.cbf_luma |= 0xfu << (blk * 4);
    }

    // field macroblocks have their own significance map contexts
    bool fld      = mb.field;
    int sig_base  = (cat == 5) ? (fld ? 436 : 402) : (fld ? 277 : 105) + kSigOff[cat];
    int last_base = (cat == 5) ? (fld ? 451 : 417) : (fld ? 338 : 166) + kSigOff[cat];
    const uint8_t *sig8 = fld ? kSigCtx8x8Field : kSigCtx8x8Frame;
    int abs_base  = (cat == 5) ? 426 : 227 + kAbsOff[cat];

    // significance map
    bool sig[64] = {};
    int  num     = max_coeff;
    int  i       = 0;
    for (; i < num - 1; ++i) {
        int inc_s = (cat == 3) ? std::min(i, 2) : (cat == 5) ? sig8[i] : i;
        int inc_l = (cat == 3) ? std::min(i, 2) : (cat == 5) ? kLastCtx8x8[i] : i;
        if (cabac_.decode_decision(sig_base + inc_s)) {
            sig[i] = true;
            if (cabac_.decode_decision(last_base + inc_l)) break;
        }
    }
    if (i == num - 1) sig[num - 1] = true;

    // levels in reverse scan order
    int eq1 = 0, gt1 = 0;
    for (int k = num - 1; k >= 0; --k) {
        if (!sig[k]) continue;
        int inc0 = (gt1 != 0) ? 0 : std::min(4, 1 + eq1);
        int prefix = 0;
        if (cabac_.decode_decision(abs_base + inc0)) {
            prefix = 1;
            int inc = 5 + std::min(4 - (cat == 3 ? 1 : 0), gt1);
            while (prefix < 14 && cabac_.decode_decision(abs_base + inc)) ++prefix;
        }
        int value = prefix;
        if (prefix >= 14) {
            int kk = 0;
            while (cabac_.decode_bypass()) {
                value += 1 << kk;
                if (++kk > 24) return false;
            }
            while (kk--) value += cabac_.decode_bypass() << kk;
        }
        int abs_level = value + 1;
        if (abs_level == 1)
            ++eq1;
        else
            ++gt1;
        levels[k] = cabac_.decode_bypass() ? -abs_level : abs_level;
        ++count;
    }
    return !reader_->overrun();
}

// ============================================================================
// Motion vector prediction (clause 8.4.1.3)
// ============================================================================
void Decoder::neighbour_motion(int addr, const MbData &mb, int list, int x, int y, int &ref, int &mvx, int &mvy,
                               bool &avail) {
    int na, nb;
    ref = -1;
    mvx = mvy = 0;
    avail     = neighbour_4x4(addr, x, y, na, nb);
    if (!avail) return;
    const MbData &m = (na == addr) ? mb : mbs_[na];
    if (m.intra) return;
    ref = m.ref_idx[list][nb];
    if (ref < 0) {
        ref = -1;
        return;
    }
    mvx = m.mv[list][nb][0];
    mvy = m.mv[list][nb][1];

    // field and frame neighbours in MBAFF (clause 8.4.1.3.1)
    if (mb.field && !m.field) {
        mvy /= 2;
        ref *= 2;
    } else if (!mb.field && m.field) {
        mvy *= 2;
        ref >>= 1;
    }
}

static thread_local bool g_done[16];

void Decoder::mv_pred(int addr, const MbData &mb, int list, int ref, int bx, int by, int bw, int bh, int shape,
                      int &mvx, int &mvy) {
    int ra, rb, rc, ax, ay, bxv, byv, cx, cy;
    bool va, vb, vc;
    neighbour_motion(addr, mb, list, bx - 1, by, ra, ax, ay, va);
    neighbour_motion(addr, mb, list, bx, by - 1, rb, bxv, byv, vb);
    neighbour_motion(addr, mb, list, bx + bw, by - 1, rc, cx, cy, vc);

    // C inside the current macroblock is available only when already decoded
    if (vc && bx + bw < 16 && by - 1 >= 0) {
        int c_blk = blk_of(bx + bw, by - 1);
        if (!g_done[c_blk]) vc = false, rc = -1, cx = cy = 0;
    }
    if (!vc) neighbour_motion(addr, mb, list, bx - 1, by - 1, rc, cx, cy, vc);

    // directional prediction for 16x8 and 8x16
    if (shape == 1) {
        if (by == 0 && rb == ref) { mvx = bxv; mvy = byv; return; }
        if (by == 8 && ra == ref) { mvx = ax; mvy = ay; return; }
    } else if (shape == 2) {
        if (bx == 0 && ra == ref) { mvx = ax; mvy = ay; return; }
        if (bx == 8 && rc == ref) { mvx = cx; mvy = cy; return; }
    }

    if (!vb && !vc && va) {
        mvx = ax;
        mvy = ay;
        return;
    }
    int matches = (ra == ref) + (rb == ref) + (rc == ref);
    if (matches == 1) {
        if (ra == ref) { mvx = ax; mvy = ay; }
        else if (rb == ref) { mvx = bxv; mvy = byv; }
        else { mvx = cx; mvy = cy; }
        return;
    }
    mvx = std::max(std::min(ax, bxv), std::min(std::max(ax, bxv), cx));
    mvy = std::max(std::min(ay, byv), std::min(std::max(ay, byv), cy));
}

// ============================================================================
// Motion derivation of one inter macroblock
// ============================================================================
void Decoder::derive_motion(MbData &mb, int addr) {
    bool b_slice = sh_.type() == 1;
    for (int i = 0; i < 16; ++i) g_done[i] = false;
    memset(mb.mv, 0, sizeof(mb.mv));

    auto set_part = [&](int x, int y, int w, int h, int list, int ref, int mvx, int mvy) {
        for (int j = y; j < y + h; j += 4)
            for (int i = x; i < x + w; i += 4) {
                int b              = blk_of(i, j);
                mb.ref_idx[list][b] = int8_t(ref);
                mb.mv[list][b][0]  = int16_t(mvx);
                mb.mv[list][b][1]  = int16_t(mvy);
            }
    };
    auto mark_done = [&](int x, int y, int w, int h) {
        for (int j = y; j < y + h; j += 4)
            for (int i = x; i < x + w; i += 4) g_done[blk_of(i, j)] = true;
    };

    if (mb.kind == kMbPSkip) {
        int ra, ax, ay, rb, bxv, byv;
        bool va, vb;
        neighbour_motion(addr, mb, 0, -1, 0, ra, ax, ay, va);
        neighbour_motion(addr, mb, 0, 0, -1, rb, bxv, byv, vb);
        int mvx = 0, mvy = 0;
        if (va && vb && !(ra == 0 && ax == 0 && ay == 0) && !(rb == 0 && bxv == 0 && byv == 0))
            mv_pred(addr, mb, 0, 0, 0, 0, 16, 16, 0, mvx, mvy);
        set_part(0, 0, 16, 16, 0, 0, mvx, mvy);
    } else if (mb.kind == kMbBSkip || mb.kind == kMbBDirect) {
        derive_direct(mb, addr, 0, 4);
    } else if (mb.num_parts == 4) {
        for (int s = 0; s < 4; ++s) {
            int sx = (s & 1) * 8, sy = (s >> 1) * 8;
            if (mb.sub_direct[s]) {
                derive_direct(mb, addr, s, s + 1);
                mark_done(sx, sy, 8, 8);
                continue;
            }
            int w = sub_w(mb.sub_type[s], b_slice), h = sub_h(mb.sub_type[s], b_slice);
            int pred = sub_pred(mb.sub_type[s], b_slice);
            for (int y = 0; y < 8; y += h)
                for (int x = 0; x < 8; x += w) {
                    for (int list = 0; list < 2; ++list) {
                        if (!(pred & (1 << list))) {
                            set_part(sx + x, sy + y, w, h, list, -1, 0, 0);
                            continue;
                        }
                        int ref = mb.ref_idx[list][blk_of(sx, sy)];
                        int mvx, mvy;
                        mv_pred(addr, mb, list, ref, sx + x, sy + y, w, h, 0, mvx, mvy);
                        int b = blk_of(sx + x, sy + y);
                        set_part(sx + x, sy + y, w, h, list, ref, mvx + g_mvd[list][b][0], mvy + g_mvd[list][b][1]);
                    }
                    mark_done(sx + x, sy + y, w, h);
                }
        }
    } else {
        int shape = (mb.part_w == 16 && mb.part_h == 8) ? 1 : (mb.part_w == 8 && mb.part_h == 16) ? 2 : 0;
        for (int p = 0; p < mb.num_parts; ++p) {
            int x = (mb.part_w == 8) ? p * 8 : 0, y = (mb.part_h == 8) ? p * 8 : 0;
            int pred = b_slice ? kBPartPred[mb.mb_type][p] : 1;
            for (int list = 0; list < 2; ++list) {
                if (!(pred & (1 << list))) {
                    set_part(x, y, mb.part_w, mb.part_h, list, -1, 0, 0);
                    continue;
                }
                int ref = mb.ref_idx[list][blk_of(x, y)];
                int mvx, mvy;
                mv_pred(addr, mb, list, ref, x, y, mb.part_w, mb.part_h, shape, mvx, mvy);
                int b = blk_of(x, y);
                set_part(x, y, mb.part_w, mb.part_h, list, ref, mvx + g_mvd[list][b][0], mvy + g_mvd[list][b][1]);
            }
            mark_done(x, y, mb.part_w, mb.part_h);
        }
    }

    // picture identities for deblocking and co-located use; a field
    // macroblock refers to one parity of a frame
    for (int list = 0; list < 2; ++list)
        for (int b = 0; b < 16; ++b) {
            int ref = mb.ref_idx[list][b];
            if (mb.field) {
                int parity;
                const PicPtr &pic   = field_ref(list, ref, addr, parity);
                mb.ref_pic[list][b] = pic ? pic->id : -1;
                mb.ref_par[list][b] = int8_t(pic ? parity : -1);
                continue;
            }
            mb.ref_pic[list][b] = (ref >= 0 && ref < int(ref_list_[list].size()) && ref_list_[list][ref])
                                      ? ref_list_[list][ref]->id
                                      : -1;
        }
}

// Entry of the field reference list of a field macroblock: each frame gives
// its field of the macroblock's parity, then the other one (clause 8.2.4.2.5)
const PicPtr &Decoder::field_ref(int list, int ref, int addr, int &parity) const {
    static const PicPtr kNone;
    parity = ref_parity(addr, ref);
    if (ref < 0 || (ref >> 1) >= int(ref_list_[list].size())) return kNone;
    return ref_list_[list][ref >> 1];
}

// ============================================================================
// Direct prediction (clause 8.4.1.2)
// ============================================================================
// Co-located macroblock and 4x4 block for the block whose upper-left corner
// is that of luma4x4BlkIdx cblk (clause 8.4.1.2.1); scale 0 is One_To_One,
// 1 Frm_To_Fld and 2 Fld_To_Frm
bool Decoder::col_block(int addr, int cblk, const PicPtr &col_pic, const MbMotion *&col, int &blk, int &scale) const {
    col   = nullptr;
    scale = 0;
    if (!col_pic || addr >= int(col_pic->motion.size())) return false;
    int x = kBlkX[cblk] * 4, y = kBlkY[cblk] * 4;
    int col_addr = addr, ym = y;
    if (mbaff_) {
        bool cur_field = mbs_[addr].field, col_field = col_pic->motion[addr].field;
        if (!cur_field && col_field) {
            int top_diff = std::abs(col_pic->poc_top - cur_poc_);
            int bot_diff = std::abs(col_pic->poc_bottom - cur_poc_);
            col_addr     = (addr & ~1) + (top_diff < bot_diff ? 0 : 1);
            ym           = 8 * (addr & 1) + 4 * (y / 8);
            scale        = 2;
        } else if (cur_field && !col_field) {
            col_addr = (addr & ~1) + y / 8;
            ym       = (2 * y) % 16;
            scale    = 1;
        }
    }
    col = &col_pic->motion[col_addr];
    blk = blk_of(x, ym);
    return true;
}

void Decoder::derive_direct(MbData &mb, int addr, int sub_lo, int sub_hi) {
    const PicPtr &col_pic = ref_list_[1].empty() ? PicPtr() : ref_list_[1][0];
    bool infer8           = sps_active_->direct_8x8_inference;

    // motion of the co-located block, list 0 first
    auto col_motion = [&](int cblk, int &ref_col, int &mvx, int &mvy, int &pic_col, int &par_col, int &scale) {
        ref_col = -1;
        mvx = mvy = 0;
        pic_col = par_col = -1;
        const MbMotion *col;
        int blk;
        if (!col_block(addr, cblk, col_pic, col, blk, scale) || col->intra) return;
        int l   = (col->ref_idx[0][blk] >= 0) ? 0 : 1;
        ref_col = col->ref_idx[l][blk];
        mvx     = col->mv[l][blk][0];
        mvy     = col->mv[l][blk][1];
        pic_col = col->ref_pic[l][blk];
        par_col = col->ref_par[l][blk];
    };

    if (sh_.direct_spatial) {
        int ref[2], mvp[2][2] = {{0, 0}, {0, 0}};
        for (int list = 0; list < 2; ++list) {
            int ra, rb, rc, x, y;
            bool v;
            neighbour_motion(addr, mb, list, -1, 0, ra, x, y, v);
            neighbour_motion(addr, mb, list, 0, -1, rb, x, y, v);
            bool vc;
            neighbour_motion(addr, mb, list, 16, -1, rc, x, y, vc);
            if (!vc) neighbour_motion(addr, mb, list, -1, -1, rc, x, y, vc);
            auto min_pos = [](int a, int b) { return (a >= 0 && b >= 0) ? std::min(a, b) : std::max(a, b); };
            ref[list] = min_pos(ra, min_pos(rb, rc));
        }
        bool zero = false;
        if (ref[0] < 0 && ref[1] < 0) {
            ref[0] = ref[1] = 0;
            zero           = true;
        }
        bool saved[16];
        for (int i = 0; i < 16; ++i) saved[i] = g_done[i];
        for (int i = 0; i < 16; ++i) g_done[i] = false;
        for (int list = 0; list < 2; ++list)
            if (!zero && ref[list] >= 0) mv_pred(addr, mb, list, ref[list], 0, 0, 16, 16, 0, mvp[list][0], mvp[list][1]);
        for (int i = 0; i < 16; ++i) g_done[i] = saved[i];

        // the vertical co-located vector is used unscaled here
        bool col_short = col_pic && !ref_long_[1][0];
        for (int s = sub_lo; s < sub_hi; ++s) {
            for (int k = 0; k < 4; ++k) {
                int blk = s * 4 + k;
                int cblk = infer8 ? s * 5 : blk;
                int rcol, cmx, cmy, pcol, ppar, scale;
                col_motion(cblk, rcol, cmx, cmy, pcol, ppar, scale);
                bool col_zero = col_short && rcol == 0 && cmx >= -1 && cmx <= 1 && cmy >= -1 && cmy <= 1;
                for (int list = 0; list < 2; ++list) {
                    mb.ref_idx[list][blk] = int8_t(ref[list] < 0 ? -1 : ref[list]);
                    int mx = mvp[list][0], my = mvp[list][1];
                    if (zero || ref[list] < 0 || (ref[list] == 0 && col_zero)) mx = my = 0;
                    mb.mv[list][blk][0] = int16_t(mx);
                    mb.mv[list][blk][1] = int16_t(my);
                }
            }
        }
        return;
    }

    // temporal (clause 8.4.1.2.3)
    bool field = mbs_[addr].field;
    int  cur_par = addr & 1;
    for (int s = sub_lo; s < sub_hi; ++s) {
        for (int k = 0; k < 4; ++k) {
            int blk  = s * 4 + k;
            int cblk = infer8 ? s * 5 : blk;
            int rcol, cmx, cmy, pcol, ppar, scale;
            col_motion(cblk, rcol, cmx, cmy, pcol, ppar, scale);
            if (scale == 1) cmy /= 2;
            if (scale == 2) cmy *= 2;

            // refIdxL0 of the picture the co-located block referred to; a
            // field macroblock over a frame takes the field of its own parity
            int ref0 = 0;
            if (rcol >= 0) {
                ref0 = -1;
                int n = int(ref_list_[0].size());
                for (int i = 0; i < (field ? 2 * n : n) && ref0 < 0; ++i) {
                    if (!field) {
                        if (ref_list_[0][i] && ref_list_[0][i]->id == pcol) ref0 = i;
                        continue;
                    }
                    int par;
                    const PicPtr &p = field_ref(0, i, addr, par);
                    if (p && p->id == pcol && par == (scale == 1 ? cur_par : ppar)) ref0 = i;
                }
                if (ref0 < 0) {
                    ref0 = 0;
                    pic_errors_ |= kErrMissingRef;
                }
            }
            int mv0x = cmx, mv0y = cmy, mv1x = 0, mv1y = 0;
            PicPtr p0;
            int poc_cur = cur_poc_, poc0 = 0, poc1 = 0;
            if (field) {
                int par;
                p0      = field_ref(0, ref0, addr, par);
                poc_cur = cur_par ? cur_poc_bottom_ : cur_poc_top_;
                if (p0) poc0 = field_poc(*p0, par);
                if (col_pic) poc1 = field_poc(*col_pic, cur_par);
            } else {
                if (!ref_list_[0].empty()) p0 = ref_list_[0][ref0];
                if (p0) poc0 = p0->poc;
                if (col_pic) poc1 = col_pic->poc;
            }
            if (p0 && col_pic) {
                int tb = clip3(-128, 127, poc_cur - poc0);
                int td = clip3(-128, 127, poc1 - poc0);
                if (!ref_long_[0][ref0 >> int(field)] && td != 0) {
                    int tx  = (16384 + std::abs(td / 2)) / td;
                    int dsf = clip3(-1024, 1023, (tb * tx + 32) >> 6);
                    mv0x    = (dsf * cmx + 128) >> 8;
                    mv0y    = (dsf * cmy + 128) >> 8;
                    mv1x    = mv0x - cmx;
                    mv1y    = mv0y - cmy;
                }
            }
            mb.ref_idx[0][blk] = int8_t(ref0);
            mb.ref_idx[1][blk] = 0;
            mb.mv[0][blk][0]   = int16_t(mv0x);
            mb.mv[0][blk][1]   = int16_t(mv0y);
            mb.mv[1][blk][0]   = int16_t(mv1x);
            mb.mv[1][blk][1]   = int16_t(mv1y);
        }
    }
}

}  // namespace ids
