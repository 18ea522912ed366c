// ============================================================================
// ids_sg_cases.cpp : synthesized stream cases
// ============================================================================
#include "ids_sg_cases.h"

#include <algorithm>
#include <cstdio>

#include "ids_sg_synth.h"

namespace ids_sg {

namespace {

uint64_t g_seed_offset = 0;

uint64_t case_seed(uint64_t base) { return base ^ (g_seed_offset * 0x9E3779B97F4A7C15ull); }

// ============================================================================
// Stream assembly
// ============================================================================
struct Builder {
    Sps                  sps;
    Pps                  pps;
    std::vector<uint8_t> stream;

    Builder(int width_mbs, int height_mbs, bool cabac, int max_refs, int pic_init_qp = 26) {
        sps.valid              = true;
        sps.width_mbs          = width_mbs;
        sps.height_mbs         = height_mbs;
        sps.max_num_ref_frames = max_refs;
        pps.valid              = true;
        pps.cabac              = cabac;
        pps.pic_init_qp        = pic_init_qp;
        BitWriter ws, wp;
        write_sps(ws, sps);
        write_pps(wp, pps);
        append_nal(stream, 3, 7, ws.data());
        append_nal(stream, 3, 8, wp.data());
    }
    int num_mbs() const { return sps.width_mbs * sps.height_mbs; }

