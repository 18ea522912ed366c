// ============================================================================
// ids_mbinfo_if.sv : macroblock records to ids_itq and ids_ipr
// ============================================================================

interface ids_mbinfo_if;
  import ids_pkg::*;

  logic valid;
  logic ready;
  mb_info_t info;

  modport src(output valid, input ready, output info);

  modport dst(input valid, output ready, input info);
endinterface
