/* ============================================================================
 * ids_model_api.h : C interface to the reference model stages
 * ============================================================================ */
#ifndef IDS_MODEL_API_H
#define IDS_MODEL_API_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Whole-stream decode
 * ---------------------------------------------------------------------------- */
enum {
    IDS_DECODE_ORDER = 1,  /* frames in decode order */
    IDS_NV12         = 2,  /* NV12 instead of I420 */
    IDS_TRACE_BINS   = 4   /* every CABAC bin in the trace */
};

/* Returns the number of frames written, or -1 when a file cannot be opened.
 * trace_path may be NULL. */
int ids_decode_stream(const uint8_t *data, size_t size, const char *yuv_path, const char *trace_path, int flags);

/* ----------------------------------------------------------------------------
 * Inverse quantization and transforms; arrays in raster order (y * n + x)
 * ---------------------------------------------------------------------------- */
void ids_dequant4x4(int coeff[16], const uint8_t weight[16], int qp, int skip_dc);
void ids_dequant8x8(int coeff[64], const uint8_t weight[64], int qp);
void ids_idct4x4(const int coeff[16], int residual[16]);
void ids_idct8x8(const int coeff[64], int residual[64]);
void ids_luma_dc_transform(int dc[16], const uint8_t weight[16], int qp);
void ids_chroma_dc_transform(int dc[4], const uint8_t weight[16], int qp);
/* Nonzero when a value was saturated at the 16-bit limit since the last call */
int  ids_range_error(void);

/* ----------------------------------------------------------------------------
 * Intra prediction. top[0] is p[-1,-1], top[1 + x] is p[x,-1];
 * left[y] is p[-1,y]. size is 4, 8, 16, or 0 for an 8x8 chroma block.
 * ---------------------------------------------------------------------------- */
enum {
    IDS_AVAIL_LEFT     = 1,
    IDS_AVAIL_TOP      = 2,
    IDS_AVAIL_TOPLEFT  = 4,
    IDS_AVAIL_TOPRIGHT = 8
};
void ids_intra_pred(int size, int mode, const int *top, const int *left, int avail, uint8_t *pred, int stride);

/* ----------------------------------------------------------------------------
 * Inter prediction from a reference window (coordinates are clamped to it)
 * ---------------------------------------------------------------------------- */
void ids_luma_interp(const uint8_t *window, int stride, int width, int height, int x, int y, int mvx, int mvy,
                     int w, int h, uint8_t *out, int out_stride);
void ids_chroma_interp(const uint8_t *window, int stride, int width, int height, int x, int y, int mvx, int mvy,
                       int w, int h, uint8_t *out, int out_stride);
/* flags: 1 L0, 2 L1, 3 both; explicit_mode 0 gives the default average */
void ids_weighted_pred(const uint8_t *p0, const uint8_t *p1, int flags, int explicit_mode, int log_wd, int w0,
                       int w1, int o0, int o1, int w, int h, int stride, uint8_t *out);

/* ----------------------------------------------------------------------------
 * Deblocking
 * ---------------------------------------------------------------------------- */
typedef struct {
    int     mb_edge;
    int     intra[2];       /* [p, q] */
    int     nonzero[2];
    int     ref_pic[2][2];  /* [p, q][list], -1 when unused; a field is its own picture */
    int16_t mv[2][2][2];    /* [p, q][list][x, y], quarter samples */
    /* MBAFF; all zero for a progressive frame */
    int     vertical;       /* vertical edge */
    int     field[2];       /* [p, q] in a field macroblock */
    int     mixed_edge;     /* between a frame and a field macroblock pair */
    int     mbaff;          /* edge of an MBAFF frame */
} ids_bs_inputs;
int  ids_boundary_strength(const ids_bs_inputs *in);
/* indexA and indexB from qPav and the slice offsets (FilterOffsetA/B) */
void ids_filter_indices(int qp_av, int offset_a, int offset_b, int *index_a, int *index_b);
/* pix points at q0; step crosses the edge (1 for a vertical edge) */
void ids_filter_line(uint8_t *pix, int step, int chroma, int bs, int index_a, int index_b);

/* ----------------------------------------------------------------------------
 * CAVLC residual block; *bit_pos is advanced. Returns 1 on success.
 * nc is -1 for chroma DC.
 * ---------------------------------------------------------------------------- */
int ids_cavlc_block(const uint8_t *rbsp, size_t size, size_t *bit_pos, int nc, int start_idx, int end_idx,
                    int max_num_coeff, int *levels, int *total_coeff);

/* ----------------------------------------------------------------------------
 * CABAC engine; model 0 for I slices, 1 + cabac_init_idc otherwise
 * ---------------------------------------------------------------------------- */
typedef struct ids_cabac ids_cabac;
ids_cabac *ids_cabac_create(const uint8_t *rbsp, size_t size, size_t bit_pos);
void       ids_cabac_destroy(ids_cabac *engine);
void       ids_cabac_init_contexts(ids_cabac *engine, int model, int slice_qp);
void       ids_cabac_init_engine(ids_cabac *engine);
int        ids_cabac_decode_decision(ids_cabac *engine, int ctx_idx);
int        ids_cabac_decode_bypass(ids_cabac *engine);
int        ids_cabac_decode_terminate(ids_cabac *engine);
void       ids_cabac_state(const ids_cabac *engine, uint32_t *range, uint32_t *offset, size_t *bit_pos);
void       ids_cabac_context(const ids_cabac *engine, int ctx_idx, int *state, int *mps);

#ifdef __cplusplus
}
#endif

#endif
