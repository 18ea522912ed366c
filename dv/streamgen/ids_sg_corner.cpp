// ============================================================================
// ids_sg_corner.cpp : far motion vectors, temporal direct, POC corner cases
// ============================================================================
#include <algorithm>
#include <cstdlib>

#include "ids_sg_cases.h"
#include "ids_sg_synth.h"

namespace ids_sg {

namespace {

// ============================================================================
// Stream assembly with a free parameter set
// ============================================================================
struct Stream {
    Sps                  sps;
    Pps                  pps;
    std::vector<uint8_t> bytes;

    Stream(int width_mbs, int height_mbs, bool cabac, int max_refs) {
        sps.valid              = true;
        sps.width_mbs          = width_mbs;
        sps.height_mbs         = height_mbs;
        sps.max_num_ref_frames = max_refs;
        pps.valid              = true;
        pps.cabac              = cabac;
    }
    int  mbs() const { return sps.width_mbs * sps.height_mbs; }
    void parameter_sets() {
        BitWriter ws, wp;
        write_sps(ws, sps);
        write_pps(wp, pps);
        append_nal(bytes, 3, 7, ws.data());
        append_nal(bytes, 3, 8, wp.data());
    }
    void add(const PictureDesc &pic) {
        SynthWriter writer(sps, pps);
        for (const SliceOut &s : writer.encode(pic)) append_nal(bytes, s.ref_idc, s.nal_type, s.rbsp);
    }
};

PictureDesc make_picture(int type, bool idr, int frame_num, int mbs) {
    PictureDesc pic;
    pic.type      = type;
    pic.idr       = idr;
    pic.frame_num = frame_num;
    pic.mbs.resize(size_t(mbs));
    SliceDesc s;
    s.end_mb   = mbs;
    s.qp_delta = 2;
    pic.slices.push_back(s);
    return pic;
}

void noise_pcm(Random &rng, Mb &mb) {
    mb.kind  = kMbPcm;
    int base = rng.range(30, 220);
    for (int i = 0; i < 384; ++i) mb.pcm[i] = uint8_t(std::max(0, std::min(255, base + rng.range(-40, 40))));
}

// Inter macroblock whose first partition carries FIRST; later partitions
// differ by small steps
void inter_mb(Random &rng, Mb &mb, bool cabac, int refs, std::array<int, 2> first) {
    mb      = Mb{};
    mb.kind = kMbInter;
    mb.part = cabac ? 0 : rng.range(0, 3);
    for (int &s : mb.sub) s = rng.range(0, 3);
    for (int &r : mb.ref_idx) r = rng.range(0, refs - 1);
    int n = mvd_count(mb);
    mb.mvd.push_back(first);
    for (int k = 1; k < n; ++k) mb.mvd.push_back({rng.range(-24, 24), rng.range(-12, 12)});
}

// ============================================================================
// Motion vectors far outside the picture
// ============================================================================
// Inter macroblocks sit on every other row and column, so all their
// neighbours are intra and the first partition's vector equals its mvd. The
// grid moves by one macroblock from picture to picture. Vectors point up to
// 600 samples past the left and right edges and 170 past the top and bottom
// (level 3.0 allows 256 vertically), in all eight directions, with random
// quarter-sample fractions.
bool build_far_mv(CaseResult &r, bool cabac) {
    Stream s(5, 4, cabac, 2);
    s.parameter_sets();
    Random rng(cabac ? 0x4641 : 0x4642);
    int    w = 80, h = 64, n = s.mbs();

    PictureDesc p0 = make_picture(kSliceI, true, 0, n);
    for (Mb &mb : p0.mbs) noise_pcm(rng, mb);
    s.add(p0);

    static const int kDir[8][2] = {{-1, 0}, {1, 0}, {0, -1}, {0, 1}, {-1, -1}, {1, -1}, {-1, 1}, {1, 1}};
    int              count      = 0;
    for (int k = 1; k <= 8; ++k) {
        PictureDesc p    = make_picture(kSliceP, false, k % 16, n);
        int         refs = cabac ? 1 : std::min(k, 2);
        p.num_ref_active = refs;
        for (int a = 0; a < n; ++a) {
            Mb &mb = p.mbs[size_t(a)];
            int x = a % 5, y = a / 5;
            if ((x & 1) != (k & 1) || (y & 1) != ((k >> 1) & 1)) {
                mb      = Mb{};
                mb.kind = rng.chance(70) ? kMbI16 : kMbPcm;
                if (mb.kind == kMbPcm) noise_pcm(rng, mb);
                continue;
            }
            const int *dir  = kDir[count++ % 8];
            bool       near = rng.chance(25);
            int        dx   = near ? w + rng.range(1, 24) : w + rng.range(16, 600);
            int        dy   = near ? h + rng.range(1, 24) : h + rng.range(8, 170);
            inter_mb(rng, mb, cabac, refs,
                     {dir[0] * (4 * dx + rng.range(0, 3)), dir[1] * (4 * dy + rng.range(0, 3))});
        }
        s.add(p);
    }
    r.stream = s.bytes;
    return true;
}

bool build_far_mv_cavlc(CaseResult &r) { return build_far_mv(r, false); }
bool build_far_mv_cabac(CaseResult &r) { return build_far_mv(r, true); }

// ============================================================================
// Temporal direct and implicit weights
// ============================================================================
// Every B picture is B_Skip throughout, so each macroblock takes temporal
// direct motion from the co-located P picture, whose macroblocks are intra,
// or refer to the long-term IDR picture or to short-term pictures. The PPS
// sets weighted_bipred_idc 2, so every direct block is weighted implicitly.
struct Planned {
    int                  type;
    bool                 ref;
    int                  poc;  // PicOrderCnt of the frame
    int                  refs_l0;
    std::vector<ListMod> mod_l1;
    std::vector<Mmco>    mmco;
};

// TopFieldOrderCnt of POC type 1 before delta_pic_order_cnt[0]
// (clause 8.2.1.2)
int expected_poc_type1(const Sps &sps, int frame_num_offset, int frame_num, bool ref) {
    int cycle = int(sps.offset_for_ref_frame.size());
    int abs   = cycle ? frame_num_offset + frame_num : 0;
    if (!ref && abs > 0) --abs;
    int expected = 0;
    if (abs > 0) {
        int delta = 0;
        for (int v : sps.offset_for_ref_frame) delta += v;
        int count    = (abs - 1) / cycle;
        int in_cycle = (abs - 1) % cycle;
        expected     = count * delta;
        for (int i = 0; i <= in_cycle; ++i) expected += sps.offset_for_ref_frame[size_t(i)];
    }
    if (!ref) expected += sps.offset_for_non_ref_pic;
    return expected;
}

void p_content(Random &rng, PictureDesc &p, int refs) {
    for (Mb &mb : p.mbs) {
        int pick = rng.range(0, 99);
        if (pick < 25) {
            mb      = Mb{};
            mb.kind = kMbI16;
        } else if (pick < 35) {
            mb = Mb{};
            noise_pcm(rng, mb);
        } else {
            inter_mb(rng, mb, false, refs, {rng.range(-160, 160), rng.range(-80, 80)});
        }
    }
}

bool build_direct(CaseResult &r, const std::vector<Planned> &plan, int poc_type, int max_refs) {
    Stream s(4, 3, false, max_refs);
    s.sps.poc_type         = poc_type;
    s.sps.log2_max_poc_lsb = 10;
    if (poc_type == 1) {
        s.sps.offset_for_ref_frame   = {6, 2, 9};
        s.sps.offset_for_non_ref_pic = -5;
        s.sps.offset_top_to_bottom   = -1;
    }
    s.pps.weighted_bipred_idc = 2;
    s.parameter_sets();
    Random rng(0x4449 + uint64_t(poc_type));
    int    n = s.mbs(), frame_num = 0, offset = 0, prev_frame_num = 0;

    for (size_t k = 0; k < plan.size(); ++k) {
        const Planned &step = plan[k];
        if (k && plan[k - 1].ref) frame_num = (frame_num + 1) % 16;
        if (frame_num < prev_frame_num) offset += 16;
        prev_frame_num = frame_num;

        PictureDesc p         = make_picture(step.type, k == 0, frame_num, n);
        p.nal_ref_idc         = step.ref ? 1 : 0;
        p.long_term_reference = k == 0;
        p.num_ref_active      = std::max(1, step.refs_l0);
        p.num_ref_active_l1   = 1;
        p.mods[1]             = step.mod_l1;
        p.mmco                = step.mmco;
        if (poc_type == 0) {
            p.poc_lsb = step.poc % 1024;
        } else {
            // the frame's POC is the bottom field's, one below the top
            int top     = step.poc - s.sps.offset_top_to_bottom;
            p.delta_poc0 = top - expected_poc_type1(s.sps, offset, frame_num, step.ref);
        }
        if (step.type == kSliceI) {
            for (Mb &mb : p.mbs) noise_pcm(rng, mb);
        } else if (step.type == kSliceP) {
            p_content(rng, p, p.num_ref_active);
        }
        s.add(p);
    }
    r.stream = s.bytes;
    return true;
}

// POC type 0 with distances past the clipping of tb and td. The P pictures
// at 200, 210 and 600 and the B pictures at 205, 500 and 450 give a
// DistScaleFactor of 1023 and of -1024 (default weights) as well as
// in-range ones, and list 1 of the B picture at 500 falls back to the
// swapped list 0.
bool build_direct_poc0(CaseResult &r) {
    std::vector<Planned> plan = {
        {kSliceI, true, 0, 0, {}, {}},      {kSliceP, true, 200, 1, {}, {}}, {kSliceP, true, 210, 2, {}, {}},
        {kSliceB, false, 205, 3, {}, {}},  {kSliceB, false, 500, 3, {}, {}},
        {kSliceP, true, 600, 3, {}, {}},   {kSliceB, false, 450, 4, {}, {}},
        {kSliceB, false, 590, 4, {{0, 1}}, {}},
    };
    return build_direct(r, plan, 0, 4);
}

// POC type 1 with a three-entry cycle, offset_for_non_ref_pic and a
// negative top-to-bottom offset, over a frame_num wrap. In group 2 MMCO 4
// raises MaxLongTermFrameIdx, MMCO 1 frees a frame and MMCO 3 makes the
// previous reference long-term. MMCO 4 in group 5 lowers the limit again,
// which drops that picture, and MMCO 2 in group 7 drops the long-term IDR
// picture. The co-located P picture uses two references, so the B pictures'
// three list 0 entries hold every picture it refers to.
bool build_direct_poc1(CaseResult &r) {
    std::vector<Planned> plan = {{kSliceI, true, 0, 0, {}, {}}};
    int                  poc  = 0;
    for (int group = 0; group < 9; ++group) {
        std::vector<Mmco> first;
        if (group == 2) first = {{4, 2, 0}, {1, 3, 0}, {3, 0, 1}};
        if (group == 5) first = {{4, 1, 0}};
        if (group == 7) first = {{2, 0, 0}};
        plan.push_back({kSliceP, true, poc + 8, group ? 2 : 1, {}, first});
        plan.push_back({kSliceP, true, poc + 16, 2, {}, {}});
        plan.push_back({kSliceB, false, poc + 10, 3, {}, {}});
        plan.push_back({kSliceB, false, poc + 13, 3, {{0, 0}}, {}});
        poc += 16;
    }
    return build_direct(r, plan, 1, 5);
}

// ============================================================================
// MBAFF frame and field pairs side by side
// ============================================================================
// CAVLC pictures of 6x3 macroblock pairs, written pair by pair. Field and
// frame pairs alternate in a checkerboard that moves with the picture, so
// every pair edge joins a frame pair and a field pair: frame over field,
// field over frame and side by side. Each macroblock is I_PCM or
// P_L0_16x16 without residual, so neither syntax element depends on its
// neighbours. Slices start mid-row, and their disable_deblocking_filter_idc
// takes the values 2, 0, 2 and 1 in turn, so the third slice meets pairs of
// the other kind on its left and top edges without filtering them.
struct PairSlice {
    int first_pair;
    int end_pair;
    int idc;
};

void mbaff_mb(BitWriter &w, Random &rng, bool p_slice, bool field, int refs, bool intra) {
    if (intra) {
        Mb mb;
        noise_pcm(rng, mb);
        w.ue(p_slice ? 30 : 25);
        w.align_zero();
        w.bytes(mb.pcm, 384);
        return;
    }
    int range = field ? 2 * refs : refs;
    w.ue(0);
    if (range > 1) w.te(uint32_t(rng.range(0, range - 1)), uint32_t(range - 1));
    w.se(rng.range(-40, 40));
    w.se(rng.range(-24, 24));
    w.ue(0);
}

bool build_mbaff_mixed(CaseResult &r) {
    const int width = 6, rows = 3, pairs = width * rows;
    Stream    s(width, 2 * rows, false, 2);
    s.sps.frame_mbs_only = false;
    s.sps.mbaff          = true;
    s.parameter_sets();
    Random rng(0x4D42);

    std::vector<PairSlice> slices = {{0, 4, 2}, {4, 8, 0}, {8, 13, 2}, {13, pairs, 1}};
    for (int k = 0; k < 5; ++k) {
        bool p_slice = k > 0;
        int  refs    = std::min(k, 2);
        for (const PairSlice &ps : slices) {
            SliceHeader sh;
            sh.nal_type              = k ? 1 : 5;
            sh.nal_ref_idc           = 1;
            sh.first_mb              = ps.first_pair;
            sh.slice_type            = p_slice ? kSliceP : kSliceI;
            sh.frame_num             = k;
            sh.num_ref_override      = p_slice;
            sh.num_ref_idx_active[0] = std::max(1, refs);
            sh.slice_qp_delta        = 2;
            sh.disable_deblocking    = ps.idc;
            sh.alpha_offset_div2     = ps.idc == 0 ? 2 : 0;
            sh.beta_offset_div2      = ps.idc == 0 ? -1 : 0;
            BitWriter w;
            write_slice_header(w, s.sps, s.pps, sh);
            for (int pair = ps.first_pair; pair < ps.end_pair; ++pair) {
                int  x = pair % width, y = pair / width;
                bool field = ((x + y + k) & 1) != 0;
                for (int bottom = 0; bottom < 2; ++bottom) {
                    if (p_slice) w.ue(0);
                    if (!bottom) w.bit(field);
                    mbaff_mb(w, rng, p_slice, field, refs, !p_slice || rng.chance(35));
                }
            }
            w.trailing();
            append_nal(s.bytes, 1, sh.nal_type, w.data());
        }
    }
    r.stream = s.bytes;
    return true;
}

}  // namespace

// ============================================================================
// Registry entries
// ============================================================================
const std::vector<CaseEntry> &corner_cases() {
    static const std::vector<CaseEntry> cases = {
        {"far_mv_cavlc", "vectors far outside the picture in eight directions, CAVLC", build_far_mv_cavlc},
        {"far_mv_cabac", "vectors far outside the picture in eight directions, CABAC", build_far_mv_cabac},
        {"direct_poc0", "temporal direct and implicit weights at clipped POC distances", build_direct_poc0},
        {"direct_poc1", "POC type 1 cycle, MMCO 2 and 4, temporal direct", build_direct_poc1},
        {"mbaff_mixed", "MBAFF frame and field pairs side by side, slices under idc 2", build_mbaff_mixed},
    };
    return cases;
}

}  // namespace ids_sg
