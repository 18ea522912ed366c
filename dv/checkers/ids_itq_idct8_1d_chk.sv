// ============================================================================
// ids_itq_idct8_1d_chk.sv : 8-point transform intermediates are flagged
// ============================================================================

module ids_itq_idct8_1d_chk (
    input logic             clk,
    input logic [7:0][15:0] in_x,
    input logic             bypass,
    input logic             first_over,
    input logic [7:0][15:0] mid,
    input logic             mid_bypass,
    input logic             second_over
);

  function automatic bit outside(input longint value);
    return (value > 32767) || (value < -32768);
  endfunction

  function automatic longint sat(input longint value);
    return (value > 32767) ? 32767 : (value < -32768) ? -32768 : value;
  endfunction

  // e (or h) of the standard from d (or g)
  function automatic bit first_range(input logic [7:0][15:0] x);
    longint d[8];
    longint e[8];
    bit over;
    over = 0;
    for (int k = 0; k < 8; k++) d[k] = longint'($signed(x[k]));
    e[0] = d[0] + d[4];
    e[1] = -d[3] + d[5] - d[7] - (d[7] >>> 1);
    e[2] = d[0] - d[4];
    e[3] = d[1] + d[7] - d[3] - (d[3] >>> 1);
    e[4] = (d[2] >>> 1) - d[6];
    e[5] = -d[1] + d[7] + d[5] + (d[5] >>> 1);
    e[6] = d[2] + (d[6] >>> 1);
    e[7] = d[3] + d[5] + d[1] + (d[1] >>> 1);
    for (int k = 0; k < 8; k++) if (outside(e[k])) over = 1;
    return over;
  endfunction

  // f and g (or k and m) of the standard from e (or h)
  function automatic bit second_range(input logic [7:0][15:0] x);
    longint e[8];
    longint f[8];
    longint g[8];
    bit over;
    over = 0;
    for (int k = 0; k < 8; k++) e[k] = longint'($signed(x[k]));
    f[0] = e[0] + e[6];
    f[1] = e[1] + (e[7] >>> 2);
    f[2] = e[2] + e[4];
    f[3] = e[3] + (e[5] >>> 2);
    f[4] = e[2] - e[4];
    f[5] = (e[3] >>> 2) - e[5];
    f[6] = e[0] - e[6];
    f[7] = e[7] - (e[1] >>> 2);
    for (int k = 0; k < 8; k++) begin
      if (outside(f[k])) over = 1;
      f[k] = sat(f[k]);
    end
    g[0] = f[0] + f[7];
    g[1] = f[2] + f[5];
    g[2] = f[4] + f[3];
    g[3] = f[6] + f[1];
    g[4] = f[6] - f[1];
    g[5] = f[4] - f[3];
    g[6] = f[2] - f[5];
    g[7] = f[0] - f[7];
    for (int k = 0; k < 8; k++) if (outside(g[k])) over = 1;
    return over;
  endfunction

  a_first_flagged :
  assert property (@(posedge clk) !bypass && first_range(in_x) |-> first_over);

  a_second_flagged :
  assert property (@(posedge clk) !mid_bypass && second_range(mid) |-> second_over);

endmodule

bind ids_itq_idct8_1d ids_itq_idct8_1d_chk u_ids_itq_idct8_1d_chk (
    .clk        (clk),
    .in_x       (in_x),
    .bypass     (bypass),
    .first_over (first_over),
    .mid        (mid_q),
    .mid_bypass (bypass_q),
    .second_over(second_over)
);
