// ============================================================================
// ids_mbsyn_if.sv : macroblock syntax records to ids_mbp
// ============================================================================

// A macroblock record is sent only after the whole macroblock decoded without
// error. A slice closed by an error ends with SYN_SLICE_END carrying the flags
// and the address of the last committed macroblock.
interface ids_mbsyn_if;
  import ids_pkg::*;

  logic                     valid;
  logic                     ready;
  syn_kind_e                kind;
  mb_syntax_t               mb;
  slice_hdr_t               hdr;  // SYN_SLICE_START
  err_vec_t                 err;  // SYN_SLICE_END
  logic       [MB_ADDR_W:0] next_mb;  // SYN_SLICE_END: first address not decoded

  modport src(
      output valid,
      input ready,
      output kind,
      output mb,
      output hdr,
      output err,
      output next_mb
  );

  modport dst(input valid, output ready, input kind, input mb, input hdr, input err, input next_mb);
endinterface
