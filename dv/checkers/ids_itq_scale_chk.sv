// ============================================================================
// ids_itq_scale_chk.sv : DC transform and level ranges are flagged
// ============================================================================

module ids_itq_scale_chk
  import ids_itq_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    p1_valid,
    input job_t                    p1_job,
    input logic [15:0][COEF_W-1:0] p1_value,
    input logic                    p4_valid,
    input logic [15:0]             lane_over,
    input logic                    range_err
);

  localparam int unsigned DC_LATENCY = 3 + ids_pkg::itq_cycles_per_blk(SMALL);

  function automatic bit outside(input longint value);
    return (value > 32767) || (value < -32768);
  endfunction

  // Intra16x16 DC: f = H c H; chroma DC: f = A c A
  logic dc_over;

  always_comb begin
    longint c [4][4];
    longint t [4][4];
    longint f;
    dc_over = 1'b0;
    f = 0;
    for (int i = 0; i < 4; i++) for (int j = 0; j < 4; j++) t[i][j] = 0;
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) c[i][j] = longint'($signed(p1_value[4*i+j]));
    if (p1_job.kind == JOB_LUMA_DC) begin
      for (int i = 0; i < 4; i++) begin
        t[i][0] = c[i][0] + c[i][1] + c[i][2] + c[i][3];
        t[i][1] = c[i][0] + c[i][1] - c[i][2] - c[i][3];
        t[i][2] = c[i][0] - c[i][1] - c[i][2] + c[i][3];
        t[i][3] = c[i][0] - c[i][1] + c[i][2] - c[i][3];
      end
      for (int j = 0; j < 4; j++) begin
        if (outside(t[0][j] + t[1][j] + t[2][j] + t[3][j])) dc_over = 1'b1;
        if (outside(t[0][j] + t[1][j] - t[2][j] - t[3][j])) dc_over = 1'b1;
        if (outside(t[0][j] - t[1][j] - t[2][j] + t[3][j])) dc_over = 1'b1;
        if (outside(t[0][j] - t[1][j] + t[2][j] - t[3][j])) dc_over = 1'b1;
      end
    end
    if (p1_job.kind == JOB_CHROMA_DC) begin
      for (int k = 0; k < 4; k++) begin
        f = c[0][0] + ((k % 2 == 1) ? -c[0][1] : c[0][1]) + ((k >= 2) ? -c[0][2] : c[0][2]) +
            (((k == 1) || (k == 2)) ? -c[0][3] : c[0][3]);
        if (outside(f)) dc_over = 1'b1;
      end
    end
  end

  a_dc_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid && dc_over |-> ##DC_LATENCY range_err);

  // Each lane's own checker ties its flag to the level's range
  a_level_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid && (lane_over != '0) |=> range_err);

endmodule

bind ids_itq_scale ids_itq_scale_chk #(
    .SMALL(SMALL)
) u_ids_itq_scale_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .p1_valid (p1_valid_q),
    .p1_job   (p1_job_q),
    .p1_value (p1_value),
    .p4_valid (p4_valid_q),
    .lane_over(p5_lane_over),
    .range_err(range_err)
);
