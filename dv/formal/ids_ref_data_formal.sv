// ============================================================================
// ids_ref_data_formal.sv : ids_ref_data line release proof harness
// ============================================================================

module ids_ref_data_formal
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b1,
    parameter  bit          ORDER   = 1'b0,
    localparam int unsigned SETS    = sets_per_bank(SMALL),
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned LOC_W   = SET_W + WAY_W,
    localparam int unsigned RAM_A_W = 1 + LOC_W,
    localparam int unsigned ENTRY_W = 3 + $bits(xplace_t) + 2 * (2 + 2 * LOC_W)
) (
    input logic clk,
    input logic reset_request,

    input logic               queue_push,
    input logic [ENTRY_W-1:0] queue_entry,
    input logic [        3:0] query_present,
    input logic               pick,

    input logic                  fill_valid,
    input logic [           1:0] fill_row_bank,
    input logic [           1:0] fill_word,
    input logic [   RAM_A_W-1:0] fill_addr,
    input logic [AXI_DATA_W-1:0] fill_data,

    input logic pix_ready
);

  // Beat entry as the tag stage writes it
  typedef struct packed {
    logic             two;
    logic             use1;
    logic             last;
    xplace_t          x;
    logic [1:0]       rb0;
    logic [LOC_W-1:0] loc_a0;
    logic [LOC_W-1:0] loc_b0;
    logic [1:0]       rb1;
    logic [LOC_W-1:0] loc_a1;
    logic [LOC_W-1:0] loc_b1;
  } entry_t;

  // ==========================================================================
  // Reset in the first cycle and at any later time
  // ==========================================================================
  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // ==========================================================================
  // Device under proof
  // ==========================================================================
  logic                    queue_ready;
  logic [3:0][TBANK_W-1:0] query_tbank;
  logic [3:0][  LOC_W-1:0] query_loc;
  logic [3:0]              unlock;
  logic [3:0][TBANK_W-1:0] unlock_tbank;
  logic [3:0][  LOC_W-1:0] unlock_loc;
  logic                    idle;

  ids_refpix_if pix ();

  assign pix.ready = pix_ready;

  ids_ref_data #(
      .SMALL(SMALL),
      .LOC_W(LOC_W)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .queue_push   (queue_push),
      .queue_ready  (queue_ready),
      .queue_entry  (queue_entry),
      .query_tbank  (query_tbank),
      .query_loc    (query_loc),
      .query_present(query_present),
      .unlock       (unlock),
      .unlock_tbank (unlock_tbank),
      .unlock_loc   (unlock_loc),
      .fill_valid   (fill_valid),
      .fill_row_bank(fill_row_bank),
      .fill_word    (fill_word),
      .fill_addr    (fill_addr),
      .fill_data    (fill_data),
      .pix          (pix),
      .idle         (idle)
  );

  // ==========================================================================
  // Entries pushed and not yet released
  // ==========================================================================
  logic       push;
  logic       release_any;
  logic [7:0] held;

  assign push        = queue_push && queue_ready;
  assign release_any = unlock != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + 8'(push) - 8'(release_any);
  end

  // ==========================================================================
  // One watched entry, followed to its release
  // ==========================================================================
  // The watched value is a register that is never written, so the solver
  // picks it once.
  entry_t                    watch;
  logic                      tracking;
  logic                      released;
  logic   [7:0]              ahead;
  logic   [3:0]              watch_need;
  logic   [3:0][TBANK_W-1:0] watch_tbank;
  logic   [3:0][  LOC_W-1:0] watch_loc;
  logic                      watch_turn;

  always_ff @(posedge clk) watch <= watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      released <= 1'b0;
    end else if (!tracking && !released && pick && push && queue_entry == ENTRY_W'(watch)) begin
      tracking <= 1'b1;
      ahead    <= held - 8'(release_any);
    end else if (tracking && release_any) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
        released <= 1'b1;
      end
      ahead <= ahead - 8'd1;
    end
  end

  assign watch_need     = {watch.use1 && watch.x.need_b, watch.use1, watch.x.need_b, 1'b1};
  assign watch_tbank[0] = {watch.rb0, watch.x.band[0]};
  assign watch_tbank[1] = {watch.rb0, !watch.x.band[0]};
  assign watch_tbank[2] = {watch.rb1, watch.x.band[0]};
  assign watch_tbank[3] = {watch.rb1, !watch.x.band[0]};
  assign watch_loc      = {watch.loc_b1, watch.loc_a1, watch.loc_b0, watch.loc_a0};
  assign watch_turn     = tracking && release_any && ahead == '0;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The tag stage pushes only while the queue has room.
  always_comb begin
    if (rst_n) begin
      e_push_room : assume (!queue_push || queue_ready);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic release_match;

  always_comb begin
    release_match = unlock == watch_need;
    for (int l = 0; l < 4; l++) begin
      if (watch_need[l] && (unlock_tbank[l] != watch_tbank[l] || unlock_loc[l] != watch_loc[l])) begin
        release_match = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (ORDER) begin
        p_release_lines : assert (!watch_turn || release_match);
        p_watch_held : assert (!tracking || ahead < held);
      end else begin
        p_release_pushed : assert (!release_any || held != '0);
        p_held_bound : assert (held <= 8'(queue_depth(SMALL) + 2));
        p_idle_free : assert (!idle || held == '0);
      end
    end
  end

endmodule