    std::vector<SliceOut> encode(const PictureDesc &pic) {
        SynthWriter writer(sps, pps);
        return writer.encode(pic);
    }
    void append(const std::vector<SliceOut> &slices) {
        for (const SliceOut &s : slices) append_nal(stream, s.ref_idc, s.nal_type, s.rbsp);
    }
    void add(const PictureDesc &pic) { append(encode(pic)); }
};

PictureDesc picture(int type, bool idr, int frame_num, int mbs, std::vector<int> starts) {
    PictureDesc pic;
    pic.type      = type;
    pic.idr       = idr;
    pic.frame_num = frame_num;
    pic.mbs.resize(size_t(mbs));
    for (size_t k = 0; k < starts.size(); ++k) {
        SliceDesc s;
        s.first_mb = starts[k];
        s.end_mb   = k + 1 < starts.size() ? starts[k + 1] : mbs;
        s.qp_delta = 2;
        pic.slices.push_back(s);
    }
    return pic;
}

// ============================================================================
// Random macroblock content
// ============================================================================
// Levels are kept small enough that no conforming stream leaves the 16-bit
// transform range at QP 24 to 32.
void random_levels(Random &rng, int *levels, int count, int max_nonzero, int budget) {
    for (int i = 0; i < count; ++i) levels[i] = 0;
    int nonzero = rng.range(1, max_nonzero);
    for (int k = 0; k < nonzero && budget > 0; ++k) {
        int pos = std::min(count - 1, rng.range(0, count - 1) * rng.range(0, count - 1) / (count - 1));
        int mag = rng.chance(75) ? 1 : rng.chance(70) ? rng.range(2, 4) : rng.range(5, 20);
        mag     = std::min(mag, budget);
        budget -= mag;
        levels[pos] = rng.chance(50) ? mag : -mag;
    }
}

void fill_residual(Random &rng, Mb &mb) {
    for (int blk = 0; blk < 16; ++blk) {
        if (mb.kind == kMbI16)
            random_levels(rng, mb.luma[blk] + 1, 15, 4, 30);
        else
            random_levels(rng, mb.luma[blk], 16, 6, 40);
    }
    if (mb.kind == kMbI16) {
        random_levels(rng, mb.luma_dc, 16, 8, 30);
        for (int &v : mb.luma_dc) v = std::max(-5, std::min(5, v));
    }
    for (int c = 0; c < 2; ++c) {
        random_levels(rng, mb.chroma_dc[c], 4, 3, 16);
        for (int b = 0; b < 4; ++b) random_levels(rng, mb.chroma_ac[c][b] + 1, 15, 3, 30);
    }
}

void random_pcm(Random &rng, Mb &mb) {
    mb.kind = kMbPcm;
    int base = rng.range(40, 200);
    for (int i = 0; i < 384; ++i) mb.pcm[i] = uint8_t(std::max(0, std::min(255, base + rng.range(-30, 30))));
}

void random_mb(Random &rng, Mb &mb, MbKind kind, bool cabac, int refs) {
    mb.kind = kind;
    switch (kind) {
    case kMbPcm:
        random_pcm(rng, mb);
        return;
    case kMbI16:
        mb.cbp = cabac ? 0 : (rng.chance(50) ? 15 : 0) | (rng.range(0, 2) << 4);
        break;
    case kMbI4:
        mb.cbp = rng.range(0, 47);
        break;
    case kMbInter: {
        mb.part = cabac ? 0 : rng.range(0, 3);
        for (int &s : mb.sub) s = rng.range(0, 3);
        for (int &r : mb.ref_idx) r = rng.range(0, refs - 1);
        int n = mvd_count(mb);
        for (int k = 0; k < n; ++k) {
            int span = rng.chance(85) ? 12 : 120;
            mb.mvd.push_back({rng.range(-span, span), rng.range(-span / 2, span / 2)});
        }
        mb.cbp = cabac ? 0 : rng.range(0, 47);
        break;
    }
    case kMbSkip:
        return;
    }
    fill_residual(rng, mb);
}

// Keeps the running QP inside 24..32; only coded macroblocks carry mb_qp_delta.
void assign_qp_deltas(Random &rng, PictureDesc &pic, int pic_init_qp = 26) {
    for (const SliceDesc &s : pic.slices) {
        int qp = pic_init_qp + s.qp_delta;
        for (int a = s.first_mb; a < s.end_mb && a < int(pic.mbs.size()); ++a) {
            Mb &mb = pic.mbs[size_t(a)];
            bool present = mb.kind == kMbI16 || ((mb.kind == kMbI4 || mb.kind == kMbInter) && mb.cbp);
            if (!present) continue;
            int lo      = std::max(-2, 24 - qp), hi = std::min(2, 32 - qp);
            mb.qp_delta = rng.range(lo, hi);
            qp += mb.qp_delta;
        }
    }
}

MbKind draw_kind(Random &rng, const int weights[5]) {
    int total = 0;
    for (int i = 0; i < 5; ++i) total += weights[i];
    int pick = rng.range(0, total - 1);
    for (int i = 0; i < 5; ++i) {
        if (pick < weights[i]) return MbKind(i);
        pick -= weights[i];
    }
    return kMbSkip;
}

// weights in MbKind order: skip, pcm, i16, i4, inter
void fill_picture(Random &rng, PictureDesc &pic, const int weights[5], bool cabac, int refs, int pic_init_qp = 26) {
    for (Mb &mb : pic.mbs) random_mb(rng, mb, draw_kind(rng, weights), cabac, refs);
    if (!cabac) assign_qp_deltas(rng, pic, pic_init_qp);
}

void pcm_frame(const PictureDesc &pic, int width_mbs, int height_mbs, std::vector<uint8_t> &frame) {
    int w = width_mbs * 16, h = height_mbs * 16;
    frame.assign(size_t(w * h * 3 / 2), 0);
    for (int a = 0; a < width_mbs * height_mbs; ++a) {
        const uint8_t *pcm = pic.mbs[size_t(a)].pcm;
        int            mx = a % width_mbs, my = a / width_mbs;
        for (int y = 0; y < 16; ++y)
            for (int x = 0; x < 16; ++x) frame[size_t((my * 16 + y) * w + mx * 16 + x)] = pcm[y * 16 + x];
        for (int c = 0; c < 2; ++c)
            for (int y = 0; y < 8; ++y)
                for (int x = 0; x < 8; ++x)
                    frame[size_t(w * h + c * w * h / 4 + (my * 8 + y) * (w / 2) + mx * 8 + x)] =
                        pcm[256 + c * 64 + y * 8 + x];
    }
}

// Cuts a slice inside bits [from, to) of its RBSP, after a non-zero byte
bool cut_slice(SliceOut &slice, size_t from, size_t to, std::string &info) {
    for (size_t n = (from + (to - from) / 2 + 7) / 8; n * 8 < to; ++n) {
        if (n * 8 <= from || !slice.rbsp[n - 1]) continue;
        info += "cut_bit=" + std::to_string(n * 8) + "\n";
        slice.rbsp.resize(n);
        return true;
    }
    return false;
}

// ============================================================================
// I_PCM in CAVLC and CABAC
// ============================================================================
bool build_pcm(CaseResult &r, bool cabac) {
    Builder b(8, 6, cabac, 2);
    Random  rng(case_seed(cabac ? 0x5043 : 0x5043 + 1));
    int     n = b.num_mbs();

    // all-PCM IDR picture, whose output is known exactly
    PictureDesc p0 = picture(kSliceI, true, 0, n, {0});
    for (Mb &mb : p0.mbs) random_pcm(rng, mb);
    pcm_frame(p0, 8, 6, r.known_frame);
    b.add(p0);

    static const int kMixedP[5]      = {20, 15, 15, 15, 35};
    static const int kMixedI[5]      = {0, 30, 35, 35, 0};
    static const int kCabacP[5]      = {30, 25, 20, 0, 25};
    static const int kCabacI[5]      = {0, 50, 50, 0, 0};
    PictureDesc      p1 = picture(kSliceP, false, 1, n, {0});
    fill_picture(rng, p1, cabac ? kCabacP : kMixedP, cabac, 1);
    b.add(p1);

    PictureDesc p2 = picture(kSliceI, false, 2, n, {0, 21});
    p2.slices[1].disable_deblocking = 2;
    fill_picture(rng, p2, cabac ? kCabacI : kMixedI, cabac, 1);
    b.add(p2);

    PictureDesc p3 = picture(kSliceP, false, 3, n, {0, 30});
    p3.slices[0].alpha_offset_div2 = 3;
    p3.slices[0].beta_offset_div2  = -2;
    fill_picture(rng, p3, cabac ? kCabacP : kMixedP, cabac, 1);
    b.add(p3);

    r.stream = b.stream;
    return true;
}

bool build_pcm_cavlc(CaseResult &r) { return build_pcm(r, false); }
bool build_pcm_cabac(CaseResult &r) { return build_pcm(r, true); }

// ============================================================================
// Truncation inside residual data and inside a later partition's mvd
// ============================================================================
const int kTruncMb = 21;

bool build_trunc(CaseResult &r, bool in_mvd, bool cut) {
    Builder b(8, 6, false, 2);
    Random  rng(case_seed(in_mvd ? 0x7472 : 0x7473));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 10, 45, 45, 0};
    static const int kInter[5] = {15, 5, 15, 15, 50};
    PictureDesc      p0        = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p0, kIntra, false, 1);
    b.add(p0);

