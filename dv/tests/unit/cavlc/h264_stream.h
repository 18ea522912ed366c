// ============================================================================
// h264_stream.h : Annex B streams cut into CAVLC slices for the testbench
// ============================================================================
#pragma once
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "cavlc_ref.h"

namespace cavlc {

struct StreamSlice {
    SliceCfg             cfg;
    std::vector<uint8_t> rbsp;
    size_t               start_bit       = 0;   // first bit of slice_data()
    size_t               stop_bit        = 0;   // rbsp_stop_one_bit
    bool                 last_in_picture = false;
    int                  slice_qp        = 26;
    int                  cb_qp_offset    = 0;
    int                  cr_qp_offset    = 0;
};

std::vector<std::string> list_streams(const std::string &dir);

// Frame pictures coded with CAVLC only; anything else is refused with a reason
bool parse_stream(const std::string &file, std::vector<StreamSlice> &slices, std::string &why);

// Reference decode with the neighbour derivation of clause 6.4 for frame
// macroblocks; the contexts served are kept by address
SliceOut decode_stream_slice(const StreamSlice &s, std::map<int, NbCtx> &served);

// Levels and quantizer parameters of every macroblock with a residual slot,
// one line each, as tb_itq reads them
void write_levels(std::ofstream &out, const StreamSlice &s, const SliceOut &decoded);

}  // namespace cavlc
