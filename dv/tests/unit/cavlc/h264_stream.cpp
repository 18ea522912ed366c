// ============================================================================
// h264_stream.cpp : NAL units, parameter sets and slice headers
// ============================================================================
// Clauses 7.3.1 to 7.3.3 of ITU-T H.264, as far as slice_data() of a CAVLC
// frame picture.
#include <algorithm>
#include <dirent.h>

#include "h264_stream.h"

namespace cavlc {

namespace {

class Rbsp {
public:
    explicit Rbsp(const std::vector<uint8_t> &d) : d_(d) {}
    uint32_t u(int n) {
        uint32_t v = 0;
        for (int i = 0; i < n; ++i) {
            int b = (pos_ / 8 < d_.size()) ? (d_[pos_ / 8] >> (7 - pos_ % 8)) & 1 : 0;
            v     = (v << 1) | uint32_t(b);
            ++pos_;
        }
        return v;
    }
    uint32_t ue() {
        int z = 0;
        while (u(1) == 0 && z < 32) ++z;
        return z ? ((1u << z) - 1) + u(z) : 0;
    }
    int32_t se() {
        uint32_t k = ue();
        return (k & 1) ? int32_t((k + 1) / 2) : -int32_t(k / 2);
    }
    size_t pos() const { return pos_; }
    bool   more_data(size_t stop) const { return pos_ < stop; }

private:
    const std::vector<uint8_t> &d_;
    size_t                      pos_ = 0;
};

struct Sps {
    int  chroma_format = 1;
    int  log2_max_frame_num = 4;
    int  poc_type = 0, log2_max_poc_lsb = 4;
    bool delta_poc_always_zero = false;
    int  width = 0, height_map = 0;
    bool frame_mbs_only = true, mbaff = false, direct8x8 = true;
};

struct Pps {
    int  sps_id = 0;
    bool cabac = false, bottom_field_poc = false;
    int  slice_groups = 0, nref0 = 0, nref1 = 0;
    bool weighted_pred = false;
    int  weighted_bipred = 0, init_qp = 26, cb_offset = 0, cr_offset = 0;
    bool deblock_ctl = false, redundant_pic_cnt = false, t8mode = false;
};

void skip_scaling_list(Rbsp &r, int size) {
    int last = 8, next = 8;
    for (int j = 0; j < size; ++j) {
        if (next != 0) next = (last + r.se() + 256) % 256;
        last = next == 0 ? last : next;
    }
}

size_t stop_bit_of(const std::vector<uint8_t> &d) {
    size_t n = d.size();
    while (n > 0 && d[n - 1] == 0) --n;
    if (n == 0) return 0;
    int tz = 0;
    while (!(d[n - 1] >> tz & 1)) ++tz;
    return (n - 1) * 8 + size_t(7 - tz);
}

}  // namespace

std::vector<std::string> list_streams(const std::string &dir) {
    std::vector<std::string> out;
    if (DIR *d = opendir(dir.c_str())) {
        while (dirent *e = readdir(d)) {
            std::string n = e->d_name;
            if (n.size() > 4 && n.substr(n.size() - 4) == ".264") out.push_back(dir + "/" + n);
        }
        closedir(d);
    }
    std::sort(out.begin(), out.end());
    return out;
}

bool parse_stream(const std::string &file, std::vector<StreamSlice> &slices, std::string &why) {
    std::ifstream in(file, std::ios::binary);
    if (!in) {
        why = "cannot open";
        return false;
    }
    std::vector<uint8_t> data((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());

    // NAL units without start codes and emulation prevention bytes
    std::vector<std::pair<int, std::vector<uint8_t>>> nals;
    for (size_t i = 0; i + 3 <= data.size();) {
        if (data[i] == 0 && data[i + 1] == 0 && data[i + 2] == 1) {
            size_t s = i + 3, e = s;
            while (e + 3 <= data.size() && !(data[e] == 0 && data[e + 1] == 0 && (data[e + 2] == 1 || (data[e + 2] == 0 && e + 3 < data.size() && data[e + 3] == 1))))
                ++e;
            if (e + 3 > data.size()) e = data.size();
            std::vector<uint8_t> rbsp;
            for (size_t k = s + 1; k < e; ++k) {
                if (k >= s + 3 && data[k] == 3 && data[k - 1] == 0 && data[k - 2] == 0 && rbsp.size() >= 2 &&
                    rbsp[rbsp.size() - 1] == 0 && rbsp[rbsp.size() - 2] == 0)
                    continue;
                rbsp.push_back(data[k]);
            }
            nals.push_back({data[s], rbsp});
            i = e;
        } else {
            ++i;
        }
    }

    std::map<int, Sps> spss;
    std::map<int, Pps> ppss;
    for (auto &nal : nals) {
        int  type    = nal.first & 0x1f;
        int  ref_idc = nal.first >> 5;
        Rbsp r(nal.second);
        if (type == 7) {
            Sps s;
            int profile = int(r.u(8));
            r.u(16);
            int id = int(r.ue());
            if (profile == 100 || profile == 110 || profile == 122 || profile == 244 || profile == 44 ||
                profile == 83 || profile == 86 || profile == 118 || profile == 128) {
                s.chroma_format = int(r.ue());
                if (s.chroma_format == 3) r.u(1);
                r.ue();
                r.ue();
                r.u(1);
                if (r.u(1))
                    for (int i = 0; i < (s.chroma_format != 3 ? 8 : 12); ++i)
                        if (r.u(1)) skip_scaling_list(r, i < 6 ? 16 : 64);
            }
            s.log2_max_frame_num = int(r.ue()) + 4;
            s.poc_type           = int(r.ue());
            if (s.poc_type == 0) {
                s.log2_max_poc_lsb = int(r.ue()) + 4;
            } else if (s.poc_type == 1) {
                s.delta_poc_always_zero = r.u(1);
                r.se();
                r.se();
                int n = int(r.ue());
                for (int i = 0; i < n; ++i) r.se();
            }
            r.ue();
            r.u(1);
            s.width          = int(r.ue()) + 1;
            s.height_map     = int(r.ue()) + 1;
            s.frame_mbs_only = r.u(1);
            if (!s.frame_mbs_only) s.mbaff = r.u(1);
            s.direct8x8 = r.u(1);
            spss[id]    = s;
        } else if (type == 8) {
            Pps p;
            size_t stop  = stop_bit_of(nal.second);
            int    id    = int(r.ue());
            p.sps_id     = int(r.ue());
            p.cabac      = r.u(1);
            p.bottom_field_poc = r.u(1);
            p.slice_groups     = int(r.ue());
            if (p.slice_groups) {
                why = "slice groups";
                return false;
            }
            p.nref0           = int(r.ue());
            p.nref1           = int(r.ue());
            p.weighted_pred   = r.u(1);
            p.weighted_bipred = int(r.u(2));
            p.init_qp         = 26 + r.se();
            r.se();
            p.cb_offset         = r.se();
            p.cr_offset         = p.cb_offset;
            p.deblock_ctl       = r.u(1);
            r.u(1);
            p.redundant_pic_cnt = r.u(1);
            if (r.more_data(stop)) {
                p.t8mode = r.u(1);
                if (r.u(1))
                    for (int i = 0; i < 6 + 2 * p.t8mode; ++i)
                        if (r.u(1)) skip_scaling_list(r, i < 6 ? 16 : 64);
                p.cr_offset = r.se();
            }
            ppss[id] = p;
        } else if (type == 1 || type == 5) {
            StreamSlice ss;
            int first    = int(r.ue());
            int st       = int(r.ue()) % 5;
            const Pps &p = ppss.at(int(r.ue()));
            const Sps &s = spss.at(p.sps_id);
            if (p.cabac) {
                why = "CABAC stream";
                return false;
            }
            if (st > 2) {
                why = "SP or SI slice";
                return false;
            }
            r.u(s.log2_max_frame_num);
            bool field = false;
            if (!s.frame_mbs_only) field = r.u(1);
            if (field) {
                why = "field picture";
                return false;
            }
            bool mbaff = s.mbaff && !field;
            if (mbaff) {
                why = "MBAFF (the testbench's neighbour derivation covers frame macroblocks only)";
                return false;
            }
            if (type == 5) r.ue();
            if (s.poc_type == 0) {
                r.u(s.log2_max_poc_lsb);
                if (p.bottom_field_poc) r.se();
            } else if (s.poc_type == 1 && !s.delta_poc_always_zero) {
                r.se();
                if (p.bottom_field_poc) r.se();
            }
            if (p.redundant_pic_cnt) r.ue();
            int slice_type = st == 0 ? SLICE_P : st == 1 ? SLICE_B : SLICE_I;
            if (slice_type == SLICE_B) r.u(1);
            int nref0 = p.nref0, nref1 = p.nref1;
            if (slice_type != SLICE_I && r.u(1)) {
                nref0 = int(r.ue());
                if (slice_type == SLICE_B) nref1 = int(r.ue());
            }
            for (int l = 0; l < (slice_type == SLICE_B ? 2 : slice_type == SLICE_P ? 1 : 0); ++l) {
                if (r.u(1)) {
                    for (;;) {
                        uint32_t idc = r.ue();
                        if (idc == 3) break;
                        r.ue();
                    }
                }
            }
            if ((p.weighted_pred && slice_type == SLICE_P) || (p.weighted_bipred == 1 && slice_type == SLICE_B)) {
                r.ue();
                if (s.chroma_format) r.ue();
                for (int l = 0; l < (slice_type == SLICE_B ? 2 : 1); ++l) {
                    for (int i = 0; i <= (l ? nref1 : nref0); ++i) {
                        if (r.u(1)) {
                            r.se();
                            r.se();
                        }
                        if (s.chroma_format && r.u(1))
                            for (int c = 0; c < 4; ++c) r.se();
                    }
                }
            }
            if (ref_idc) {
                if (type == 5) {
                    r.u(2);
                } else if (r.u(1)) {
                    for (;;) {
                        uint32_t op = r.ue();
                        if (op == 0) break;
                        if (op == 1 || op == 3) r.ue();
                        if (op == 2) r.ue();
                        if (op == 3 || op == 6) r.ue();
                        if (op == 4) r.ue();
                    }
                }
            }
            ss.slice_qp = p.init_qp + r.se();
            if (p.deblock_ctl) {
                if (r.ue() != 1) {
                    r.se();
                    r.se();
                }
            }
            ss.cfg.slice_type = slice_type;
            ss.cfg.mbaff      = mbaff;
            ss.cfg.nref0      = nref0;
            ss.cfg.nref1      = nref1;
            ss.cfg.first_mb   = first * (mbaff ? 2 : 1);
            ss.cfg.t8mode     = p.t8mode;
            ss.cfg.direct8x8  = s.direct8x8;
            ss.cfg.width      = s.width;
            ss.cfg.height     = s.height_map * (s.frame_mbs_only ? 1 : 2);
            ss.rbsp           = nal.second;
            ss.start_bit      = r.pos();
            ss.stop_bit       = stop_bit_of(nal.second);
            ss.cb_qp_offset   = p.cb_offset;
            ss.cr_qp_offset   = p.cr_offset;
            if (!slices.empty() && first == 0) slices.back().last_in_picture = true;
            slices.push_back(ss);
        }
    }
    if (!slices.empty()) slices.back().last_in_picture = true;
    if (slices.empty()) why = "no slices";
    return !slices.empty();
}

SliceOut decode_stream_slice(const StreamSlice &s, std::map<int, NbCtx> &served) {
    const SliceCfg &c = s.cfg;
    auto nb = [&](int addr, const std::vector<MbRec> &done) {
        NbCtx       n;
        int         first = c.first_mb;
        int         a     = (addr % c.width) ? addr - 1 : -1;
        int         b     = addr - c.width;
        const MbRec *ma   = (a >= first) ? &done[size_t(a - first)] : nullptr;
        const MbRec *mb   = (b >= first) ? &done[size_t(b - first)] : nullptr;
        auto blk          = [](int x, int y) { return (x & 1) | ((y & 1) << 1) | ((x & 2) << 1) | ((y & 2) << 2); };
        for (int i = 0; i < 4; ++i) {
            n.a_avail[i] = ma;
            n.a_tc[i]    = ma ? ma->tc_luma[blk(3, i)] : 0;
            n.b_avail[i] = mb;
            n.b_tc[i]    = mb ? mb->tc_luma[blk(i, 3)] : 0;
        }
        for (int k = 0; k < 2; ++k)
            for (int i = 0; i < 2; ++i) {
                n.a_cavail[k][i] = ma;
                n.a_ctc[k][i]    = ma ? ma->tc_chroma[k][2 * i + 1] : 0;
                n.b_cavail[k][i] = mb;
                n.b_ctc[k][i]    = mb ? mb->tc_chroma[k][2 + i] : 0;
            }
        served[addr] = n;
        return n;
    };
    return decode_slice(s.rbsp, s.start_bit, s.stop_bit, c, nb);
}

void write_levels(std::ofstream &out, const StreamSlice &s, const SliceOut &decoded) {
    static const int chroma_qp[52] = {0,  1,  2,  3,  4,  5,  6,  7,  8,  9,  10, 11, 12, 13, 14, 15, 16, 17,
                                      18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 29, 30, 31, 32, 32, 33,
                                      34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};
    int qp = s.slice_qp;
    for (const auto &m : decoded.mbs) {
        if (m.cls == MBC_I_PCM) {
            // QPY of the next macroblock is predicted from the one before I_PCM
        } else {
            qp = (qp + m.qp_delta + 52) % 52;
        }
        if (!m.resid) continue;
        int qcb = chroma_qp[std::clamp(qp + s.cb_qp_offset, 0, 51)];
        int qcr = chroma_qp[std::clamp(qp + s.cr_qp_offset, 0, 51)];
        bool intra = m.cls == MBC_I_NXN || m.cls == MBC_I_16X16 || m.cls == MBC_I_PCM;
        out << m.mb_addr << ' ' << m.cls << ' ' << m.field << ' ' << intra << ' ' << m.t8 << ' ' << qp << ' '
            << qcb << ' ' << qcr << ' ' << m.mask;
        for (int c = 0; c < 27; ++c)
            for (int i = 0; i < 16; ++i) out << ' ' << ((m.mask >> c & 1) ? m.chunk[c][i] : 0);
        out << '\n';
    }
}

}  // namespace cavlc