    // Without deblocking in the cut picture its concealed macroblocks are
    // exact copies of picture 0, which the check script verifies.
    PictureDesc p1 = picture(kSliceP, false, 1, n, {0});
    p1.slices[0].disable_deblocking = in_mvd ? 1 : 0;
    fill_picture(rng, p1, kInter, false, 1);
    Mb &mb = p1.mbs[kTruncMb];
    mb     = Mb{};
    if (in_mvd) {
        // 16x8 whose second mvd is a 23-bit code
        random_mb(rng, mb, kMbInter, false, 1);
        mb.part = 1;
        mb.mvd  = {{3, -2}, {1500, 1}};
    } else {
        random_mb(rng, mb, kMbInter, false, 1);
        mb.part = 0;
        mb.mvd  = {{-5, 4}};
        mb.cbp  = 47;
    }
    assign_qp_deltas(rng, p1);
    std::vector<SliceOut> slices = b.encode(p1);
    if (cut) {
        const MbBits *bits = nullptr;
        for (const MbBits &m : slices[0].mbs)
            if (m.addr == kTruncMb) bits = &m;
        if (!bits) return false;
        size_t from = in_mvd ? bits->mvd_start[1] : bits->residual_start;
        size_t to   = in_mvd ? bits->mvd_end[1] : bits->end;
        if (!cut_slice(slices[0], from, to, r.info)) return false;
        r.info += "error_pic=1\nerror_mb=" + std::to_string(kTruncMb) + "\nerror_flags=0x2\n";
        r.info += std::string("full=") + (in_mvd ? "trunc_mvd_full" : "trunc_residual_full") + "\n";
        r.info += "intact_frames=1\n";
        if (in_mvd) {
            r.info += "intact=1:0:" + std::to_string(kTruncMb) + "\n";
            r.info += "conceal=1:" + std::to_string(kTruncMb) + ":" + std::to_string(n) + ":0\n";
        } else {
            // deblocking of the concealed area reaches one macroblock row up
            r.info += "intact=1:0:" + std::to_string(kTruncMb - 8) + "\n";
        }
    }
    b.append(slices);

    PictureDesc p2 = picture(kSliceP, false, 2, n, {0, 24});
    fill_picture(rng, p2, kInter, false, 1);
    b.add(p2);
    r.stream = b.stream;
    return true;
}

bool build_trunc_residual(CaseResult &r) { return build_trunc(r, false, true); }
bool build_trunc_residual_full(CaseResult &r) { return build_trunc(r, false, false); }
bool build_trunc_mvd(CaseResult &r) { return build_trunc(r, true, true); }
bool build_trunc_mvd_full(CaseResult &r) { return build_trunc(r, true, false); }

// ============================================================================
// Macroblock count past the picture
// ============================================================================
bool build_overrun_skip(CaseResult &r, bool full) {
    Builder b(8, 6, false, 2);
    Random  rng(case_seed(0x6F76));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 10, 45, 45, 0};
    static const int kInter[5] = {30, 5, 10, 10, 45};
    PictureDesc      p0        = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p0, kIntra, false, 1);
    b.add(p0);

    // the final mb_skip_run runs seven macroblocks past the picture
    PictureDesc p1 = picture(kSliceP, false, 1, n + 7, {0});
    fill_picture(rng, p1, kInter, false, 1);
    for (int a = n - 3; a < n + 7; ++a) p1.mbs[size_t(a)] = Mb{};
    if (full) p1.slices[0].end_mb = n;
    b.add(p1);
    if (!full)
        r.info = "error_pic=1\nerror_mb=" + std::to_string(n) +
                 "\nerror_flags=0x4\nfull=overrun_skip_full\nintact_frames=2\n";
    r.stream = b.stream;
    return true;
}

bool build_overrun_pcm(CaseResult &r, bool cabac, bool full) {
    Builder b(8, 6, cabac, 2);
    Random  rng(case_seed(cabac ? 0x6F77 : 0x6F78));
    int     n = b.num_mbs();

    // the second slice holds six PCM macroblocks, three of them past the end
    static const int kIntraCavlc[5] = {0, 20, 40, 40, 0};
    static const int kIntraCabac[5] = {0, 50, 50, 0, 0};
    PictureDesc      p0             = picture(kSliceI, true, 0, n + 3, {0, n - 3});
    fill_picture(rng, p0, cabac ? kIntraCabac : kIntraCavlc, cabac, 1);
    for (int a = n - 3; a < n + 3; ++a) random_pcm(rng, p0.mbs[size_t(a)]);
    if (full) p0.slices[1].end_mb = n;
    b.add(p0);
    if (!full)
        r.info = "error_pic=0\nerror_mb=" + std::to_string(n) + "\nerror_flags=0x4\nfull=overrun_pcm_" +
                 (cabac ? "cabac" : "cavlc") + "_full\nintact_frames=1\n";
    r.stream = b.stream;
    return true;
}

bool build_overrun_skip_error(CaseResult &r) { return build_overrun_skip(r, false); }
bool build_overrun_skip_full(CaseResult &r) { return build_overrun_skip(r, true); }
bool build_overrun_pcm_cavlc(CaseResult &r) { return build_overrun_pcm(r, false, false); }
bool build_overrun_pcm_cavlc_full(CaseResult &r) { return build_overrun_pcm(r, false, true); }
bool build_overrun_pcm_cabac(CaseResult &r) { return build_overrun_pcm(r, true, false); }
bool build_overrun_pcm_cabac_full(CaseResult &r) { return build_overrun_pcm(r, true, true); }

// ============================================================================
// CABAC end_of_slice_flag set early, with data left in the NAL unit
// ============================================================================
bool build_cabac_end(CaseResult &r, bool full) {
    Builder b(8, 6, true, 2);
    Random  rng(case_seed(0x6565));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 50, 50, 0, 0};
    static const int kInter[5] = {30, 25, 20, 0, 25};
    PictureDesc      p0        = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p0, kIntra, true, 1);
    b.add(p0);

    PictureDesc p1 = picture(kSliceP, false, 1, n, {0});
    fill_picture(rng, p1, kInter, true, 1);
    if (!full) {
        p1.slices[0].end_flag_at = 20;
        p1.slices[0].extra_bytes = 8;
        r.info = "error_pic=1\nerror_mb=20\nerror_flags=0x8\nfull=cabac_end_early_full\nintact_frames=1\n";
        r.info += "intact=1:0:12\n";
    }
    b.add(p1);
    r.stream = b.stream;
    return true;
}

