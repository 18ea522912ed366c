// ============================================================================
// ids_bsr_window.sv : RBSP bit window with stop-bit distance
// ============================================================================

module ids_bsr_window
  import ids_pkg::*;
  import ids_bsr_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         start,
    input  logic         item_valid,
    output logic         item_ready,
    input  item_t        item,
    output logic         nal_valid,
    output logic  [ 7:0] nal_header,
    output logic         stream_end,
    input  logic         take,
    input  logic         skip,
    input  logic         advance,
    input  logic  [ 5:0] advance_len,
    output logic  [63:0] window,
    output logic         window_valid,
    output logic  [ 6:0] avail,
    output logic  [ 2:0] byte_phase
);

  localparam int unsigned BUF_W = 128;
  localparam int unsigned FILL_W = 8;
  localparam int unsigned DIST_W = 9;

  typedef enum logic [1:0] {
    W_IDLE,
    W_LOAD,
    W_DRAIN
  } state_e;

  state_e              state_q;
  logic   [ BUF_W-1:0] buffer_q;
  logic   [FILL_W-1:0] fill_q;
  logic                end_known_q;
  logic   [DIST_W-1:0] dist_q;
  logic   [       2:0] phase_q;

  logic                head_byte;
  logic                load;
  logic                close;
  logic   [ BUF_W-1:0] inserted;
  logic   [ BUF_W-1:0] merged;
  logic   [FILL_W-1:0] shift;
  logic   [  FILL_W:0] fill_after;
  logic   [DIST_W-1:0] stop_offset;
  logic   [  DIST_W:0] dist_after;
  logic   [       2:0] trailing;

  assign head_byte = item_valid && (item.kind == ITEM_BYTE);
  assign nal_valid = (state_q == W_IDLE) && item_valid && (item.kind == ITEM_HDR);
  assign nal_header = item.data;
  assign stream_end = (state_q == W_IDLE) && item_valid && (item.kind == ITEM_EOS);

  // ==========================================================================
  // Loading
  // ==========================================================================
  assign load = (state_q == W_LOAD) && head_byte && !end_known_q && (fill_q <= FILL_W'(BUF_W - 8));
  assign close = (state_q == W_LOAD) && item_valid && (item.kind != ITEM_BYTE) && !end_known_q;

  always_comb begin
    item_ready = 1'b0;
    case (state_q)
      W_IDLE:  item_ready = nal_valid && (take || skip);
      W_LOAD:  item_ready = load;
      W_DRAIN: item_ready = head_byte;
      default: item_ready = 1'b0;
    endcase
  end

  always_comb begin
    trailing = 3'd0;
    for (int b = 7; b >= 0; b--) begin
      if (item.data[b]) trailing = 3'(b);
    end
  end

  assign inserted    = load ? ({item.data, {(BUF_W - 8) {1'b0}}} >> fill_q) : '0;
  assign merged      = buffer_q | inserted;
  assign shift       = advance ? FILL_W'(advance_len) : '0;
  assign fill_after  = {1'b0, fill_q} + (load ? (FILL_W + 1)'(8) : '0) - (FILL_W + 1)'(shift);
  assign stop_offset = DIST_W'(fill_q) + DIST_W'(3'd7 - trailing);

  always_comb begin
    if (load && item.last) dist_after = {1'b0, stop_offset} - (DIST_W + 1)'(shift);
    else if (close) dist_after = {1'b0, DIST_W'(fill_q)} - (DIST_W + 1)'(shift);
    else dist_after = {1'b0, dist_q} - (DIST_W + 1)'(shift);
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      state_q     <= W_IDLE;
      buffer_q    <= '0;
      fill_q      <= '0;
      end_known_q <= 1'b0;
      dist_q      <= '0;
      phase_q     <= '0;
    end else begin
      case (state_q)
        W_IDLE: begin
          if (nal_valid && take) state_q <= W_LOAD;
          else if (nal_valid && skip) state_q <= W_DRAIN;
          buffer_q    <= '0;
          fill_q      <= '0;
          end_known_q <= 1'b0;
          dist_q      <= '0;
          phase_q     <= '0;
        end

        W_LOAD: begin
          if (skip) begin
            state_q <= W_DRAIN;
          end else begin
            buffer_q <= merged << shift;
            fill_q   <= fill_after[FILL_W] ? '0 : fill_after[FILL_W-1:0];
            dist_q   <= dist_after[DIST_W] ? '0 : dist_after[DIST_W-1:0];
            phase_q  <= phase_q + shift[2:0];
            if ((load && item.last) || close) end_known_q <= 1'b1;
          end
        end

        W_DRAIN: begin
          if (item_valid && (item.kind != ITEM_BYTE)) state_q <= W_IDLE;
        end

        default: state_q <= W_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign window       = buffer_q[BUF_W-1-:64];
  assign window_valid = (state_q == W_LOAD) && (fill_q[FILL_W-1:6] != '0 || end_known_q);
  assign avail        = !end_known_q ? 7'd64 : (dist_q >= DIST_W'(64)) ? 7'd64 : 7'(dist_q);
  assign byte_phase   = phase_q;

endmodule
