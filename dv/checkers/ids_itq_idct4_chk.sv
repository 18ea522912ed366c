// ============================================================================
// ids_itq_idct4_chk.sv : 4x4 transform intermediate values are flagged
// ============================================================================

module ids_itq_idct4_chk (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic [15:0][15:0] in_coef,
    input logic              mid_valid,
    input logic [15:0][15:0] mid,
    input logic              range_err
);

  function automatic bit outside(input longint value);
    return (value > 32767) || (value < -32768);
  endfunction

  function automatic longint sat(input longint value);
    return (value > 32767) ? 32767 : (value < -32768) ? -32768 : value;
  endfunction

  // One pass of four 1-D transforms; vertical reads columns
  function automatic bit pass_over(input logic [15:0][15:0] x, input bit vertical);
    longint v[4];
    longint e[4];
    bit over;
    over = 0;
    for (int n = 0; n < 4; n++) begin
      for (int k = 0; k < 4; k++) v[k] = longint'($signed(vertical ? x[4*k+n] : x[4*n+k]));
      e[0] = v[0] + v[2];
      e[1] = v[0] - v[2];
      e[2] = (v[1] >>> 1) - v[3];
      e[3] = v[1] + (v[3] >>> 1);
      for (int k = 0; k < 4; k++) begin
        if (outside(e[k])) over = 1;
        e[k] = sat(e[k]);
      end
      if (outside(
              e[0] + e[3]
          ) || outside(
              e[1] + e[2]
          ) || outside(
              e[1] - e[2]
          ) || outside(
              e[0] - e[3]
          ))
        over = 1;
    end
    return over;
  endfunction

  a_rows_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && pass_over(
      in_coef, 0
  ) |-> ##2 range_err);

  a_columns_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) mid_valid && pass_over(
      mid, 1
  ) |=> range_err);

endmodule

bind ids_itq_idct4 ids_itq_idct4_chk u_ids_itq_idct4_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_coef  (in_coef),
    .mid_valid(mid_valid_q),
    .mid      (mid_q),
    .range_err(range_err)
);