bool build_cabac_end_early(CaseResult &r) { return build_cabac_end(r, false); }
bool build_cabac_end_early_full(CaseResult &r) { return build_cabac_end(r, true); }

// ============================================================================
// Concealment against an equivalent conforming stream
// ============================================================================
// Every macroblock before the error is intra at the slice QP, so P_Skip in
// its place has zero motion from picture 0 and the slice QP, which is what
// concealment produces, deblocking included. The equivalent stream codes the
// concealed macroblocks as P_Skip.
bool build_conceal_equiv(CaseResult &r, bool cabac, bool full, bool idc2) {
    Builder b(8, 6, cabac, 2);
    Random  rng(case_seed(cabac ? 0x6365 : 0x6366));
    int     n     = b.num_mbs();
    int     error = cabac ? 20 : kTruncMb;

    static const int kIntraCavlc[5] = {0, 10, 45, 45, 0};
    static const int kIntraCabac[5] = {0, 50, 50, 0, 0};
    static const int kInterCavlc[5] = {15, 5, 15, 15, 50};
    static const int kInterCabac[5] = {30, 25, 20, 0, 25};
    const int       *intra          = cabac ? kIntraCabac : kIntraCavlc;
    const int       *inter          = cabac ? kInterCabac : kInterCavlc;
    PictureDesc      p0             = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p0, intra, cabac, 1);
    b.add(p0);

    PictureDesc p1 = picture(kSliceP, false, 1, n, {0, 30});
    p1.slices[0].disable_deblocking = idc2 ? 2 : 0;
    fill_picture(rng, p1, inter, cabac, 1);
    for (int a = 0; a < 30; ++a) {
        Mb &mb = p1.mbs[size_t(a)];
        if (a < error) random_mb(rng, mb = Mb{}, draw_kind(rng, intra), cabac, 1);
        mb.qp_delta = 0;
    }
    if (!cabac) {
        random_mb(rng, p1.mbs[size_t(error)] = Mb{}, kMbInter, false, 1);
        p1.mbs[size_t(error)].cbp = 47;
    }
    if (full) {
        for (int a = error; a < 30; ++a) p1.mbs[size_t(a)] = Mb{};
        b.add(p1);
    } else if (cabac) {
        p1.slices[0].end_flag_at = error;
        p1.slices[0].extra_bytes = 8;
        b.add(p1);
    } else {
        std::vector<SliceOut> slices = b.encode(p1);
        const MbBits         *bits   = nullptr;
        for (const MbBits &m : slices[0].mbs)
            if (m.addr == error) bits = &m;
        if (!bits || !cut_slice(slices[0], bits->residual_start, bits->end, r.info)) return false;
        b.append(slices);
    }

    PictureDesc p2 = picture(kSliceP, false, 2, n, {0});
    fill_picture(rng, p2, inter, cabac, 1);
    b.add(p2);
    if (!full) {
        // a cut in residual data ends as truncation or as illegal syntax, by
        // whether the trailing bits still parse
        r.info += "error_pic=1\nerror_mb=" + std::to_string(error) + (cabac ? "\nerror_flags=0x8" : "\nerror_any=0x3") +
                  "\nfull=conceal_equiv_" + (cabac ? "cabac" : "cavlc") + (idc2 ? "_idc2" : "") +
                  "_full\nintact_frames=3\n";
    }
    r.stream = b.stream;
    return true;
}

bool build_conceal_equiv_cavlc(CaseResult &r) { return build_conceal_equiv(r, false, false, false); }
bool build_conceal_equiv_cavlc_full(CaseResult &r) { return build_conceal_equiv(r, false, true, false); }
bool build_conceal_equiv_cabac(CaseResult &r) { return build_conceal_equiv(r, true, false, false); }
bool build_conceal_equiv_cabac_full(CaseResult &r) { return build_conceal_equiv(r, true, true, false); }
bool build_conceal_equiv_cavlc_idc2(CaseResult &r) { return build_conceal_equiv(r, false, false, true); }
bool build_conceal_equiv_cavlc_idc2_full(CaseResult &r) { return build_conceal_equiv(r, false, true, true); }
bool build_conceal_equiv_cabac_idc2(CaseResult &r) { return build_conceal_equiv(r, true, false, true); }
bool build_conceal_equiv_cabac_idc2_full(CaseResult &r) { return build_conceal_equiv(r, true, true, true); }

// ============================================================================
// Levels at QP 51, at the range limit and one past it
// ============================================================================
// Largest level per frame zig-zag position whose scaled value stays inside
// 16 bits at QP 51 with flat scaling (position classes of LevelScale4x4).
int qp51_limit(int scan) {
    static const int kX[16] = {0, 1, 0, 0, 1, 2, 3, 2, 1, 0, 1, 2, 3, 3, 2, 3};
    static const int kY[16] = {0, 0, 1, 2, 1, 0, 0, 1, 2, 3, 3, 2, 1, 2, 3, 3};
    bool             xe = !(kX[scan] & 1), ye = !(kY[scan] & 1);
    return (xe && ye) ? 9 : (!xe && !ye) ? 5 : 7;
}

bool build_qp51(CaseResult &r, bool overflow) {
    Builder b(4, 4, false, 1);
    Random  rng(case_seed(0x3531));
    int     n = b.num_mbs();

    PictureDesc p0            = picture(kSliceI, true, 0, n, {0});
    p0.slices[0].qp_delta     = 25;
    for (int a = 0; a < n; ++a) {
        Mb &mb = p0.mbs[size_t(a)];
        if (a % 4 == 3) {
            mb.kind        = kMbI16;
            mb.luma_dc[0]  = (a & 4 ? -1 : 1) * (overflow && a == 7 ? 37 : 36);
            continue;
        }
        mb.kind = kMbI4;
        mb.cbp  = 15;
        for (int blk = 0; blk < 16; ++blk) {
            int scan            = rng.range(0, 15);
            int mag             = qp51_limit(scan) + (overflow && blk == a % 16 ? 1 : 0);
            mb.luma[blk][scan]  = rng.chance(50) ? mag : -mag;
        }
    }
    b.add(p0);
    if (overflow) r.info = "error_pic=0\nerror_flags=0x20\n";
    r.stream = b.stream;
    return true;
}

