// ============================================================================
// ids_model_api.cpp : C interface to the reference model stages
// ============================================================================
#include "ids_model_api.h"
#include <cstdio>
#include "ids_cabac.h"
#include "ids_cavlc.h"
#include "ids_decoder.h"
#include "ids_dsp.h"

using namespace ids;

int ids_decode_stream(const uint8_t *data, size_t size, const char *yuv_path, const char *trace_path, int flags) {
    DecoderOptions opt;
    opt.decode_order = flags & IDS_DECODE_ORDER;
    opt.nv12         = flags & IDS_NV12;
    opt.trace_bins   = flags & IDS_TRACE_BINS;
    opt.output       = yuv_path ? fopen(yuv_path, "wb") : nullptr;
    if (yuv_path && !opt.output) return -1;
    if (trace_path) {
        opt.trace = fopen(trace_path, "w");
        if (!opt.trace) {
            if (opt.output) fclose(opt.output);
            return -1;
        }
    }
    int frames;
    {
        Decoder decoder(opt);
        decoder.decode_stream(data, size);
        decoder.flush();
        frames = decoder.frames_out();
    }
    if (opt.output) fclose(opt.output);
    if (opt.trace) fclose(opt.trace);
    return frames;
}

// ============================================================================
// Transforms
// ============================================================================
void ids_dequant4x4(int coeff[16], const uint8_t weight[16], int qp, int skip_dc) { dequant4x4(coeff, weight, qp, skip_dc); }
void ids_dequant8x8(int coeff[64], const uint8_t weight[64], int qp) { dequant8x8(coeff, weight, qp); }
void ids_idct4x4(const int coeff[16], int residual[16]) { idct4x4(coeff, residual); }
void ids_idct8x8(const int coeff[64], int residual[64]) { idct8x8(coeff, residual); }
void ids_luma_dc_transform(int dc[16], const uint8_t weight[16], int qp) { luma_dc_transform(dc, weight, qp); }
void ids_chroma_dc_transform(int dc[4], const uint8_t weight[16], int qp) { chroma_dc_transform(dc, weight, qp); }

int ids_range_error(void) {
    int e         = g_range_error;
    g_range_error = 0;
    return e;
}

// ============================================================================
// Prediction
// ============================================================================
void ids_intra_pred(int size, int mode, const int *top, const int *left, int avail, uint8_t *pred, int stride) {
    IntraRefs refs;
    refs.left_ok     = avail & IDS_AVAIL_LEFT;
    refs.top_ok      = avail & IDS_AVAIL_TOP;
    refs.topleft_ok  = avail & IDS_AVAIL_TOPLEFT;
    refs.topright_ok = avail & IDS_AVAIL_TOPRIGHT;
    int n_top  = (size == 4 || size == 8) ? 2 * size : (size == 16 ? 16 : 8);
    int n_left = size == 0 ? 8 : size;
    refs.top()[-1] = top[0];
    for (int i = 0; i < n_top; ++i) refs.top()[i] = top[1 + i];
    for (int i = 0; i < n_left; ++i) refs.left()[i] = left[i];
    refs.left()[-1] = top[0];
    if (size == 4 || size == 8)
        intra_pred_nxn(refs, size, mode, pred, stride);
    else if (size == 16)
        intra_pred_16x16(refs, mode, pred, stride);
    else
        intra_pred_chroma(refs, mode, pred, stride);
}

void ids_luma_interp(const uint8_t *window, int stride, int width, int height, int x, int y, int mvx, int mvy, int w,
                     int h, uint8_t *out, int out_stride) {
    PlaneRef ref{window, stride, width, height};
    luma_interp(ref, x, y, mvx, mvy, w, h, out, out_stride);
}

void ids_chroma_interp(const uint8_t *window, int stride, int width, int height, int x, int y, int mvx, int mvy, int w,
                       int h, uint8_t *out, int out_stride) {
    PlaneRef ref{window, stride, width, height};
    chroma_interp(ref, x, y, mvx, mvy, w, h, out, out_stride);
}

void ids_weighted_pred(const uint8_t *p0, const uint8_t *p1, int flags, int explicit_mode, int log_wd, int w0, int w1,
                       int o0, int o1, int w, int h, int stride, uint8_t *out) {
    weighted_pred(p0, p1, flags, explicit_mode, log_wd, w0, w1, o0, o1, w, h, stride, out);
}

// ============================================================================
// Deblocking
// ============================================================================
int ids_boundary_strength(const ids_bs_inputs *in) {
    BsInputs b{};
    b.mb_edge    = in->mb_edge;
    b.vertical   = in->vertical;
    b.mixed_edge = in->mixed_edge;
    b.mbaff      = in->mbaff;
    for (int s = 0; s < 2; ++s) {
        b.intra[s]   = in->intra[s];
        b.nonzero[s] = in->nonzero[s];
        b.field[s]   = in->field[s];
        for (int l = 0; l < 2; ++l) {
            b.ref_pic[s][l] = in->ref_pic[s][l];
            b.mv[s][l][0]   = in->mv[s][l][0];
            b.mv[s][l][1]   = in->mv[s][l][1];
        }
    }
    return derive_bs(b);
}

void ids_filter_indices(int qp_av, int offset_a, int offset_b, int *index_a, int *index_b) {
    *index_a = clip3(0, 51, qp_av + offset_a);
    *index_b = clip3(0, 51, qp_av + offset_b);
}

void ids_filter_line(uint8_t *pix, int step, int chroma, int bs, int index_a, int index_b) {
    filter_line(pix, step, chroma != 0, bs, index_a, index_b);
}

// ============================================================================
// Entropy decoding
// ============================================================================
int ids_cavlc_block(const uint8_t *rbsp, size_t size, size_t *bit_pos, int nc, int start_idx, int end_idx,
                    int max_num_coeff, int *levels, int *total_coeff) {
    BitReader reader(rbsp, size);
    reader.set_pos(*bit_pos);
    bool ok  = cavlc_residual_block(reader, nc, start_idx, end_idx, max_num_coeff, levels, total_coeff);
    *bit_pos = reader.pos();
    return ok ? 1 : 0;
}

struct ids_cabac {
    BitReader   reader;
    CabacEngine engine;
};

ids_cabac *ids_cabac_create(const uint8_t *rbsp, size_t size, size_t bit_pos) {
    ids_cabac *c = new ids_cabac;
    c->reader    = BitReader(rbsp, size);
    c->reader.set_pos(bit_pos);
    return c;
}

void ids_cabac_destroy(ids_cabac *engine) { delete engine; }
void ids_cabac_init_contexts(ids_cabac *engine, int model, int slice_qp) { engine->engine.init_contexts(model, slice_qp); }
void ids_cabac_init_engine(ids_cabac *engine) { engine->engine.init_engine(&engine->reader); }
int  ids_cabac_decode_decision(ids_cabac *engine, int ctx_idx) { return engine->engine.decode_decision(ctx_idx); }
int  ids_cabac_decode_bypass(ids_cabac *engine) { return engine->engine.decode_bypass(); }
int  ids_cabac_decode_terminate(ids_cabac *engine) { return engine->engine.decode_terminate(); }

void ids_cabac_state(const ids_cabac *engine, uint32_t *range, uint32_t *offset, size_t *bit_pos) {
    *range   = engine->engine.range();
    *offset  = engine->engine.offset();
    *bit_pos = engine->reader.pos();
}

void ids_cabac_context(const ids_cabac *engine, int ctx_idx, int *state, int *mps) {
    *state = engine->engine.ctx[ctx_idx].state;
    *mps   = engine->engine.ctx[ctx_idx].mps;
}
