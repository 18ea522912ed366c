// ============================================================================
// ids_mci_rows.sv : window row history with horizontal half-sample sums
// ============================================================================

module ids_mci_rows
  import ids_pkg::*;
  import ids_mci_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               shift,
    input  logic                                               shift_two,
    input  ref_row_t [         1:0]                            rows_in,
    output ref_row_t [WIN_ROWS-1:0]                            rows,
    output logic     [WIN_ROWS-1:0][HALF_COLS-1:0][TAP1_W-1:0] half
);

  // ==========================================================================
  // Horizontal six-tap sums b1 of the incoming rows
  // ==========================================================================
  // Sixteen cells cover one wide row, or columns 0 to 7 of two narrow rows.
  function automatic tap1_t six_tap(input logic [7:0] e, input logic [7:0] f, input logic [7:0] g,
                                    input logic [7:0] h, input logic [7:0] i, input logic [7:0] j);
    logic signed [TAP1_W:0] outer;
    logic signed [TAP1_W:0] inner;
    logic signed [TAP1_W:0] centre;
    outer  = (TAP1_W + 1)'(e) + (TAP1_W + 1)'(j);
    inner  = (TAP1_W + 1)'(f) + (TAP1_W + 1)'(i);
    centre = (TAP1_W + 1)'(g) + (TAP1_W + 1)'(h);
    return TAP1_W'(outer - (inner <<< 2) - inner + (centre <<< 4) + (centre <<< 2));
  endfunction

  logic [1:0][HALF_COLS-1:0][TAP1_W-1:0] half_in;

  always_comb begin
    half_in = '0;
    for (int c = 0; c < HALF_COLS; c++) begin
      ref_row_t src;
      int       col;
      src = (shift_two && c >= HALF_COLS / 2) ? rows_in[1] : rows_in[0];
      col = shift_two ? c % (HALF_COLS / 2) : c;
      half_in[0][c] = six_tap(src[col], src[col+1], src[col+2], src[col+3], src[col+4], src[col+5]);
    end
    if (shift_two) begin
      for (int c = 0; c < HALF_COLS / 2; c++) begin
        half_in[1][c] = half_in[0][c+HALF_COLS/2];
        half_in[0][c+HALF_COLS/2] = '0;
      end
    end
  end

  // ==========================================================================
  // History, row 0 newest
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (shift) begin
      if (shift_two) begin
        for (int r = WIN_ROWS - 1; r >= 2; r--) begin
          rows[r] <= rows[r-2];
          half[r] <= half[r-2];
        end
        rows[1] <= rows_in[0];
        rows[0] <= rows_in[1];
        half[1] <= half_in[0];
        half[0] <= half_in[1];
      end else begin
        for (int r = WIN_ROWS - 1; r >= 1; r--) begin
          rows[r] <= rows[r-1];
          half[r] <= half[r-1];
        end
        rows[0] <= rows_in[0];
        half[0] <= half_in[0];
      end
    end
  end

endmodule
