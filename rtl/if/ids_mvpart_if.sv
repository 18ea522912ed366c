// ============================================================================
// ids_mvpart_if.sv : partition motion from ids_mbp
// ============================================================================

interface ids_mvpart_if;
  import ids_pkg::*;

  logic valid;
  logic ready;
  mv_part_t part;

  modport src(output valid, input ready, output part);

  modport dst(input valid, output ready, input part);
endinterface
