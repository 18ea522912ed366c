// ============================================================================
// ids_cavlc.h : CAVLC residual block parser
// ============================================================================
#pragma once
#include "ids_bits.h"

namespace ids {

// Parses residual_block_cavlc (clause 7.3.5.3.2 and 9.2). nc is -1 for
// chroma DC. Levels land in levels[start_idx..end_idx]; returns false on an
// invalid code. total_coeff receives TotalCoeff(coeff_token).
bool cavlc_residual_block(BitReader &reader, int nc, int start_idx, int end_idx, int max_num_coeff,
                          int *levels, int *total_coeff);

}  // namespace ids