bool build_qp51_limit(CaseResult &r) { return build_qp51(r, false); }
bool build_qp51_overflow(CaseResult &r) { return build_qp51(r, true); }

// ============================================================================
// Active reference entry without a picture
// ============================================================================
bool build_missing_ref(CaseResult &r) {
    Builder b(8, 6, false, 2);
    Random  rng(case_seed(0x6D72));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 10, 45, 45, 0};
    static const int kInter[5] = {15, 0, 5, 5, 75};
    PictureDesc      p0        = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p0, kIntra, false, 1);
    b.add(p0);

    // two active entries while the DPB holds one picture
    PictureDesc p1    = picture(kSliceP, false, 1, n, {0});
    p1.num_ref_active = 2;
    fill_picture(rng, p1, kInter, false, 2);
    b.add(p1);

    PictureDesc p2 = picture(kSliceP, false, 2, n, {0});
    fill_picture(rng, p2, kInter, false, 1);
    b.add(p2);
    r.info   = "error_pic=1\nerror_flags=0x40\n";
    r.stream = b.stream;
    return true;
}

// ============================================================================
// Three zero bytes inside slice data
// ============================================================================
// Position in an Annex B stream of byte rbsp_byte of the RBSP of the NAL unit
// whose header is at header, or 0 when the NAL unit is shorter
size_t rbsp_byte_position(const std::vector<uint8_t> &stream, size_t header, size_t rbsp_byte) {
    int zeros = 0;
    for (size_t pos = header + 1, n = 0; pos < stream.size(); ++pos) {
        uint8_t b = stream[pos];
        if (zeros >= 2 && b == 3) {
            zeros = 0;
            continue;
        }
        if (n++ == rbsp_byte) return pos;
        zeros = (b == 0) ? zeros + 1 : 0;
    }
    return 0;
}

// The bytes of a macroblock's residual data are overwritten with 0x000000,
// which ends the NAL unit there. The slice data after the zeros belongs to no
// NAL unit, and the second slice of the picture must still be found.
bool build_nal_zero_run(CaseResult &r, bool full) {
    Builder b(8, 6, false, 2);
    Random  rng(case_seed(0x6E7A));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 10, 45, 45, 0};
    static const int kInter[5] = {15, 5, 15, 15, 50};
    PictureDesc      p0        = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p0, kIntra, false, 1);
    b.add(p0);

    // Without deblocking the concealed macroblocks are copies of picture 0.
    PictureDesc p1 = picture(kSliceP, false, 1, n, {0, 30});
    for (SliceDesc &slice : p1.slices) slice.disable_deblocking = 1;
    fill_picture(rng, p1, kInter, false, 1);
    Mb &mb = p1.mbs[kTruncMb];
    random_mb(rng, mb = Mb{}, kMbInter, false, 1);
    mb.part = 0;
    mb.mvd  = {{-3, 2}};
    mb.cbp  = 47;
    assign_qp_deltas(rng, p1);
    // NAL unit header of the first slice, after its four-byte start code
    std::vector<SliceOut> slices = b.encode(p1);
    size_t                header = b.stream.size() + 4;
    b.append(slices);

    if (!full) {
        const MbBits *bits = nullptr;
        for (const MbBits &m : slices[0].mbs)
            if (m.addr == kTruncMb) bits = &m;
        if (!bits) return false;

        // The byte before the zeros is not zero, so the NAL unit ends exactly
        // there, and the byte after them is above 1, so no start code forms.
        bool placed = false;
        for (size_t k = (bits->residual_start + (bits->end - bits->residual_start) / 2 + 7) / 8;
             !placed && k * 8 + 8 < bits->end; ++k) {
            size_t pos = rbsp_byte_position(b.stream, header, k);
            if (pos == 0 || pos + 3 >= b.stream.size() || b.stream[pos - 1] == 0 || b.stream[pos + 3] < 2)
                continue;
            b.stream[pos] = b.stream[pos + 1] = b.stream[pos + 2] = 0;
            r.info += "zero_run_byte=" + std::to_string(pos) + "\n";
            placed = true;
        }
        if (!placed) return false;
        r.info += "error_pic=1\nerror_mb=" + std::to_string(kTruncMb) + "\nerror_flags=0x2\n";
        r.info += "full=nal_zero_run_full\nintact_frames=1\n";
        r.info += "intact=1:0:" + std::to_string(kTruncMb) + "\n";
        r.info += "conceal=1:" + std::to_string(kTruncMb) + ":30:0\n";
        r.info += "intact=1:30:" + std::to_string(n) + "\n";
    }

    PictureDesc p2 = picture(kSliceP, false, 2, n, {0});
    fill_picture(rng, p2, kInter, false, 1);
    b.add(p2);
    r.stream = b.stream;
    return true;
}

bool build_nal_zero_run_error(CaseResult &r) { return build_nal_zero_run(r, false); }
bool build_nal_zero_run_full(CaseResult &r) { return build_nal_zero_run(r, true); }

// ============================================================================
// QP of concealed macroblocks
// ============================================================================
// QP after the last macroblock of [first, end), from the slice QP
int running_qp(const PictureDesc &pic, int slice_qp, int first, int end) {
    int qp = slice_qp;
    for (int a = first; a < end; ++a) {
        const Mb &mb = pic.mbs[size_t(a)];
        if (mb.kind == kMbI16 || ((mb.kind == kMbI4 || mb.kind == kMbInter) && mb.cbp)) qp += mb.qp_delta;
    }
    return qp;
}

