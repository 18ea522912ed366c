// ============================================================================
// ids_dbfinfo_if.sv : deblocking parameters from ids_mbp to ids_dbf
// ============================================================================

interface ids_dbfinfo_if;
  import ids_pkg::*;

  logic valid;
  logic ready;
  dbf_info_t info;

  modport src(output valid, input ready, output info);

  modport dst(input valid, output ready, input info);
endinterface
