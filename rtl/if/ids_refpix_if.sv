// ============================================================================
// ids_refpix_if.sv : reference window rows from ids_ref to ids_mci
// ============================================================================

interface ids_refpix_if;
  import ids_pkg::*;

  logic           valid;
  logic           ready;
  ref_row_t [1:0] rows;  // row 0 first
  logic           two;  // rows[1] valid too
  logic           last;  // last row of the window

  modport src(output valid, input ready, output rows, output two, output last);

  modport dst(input valid, output ready, input rows, input two, input last);
endinterface
