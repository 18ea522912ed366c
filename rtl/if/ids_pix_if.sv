// ============================================================================
// ids_pix_if.sv : filtered row segments from ids_dbf to write-back
// ============================================================================

interface ids_pix_if;
  import ids_pkg::*;

  logic                     valid;
  logic                     ready;
  plane_e                   plane;
  logic   [MB_X_W-1:0]      mb_x;
  logic   [      11:0]      y;  // picture row within the plane
  logic   [      15:0][7:0] data;
  logic                     last;  // last segment of the picture

  modport src(
      output valid,
      input ready,
      output plane,
      output mb_x,
      output y,
      output data,
      output last
  );

  modport dst(input valid, output ready, input plane, input mb_x, input y, input data, input last);
endinterface
