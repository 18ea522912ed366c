// ============================================================================
// ids_cabac_init.sv : context initialization, eight contexts a cycle
// ============================================================================

module ids_cabac_init
  import ids_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       start,
    input logic [1:0] model,  // 0 for I slices, else cabac_init_idc + 1
    input logic [5:0] qp,     // SliceQPY

    output logic             wr_valid,
    output logic       [5:0] wr_row,
    output ctx_state_t [7:0] wr_state,
    output logic             done
);

  localparam int unsigned ROWS = (NUM_CTX + 7) / 8;

  // ==========================================================================
  // Row sequence and table read
  // ==========================================================================
  logic             busy_q;
  logic [5:0]       row_q;
  logic [1:0]       model_q;
  logic [5:0]       qp_q;
  logic [7:0][15:0] mn;
  logic [7:0][15:0] mn_q;
  logic             read_q;
  logic [5:0]       read_row_q;
  logic             last_q;

  ids_cabac_init_rom u_rom (
      .model(model_q),
      .row  (row_q),
      .mn   (mn)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      row_q      <= '0;
      model_q    <= '0;
      qp_q       <= '0;
      read_q     <= 1'b0;
      read_row_q <= '0;
      last_q     <= 1'b0;
    end else begin
      read_q <= busy_q;
      last_q <= busy_q && (row_q == 6'(ROWS - 1));
      if (start) begin
        busy_q  <= 1'b1;
        row_q   <= '0;
        model_q <= model;
        qp_q    <= (qp > 6'd51) ? 6'd51 : qp;
      end else if (busy_q) begin
        read_row_q <= row_q;
        if (row_q == 6'(ROWS - 1)) busy_q <= 1'b0;
        else row_q <= row_q + 6'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q) mn_q <= mn;
  end

  // ==========================================================================
  // preCtxState = Clip3(1, 126, ((m * SliceQPY) >> 4) + n), clause 9.3.1.1
  // ==========================================================================
  function automatic ctx_state_t init_state(input logic [15:0] word, input logic [5:0] slice_qp);
    logic signed [ 7:0] m;
    logic signed [ 7:0] n;
    logic signed [14:0] product;
    logic signed [10:0] pre;
    logic        [ 6:0] clipped;
    m       = word[15:8];
    n       = word[7:0];
    product = 15'(m) * $signed({1'b0, slice_qp});
    pre     = 11'(product >>> 4) + 11'(n);
    if (pre < 11'sd1) clipped = 7'd1;
    else if (pre > 11'sd126) clipped = 7'd126;
    else clipped = 7'(pre);
    return (clipped <= 7'd63) ? {1'b0, 6'(7'd63 - clipped)} : {1'b1, 6'(clipped - 7'd64)};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      done     <= 1'b0;
    end else begin
      wr_valid <= read_q;
      done     <= last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      wr_row <= read_row_q;
      for (int k = 0; k < 8; k++) wr_state[k] <= init_state(mn_q[k], qp_q);
    end
  end

endmodule