// Makes the QP after macroblock addr differ from every value of avoid; addr
// becomes intra 16x16
bool steer_qp(Random &rng, PictureDesc &pic, int slice_qp, int first, int addr, std::vector<int> avoid) {
    Mb &mb = pic.mbs[size_t(addr)];
    random_mb(rng, mb = Mb{}, kMbI16, false, 1);
    int before = running_qp(pic, slice_qp, first, addr);
    for (int delta : {3, -3, 4, -4, 5, -5}) {
        mb.qp_delta = delta;
        int qp = before + delta;
        if (qp >= 22 && qp <= 32 && std::find(avoid.begin(), avoid.end(), qp) == avoid.end()) return true;
    }
    return false;
}

// Picture 1 has four slices, at a pic_init_qp of 30. The damaged stream drops
// the second slice, cuts the third inside a macroblock whose mb_qp_delta is
// not zero, and cuts the fourth inside its first macroblock. The equivalent
// stream codes every concealed macroblock as P_Skip: the second slice at the
// QP that the first one ends with, and the rest of the cut slices, where
// P_Skip takes the QP of the macroblock before it or the slice QP.
// Deblocking of the concealed macroblocks next to intra macroblocks shows the
// QP in the samples.
const int kQpInit      = 30;
const int kQpStarts[4] = {0, 12, 24, 36};
const int kQpError     = 29;

bool build_conceal_qp(CaseResult &r, bool full) {
    Builder b(8, 6, false, 2, kQpInit);
    Random  rng(case_seed(0x7170));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 10, 45, 45, 0};
    static const int kInter[5] = {15, 5, 15, 15, 50};
    PictureDesc      p0        = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p0, kIntra, false, 1, kQpInit);
    b.add(p0);

    PictureDesc p1 = picture(kSliceP, false, 1, n, {kQpStarts[0], kQpStarts[1], kQpStarts[2], kQpStarts[3]});
    p1.slices[0].qp_delta = -4;
    p1.slices[2].qp_delta = -2;
    p1.slices[3].qp_delta = 1;
    for (int a = 0; a < n; ++a) {
        Mb &mb = p1.mbs[size_t(a)];
        if (a < kQpStarts[1] || (a >= kQpStarts[2] && a < kQpError))
            random_mb(rng, mb, draw_kind(rng, kIntra), false, 1);
    }
    for (int a : {kQpError, kQpStarts[3]}) {
        random_mb(rng, p1.mbs[size_t(a)], kMbInter, false, 1);
        p1.mbs[size_t(a)].cbp = 47;
    }
    assign_qp_deltas(rng, p1, kQpInit);

    // The QP at the end of the first slice and at the error differ from the
    // slice QPs and pic_init_qp, and both failing macroblocks change the QP.
    int qp0 = kQpInit + p1.slices[0].qp_delta, qp2 = kQpInit + p1.slices[2].qp_delta;
    int qp3 = kQpInit + p1.slices[3].qp_delta;
    if (!steer_qp(rng, p1, qp0, kQpStarts[0], kQpStarts[1] - 1, {qp0, qp2, qp3, kQpInit})) return false;
    int end0 = running_qp(p1, qp0, kQpStarts[0], kQpStarts[1]);
    if (!steer_qp(rng, p1, qp2, kQpStarts[2], kQpError - 1, {qp0, qp2, qp3, kQpInit, end0})) return false;
    int error = running_qp(p1, qp2, kQpStarts[2], kQpError);
    p1.mbs[size_t(kQpError)].qp_delta     = error + 2 <= 32 ? 2 : -2;
    p1.mbs[size_t(kQpStarts[3])].qp_delta = -3;
    p1.slices[1].qp_delta                 = end0 - kQpInit;

    if (full) {
        for (int a = kQpError; a < n; ++a) p1.mbs[size_t(a)] = Mb{};
        b.add(p1);
    } else {
        std::vector<SliceOut> slices = b.encode(p1);
        for (int k : {2, 3}) {
            int           addr = k == 2 ? kQpError : kQpStarts[3];
            const MbBits *bits = nullptr;
            for (const MbBits &m : slices[size_t(k)].mbs)
                if (m.addr == addr) bits = &m;
            if (!bits || !cut_slice(slices[size_t(k)], bits->residual_start, bits->end, r.info)) return false;
        }
        b.append({slices[0], slices[2], slices[3]});
        r.info += "error_pic=1\nerror_mb=" + std::to_string(kQpError) +
                  "\nerror_any=0x3\nfull=conceal_qp_full\nintact_frames=3\n";
        r.info += "conceal_qp=1:" + std::to_string(kQpStarts[1]) + ":" + std::to_string(kQpStarts[2]) + ":" +
                  std::to_string(end0) + "\n";
        r.info += "conceal_qp=1:" + std::to_string(kQpError) + ":" + std::to_string(kQpStarts[3]) + ":" +
                  std::to_string(error) + "\n";
        r.info += "conceal_qp=1:" + std::to_string(kQpStarts[3]) + ":" + std::to_string(n) + ":" +
                  std::to_string(qp3) + "\n";
    }

    PictureDesc p2 = picture(kSliceP, false, 2, n, {0});
    fill_picture(rng, p2, kInter, false, 1, kQpInit);
    b.add(p2);
    r.stream = b.stream;
    return true;
}

bool build_conceal_qp_error(CaseResult &r) { return build_conceal_qp(r, false); }
bool build_conceal_qp_full(CaseResult &r) { return build_conceal_qp(r, true); }

