// ============================================================================
// ids_sg_cavlc.h : CAVLC residual block writer
// ============================================================================
#pragma once
#include <string>

#include "ids_sg_bits.h"

namespace ids_sg {

// Writes residual_block_cavlc for levels[0..max_coeff-1] in scan order and
// returns TotalCoeff. nc is -1 for the 4:2:0 chroma DC block.
int write_residual_cavlc(BitWriter &w, const int *levels, int max_coeff, int nc);

// Checks that every code table is prefix-free; returns the first fault
bool cavlc_tables_ok(std::string &fault);

}  // namespace ids_sg
