// ============================================================================
// ids_pred_if.sv : inter prediction 4x4 blocks from ids_mci to ids_ipr
// ============================================================================

// The macroblock address and block number are read by the joining-point
// checkers, which the lint run does not include.
/* verilator lint_off UNUSEDSIGNAL */
interface ids_pred_if;
  import ids_pkg::*;

  logic                     valid;
  logic                     ready;
  logic     [MB_ADDR_W-1:0] mb_addr;
  logic     [    BLK_W-1:0] blk;
  blk_pix_t                 pix;  // raster order

  modport src(output valid, input ready, output mb_addr, output blk, output pix);

  modport dst(input valid, output ready, input mb_addr, input blk, input pix);
endinterface
/* verilator lint_on UNUSEDSIGNAL */
