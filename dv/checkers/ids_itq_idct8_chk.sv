// ============================================================================
// ids_itq_idct8_chk.sv : 8x8 transform intermediate values are flagged
// ============================================================================

module ids_itq_idct8_chk #(
    parameter int unsigned UNITS = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        row_active,
    input logic                        row_pcm,
    input logic [UNITS-1:0][7:0][15:0] row_in,
    input logic                        r1_valid,
    input logic                        row2_over,
    input logic                        col_active,
    input logic                        col_pcm,
    input logic [UNITS-1:0][7:0][15:0] col_in,
    input logic                        c1_valid,
    input logic                        col2_over,
    input logic                        range_err
);

  function automatic bit outside(input longint value);
    return (value > 32767) || (value < -32768);
  endfunction

  // e (or h) of the standard from d (or g)
  function automatic bit first_over(input logic [UNITS-1:0][7:0][15:0] x);
    longint d[8];
    longint e[8];
    bit over;
    over = 0;
    for (int u = 0; u < UNITS; u++) begin
      for (int k = 0; k < 8; k++) d[k] = longint'($signed(x[u][k]));
      e[0] = d[0] + d[4];
      e[1] = -d[3] + d[5] - d[7] - (d[7] >>> 1);
      e[2] = d[0] - d[4];
      e[3] = d[1] + d[7] - d[3] - (d[3] >>> 1);
      e[4] = (d[2] >>> 1) - d[6];
      e[5] = -d[1] + d[7] + d[5] + (d[5] >>> 1);
      e[6] = d[2] + (d[6] >>> 1);
      e[7] = d[3] + d[5] + d[1] + (d[1] >>> 1);
      for (int k = 0; k < 8; k++) if (outside(e[k])) over = 1;
    end
    return over;
  endfunction

  a_row_first :
  assert property (@(posedge clk) disable iff (!rst_n) row_active && !row_pcm && first_over(
      row_in
  ) |=> range_err);

  // The second steps are checked in each transform's own checker
  a_row_second :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid && row2_over |=> range_err);

  a_col_first :
  assert property (@(posedge clk) disable iff (!rst_n) col_active && !col_pcm && first_over(
      col_in
  ) |=> range_err);

  a_col_second :
  assert property (@(posedge clk) disable iff (!rst_n) c1_valid && col2_over |=> range_err);

endmodule

bind ids_itq_idct8 ids_itq_idct8_chk #(
    .UNITS(UNITS)
) u_ids_itq_idct8_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .row_active(row_active_q),
    .row_pcm   (row_pcm_q),
    .row_in    (row_in),
    .r1_valid  (r1_valid_q),
    .row2_over (row2_over),
    .col_active(col_active_q),
    .col_pcm   (col_pcm_q),
    .col_in    (col_in),
    .c1_valid  (c1_valid_q),
    .col2_over (col2_over),
    .range_err (range_err)
);
