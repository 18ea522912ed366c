// ============================================================================
// ids_resid_if.sv : residual 4x4 blocks from ids_itq to ids_ipr
// ============================================================================

// The macroblock address and block number are read by the joining-point
// checkers, which the lint run does not include.
/* verilator lint_off UNUSEDSIGNAL */
interface ids_resid_if;
  import ids_pkg::*;

  logic                     valid;
  logic                     ready;
  logic     [MB_ADDR_W-1:0] mb_addr;
  logic     [    BLK_W-1:0] blk;
  logic                     coded;  // any non-zero value
  logic                     pcm;  // res holds I_PCM samples
  blk_res_t                 res;  // raster order

  modport src(
      output valid,
      input ready,
      output mb_addr,
      output blk,
      output coded,
      output pcm,
      output res
  );

  modport dst(
      input valid,
      output ready,
      input mb_addr,
      input blk,
      input coded,
      input pcm,
      input res
  );
endinterface
/* verilator lint_on UNUSEDSIGNAL */