// The first slice of the IDR picture carries disable_deblocking_filter_idc 3,
// so it is dropped, and its macroblocks are concealed in grey at pic_init_qp
// ahead of the first slice taken, whose slice QP differs. Deblocking against
// the intra macroblocks below shows the QP.
bool build_conceal_qp_head(CaseResult &r) {
    Builder b(8, 6, false, 2, kQpInit);
    Random  rng(case_seed(0x7172));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 10, 45, 45, 0};
    static const int kInter[5] = {15, 5, 15, 15, 50};
    PictureDesc      p0        = picture(kSliceI, true, 0, n, {0, 16, 32});
    p0.slices[0].disable_deblocking = 3;
    p0.slices[1].qp_delta           = -4;
    p0.slices[2].qp_delta           = -1;
    fill_picture(rng, p0, kIntra, false, 1, kQpInit);
    b.add(p0);

    PictureDesc p1 = picture(kSliceP, false, 1, n, {0});
    fill_picture(rng, p1, kInter, false, 1, kQpInit);
    b.add(p1);
    PictureDesc p2 = picture(kSliceP, false, 2, n, {0, 24});
    fill_picture(rng, p2, kInter, false, 1, kQpInit);
    b.add(p2);

    r.info = "error_pic=0\nerror_flags=0x81\n";
    r.info += "conceal_qp=0:0:16:" + std::to_string(kQpInit) + "\n";
    r.stream = b.stream;
    return true;
}

// The first picture is a P picture with no reference picture. Both its slices
// are closed at their first macroblock and concealed in grey at their own
// slice QP, which differs from pic_init_qp. An IDR picture and a P picture
// follow.
bool build_conceal_qp_noref(CaseResult &r) {
    Builder b(8, 6, false, 2, kQpInit);
    Random  rng(case_seed(0x7171));
    int     n = b.num_mbs();

    static const int kIntra[5] = {0, 10, 45, 45, 0};
    static const int kInter[5] = {15, 5, 15, 15, 50};
    PictureDesc      p0        = picture(kSliceP, false, 0, n, {0, 20});
    p0.slices[0].qp_delta      = -3;
    p0.slices[1].qp_delta      = 4;
    fill_picture(rng, p0, kInter, false, 1, kQpInit);
    b.add(p0);

    PictureDesc p1 = picture(kSliceI, true, 0, n, {0});
    fill_picture(rng, p1, kIntra, false, 1, kQpInit);
    b.add(p1);
    PictureDesc p2 = picture(kSliceP, false, 1, n, {0});
    fill_picture(rng, p2, kInter, false, 1, kQpInit);
    b.add(p2);

    r.info = "error_pic=0\nerror_flags=0x40\n";
    r.info += "conceal_qp=0:0:20:" + std::to_string(kQpInit - 3) + "\n";
    r.info += "conceal_qp=0:20:" + std::to_string(n) + ":" + std::to_string(kQpInit + 4) + "\n";
    r.stream = b.stream;
    return true;
}

// ============================================================================
// Slices sent after the picture's last macroblock
// ============================================================================
// Model error flags of the check script's picture status
constexpr int kFlagSliceOrder = 0x10;
constexpr int kFlagUncovered  = 0x80;

// Status of a picture of single-macroblock slices sent in the order given, by
// the decoding position of the Interface Specification, section 10.2: a
// slice below the position is dropped, and macroblocks that no slice taken
// covers are concealed
std::string tail_drop_status(int picture, const std::vector<int> &order, int mbs) {
    int position = 0, flags = 0, concealed = 0, slices = 0;
    for (int first : order) {
        if (first < position) {
            flags |= kFlagSliceOrder;
            continue;
        }
        if (first > position) {
            concealed += first - position;
            flags |= kFlagUncovered;
        }
        ++slices;
        position = first + 1;
    }
    if (position < mbs) {
        concealed += mbs - position;
        flags |= kFlagUncovered;
    }
    char text[64];
    snprintf(text, sizeof text, "status=%d:0x%x:%d:%d\n", picture, flags, concealed, slices);
    return text;
}

// A picture of 2x2 macroblocks coded as one slice per macroblock. Every
// picture sends its slices in the order given, so the slice of macroblock 3
// decodes the last macroblock and the two slices after it start below the
// decoding position. The pictures repeat I, P, P, I, P, P, with an IDR
// picture every sixth.
bool build_tail_drop(CaseResult &r, bool cabac, const std::vector<int> &order, uint64_t seed) {
    Builder b(2, 2, cabac, 1);
    Random  rng(case_seed(seed));
    int     n = b.num_mbs();

    static const int kIntraCavlc[5] = {0, 10, 45, 45, 0};
    static const int kIntraCabac[5] = {0, 50, 50, 0, 0};
    static const int kInterCavlc[5] = {15, 5, 15, 15, 50};
    static const int kInterCabac[5] = {30, 25, 20, 0, 25};
    const char       kTypes[]       = "IPPIPPIPPIPPIPPIPPIPPIPP";
    int              frame_num      = 0;
    int              idr_pic_id     = 0;
    for (int k = 0; kTypes[k]; ++k) {
        bool intra = kTypes[k] == 'I';
        bool idr   = intra && k % 6 == 0;
        if (idr) frame_num = 0;
        PictureDesc pic = picture(intra ? kSliceI : kSliceP, idr, frame_num++, n, {0, 1, 2, 3});
        if (idr) pic.idr_pic_id = idr_pic_id++;
        const int *weights = intra ? (cabac ? kIntraCabac : kIntraCavlc) : (cabac ? kInterCabac : kInterCavlc);
        fill_picture(rng, pic, weights, cabac, 1);

        std::vector<SliceOut> slices = b.encode(pic);
        std::vector<SliceOut> sent;
        for (int first : order) sent.push_back(slices[size_t(first)]);
        b.append(sent);
        r.info += tail_drop_status(k, order, n);
    }
    char flags[48];
    snprintf(flags, sizeof flags, "error_pic=0\nerror_flags=0x%x\n", kFlagSliceOrder | kFlagUncovered);
    r.info += flags;
    r.stream = b.stream;
    return true;
}

bool build_tail_drop_1320_cavlc(CaseResult &r) { return build_tail_drop(r, false, {1, 3, 2, 0}, 0x7464); }
bool build_tail_drop_1320_cabac(CaseResult &r) { return build_tail_drop(r, true, {1, 3, 2, 0}, 0x7465); }
bool build_tail_drop_0321_cavlc(CaseResult &r) { return build_tail_drop(r, false, {0, 3, 2, 1}, 0x7466); }
bool build_tail_drop_0321_cabac(CaseResult &r) { return build_tail_drop(r, true, {0, 3, 2, 1}, 0x7467); }

}  // namespace

// ============================================================================
// Registry
// ============================================================================
void set_seed_offset(uint64_t offset) { g_seed_offset = offset; }

const std::vector<CaseEntry> &synth_cases() {
    static const std::vector<CaseEntry> cases = {
        {"pcm_cavlc", "I_PCM in I and P slices among intra and inter macroblocks, CAVLC", build_pcm_cavlc},
        {"pcm_cabac", "I_PCM in I and P slices with engine re-initialization, CABAC", build_pcm_cabac},
        {"trunc_residual", "P slice cut inside a macroblock's residual data", build_trunc_residual},
        {"trunc_residual_full", "the same stream before the cut", build_trunc_residual_full},
        {"trunc_mvd", "P slice cut inside the mvd of a 16x8 second partition", build_trunc_mvd},
        {"trunc_mvd_full", "the same stream before the cut", build_trunc_mvd_full},
        {"overrun_skip", "mb_skip_run running past the end of the picture", build_overrun_skip_error},
        {"overrun_skip_full", "the same stream ending at the picture", build_overrun_skip_full},
        {"overrun_pcm_cavlc", "slice data running three macroblocks past the picture, CAVLC",
         build_overrun_pcm_cavlc},
        {"overrun_pcm_cavlc_full", "the same stream ending at the picture", build_overrun_pcm_cavlc_full},
        {"overrun_pcm_cabac", "slice data running three macroblocks past the picture, CABAC",
         build_overrun_pcm_cabac},
        {"overrun_pcm_cabac_full", "the same stream ending at the picture", build_overrun_pcm_cabac_full},
        {"cabac_end_early", "end_of_slice_flag set with slice data left over", build_cabac_end_early},
        {"cabac_end_early_full", "the same stream with the flag at the slice end", build_cabac_end_early_full},
        {"conceal_equiv_cavlc", "truncated slice whose concealment equals P_Skip, CAVLC", build_conceal_equiv_cavlc},
        {"conceal_equiv_cavlc_full", "the equivalent stream with P_Skip", build_conceal_equiv_cavlc_full},
        {"conceal_equiv_cabac", "early end_of_slice_flag whose concealment equals P_Skip, CABAC",
         build_conceal_equiv_cabac},
        {"conceal_equiv_cabac_full", "the equivalent stream with P_Skip", build_conceal_equiv_cabac_full},
        {"conceal_equiv_cavlc_idc2", "conceal_equiv_cavlc with disable_deblocking_filter_idc 2",
         build_conceal_equiv_cavlc_idc2},
        {"conceal_equiv_cavlc_idc2_full", "the equivalent stream with P_Skip", build_conceal_equiv_cavlc_idc2_full},
        {"conceal_equiv_cabac_idc2", "conceal_equiv_cabac with disable_deblocking_filter_idc 2",
         build_conceal_equiv_cabac_idc2},
        {"conceal_equiv_cabac_idc2_full", "the equivalent stream with P_Skip", build_conceal_equiv_cabac_idc2_full},
        {"qp51_limit", "QP 51 levels at the largest value inside the 16-bit range", build_qp51_limit},
        {"qp51_overflow", "QP 51 levels one step past the 16-bit range", build_qp51_overflow},
        {"missing_ref", "ref_idx 1 used while the DPB holds one reference", build_missing_ref},
        {"nal_zero_run", "three zero bytes inside a macroblock's residual data end the NAL unit",
         build_nal_zero_run_error},
        {"nal_zero_run_full", "the same stream without the zero bytes", build_nal_zero_run_full},
        {"conceal_qp", "a lost slice and two cut slices concealed at the QP the rules give", build_conceal_qp_error},
        {"conceal_qp_full", "the equivalent stream with P_Skip", build_conceal_qp_full},
        {"conceal_qp_head", "first slice dropped, concealed at pic_init_qp", build_conceal_qp_head},
        {"conceal_qp_noref", "P picture without a reference, concealed at its slice QPs", build_conceal_qp_noref},
        {"tail_drop_1320_cavlc", "single-macroblock slices in the order 1, 3, 2, 0, CAVLC", build_tail_drop_1320_cavlc},
        {"tail_drop_1320_cabac", "single-macroblock slices in the order 1, 3, 2, 0, CABAC", build_tail_drop_1320_cabac},
        {"tail_drop_0321_cavlc", "single-macroblock slices in the order 0, 3, 2, 1, CAVLC", build_tail_drop_0321_cavlc},
        {"tail_drop_0321_cabac", "single-macroblock slices in the order 0, 3, 2, 1, CABAC", build_tail_drop_0321_cabac},
    };
    static const std::vector<CaseEntry> all = [] {
        std::vector<CaseEntry> list = cases;
        for (const CaseEntry &c : corner_cases()) list.push_back(c);
        return list;
    }();
    return all;
}

}  // namespace ids_sg
