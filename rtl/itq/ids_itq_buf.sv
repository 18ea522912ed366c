// ============================================================================
// ids_itq_buf.sv : residual buffer slots, coded masks and chunk RAM
// ============================================================================

module ids_itq_buf
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write side
    input  logic                      wr_valid,
    output logic                      wr_ready,
    input  logic        [CHUNK_W-1:0] wr_chunk,
    input  chunk_t                    wr_data,
    input  logic                      commit,
    input  chunk_mask_t               commit_mask,
    input  logic                      commit_pcm,
    input  logic                      discard,

    // Committed slots, oldest first
    output logic              slot_valid,
    output logic        [1:0] slot_id,
    output chunk_mask_t       slot_mask,
    output logic              slot_pcm,
    input  logic              slot_pop,
    input  logic              slot_release,

    // Chunk reads, data one cycle later
    input  logic                 rd_en,
    input  logic   [        1:0] rd_slot,
    input  logic   [CHUNK_W-1:0] rd_chunk,
    output chunk_t               rd_data
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned DEPTH = SLOTS * NUM_CHUNKS;
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);

  logic                         open_q;
  logic        [           2:0] committed_q;
  logic                         reading_q;
  logic        [           1:0] wr_slot_q;
  logic        [           1:0] rd_slot_q;
  chunk_mask_t [     SLOTS-1:0] mask_q;
  logic        [     SLOTS-1:0] pcm_q;

  logic        [           2:0] used;
  logic                         wr_fire;
  logic                         close_slot;
  logic        [RAM_ADDR_W-1:0] wr_addr;
  logic        [RAM_ADDR_W-1:0] rd_addr;

  // ==========================================================================
  // Slot ring
  // ==========================================================================
  // Slots are used in ring order: committed slots sit just behind wr_slot_q,
  // the slot being read just behind those. A discarded slot is reused.
  assign used       = committed_q + 3'(reading_q) + 3'(open_q);
  assign wr_ready   = open_q || (used != 3'(SLOTS));
  assign wr_fire    = wr_valid && wr_ready;
  assign close_slot = commit && wr_ready;

  assign slot_valid = (committed_q != '0);
  assign slot_id    = rd_slot_q;
  assign slot_mask  = mask_q[rd_slot_q];
  assign slot_pcm   = pcm_q[rd_slot_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_slot_q   <= '0;
      rd_slot_q   <= '0;
      open_q      <= 1'b0;
      committed_q <= '0;
      reading_q   <= 1'b0;
    end else begin
      if (close_slot) begin
        wr_slot_q <= wr_slot_q + 2'd1;
        open_q    <= 1'b0;
      end else if (discard) begin
        open_q <= 1'b0;
      end else if (wr_fire) begin
        open_q <= 1'b1;
      end

      if (slot_pop) rd_slot_q <= rd_slot_q + 2'd1;
      committed_q <= committed_q + 3'(close_slot) - 3'(slot_pop);

      if (slot_pop) reading_q <= 1'b1;
      else if (slot_release) reading_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
      pcm_q  <= '0;
    end else if (close_slot) begin
      mask_q[wr_slot_q] <= commit_mask;
      pcm_q[wr_slot_q]  <= commit_pcm;
    end
  end

  // ==========================================================================
  // Chunk RAM
  // ==========================================================================
  function automatic logic [RAM_ADDR_W-1:0] chunk_addr(input logic [1:0] slot,
                                                       input logic [CHUNK_W-1:0] chunk);
    return RAM_ADDR_W'({slot, 4'd0}) + RAM_ADDR_W'({slot, 3'd0}) + RAM_ADDR_W'({slot, 1'b0}) +
        RAM_ADDR_W'(slot) + RAM_ADDR_W'(chunk);
  endfunction

  assign wr_addr = chunk_addr(wr_slot_q, wr_chunk);
  assign rd_addr = chunk_addr(rd_slot, rd_chunk);

  ids_ram_1r1w #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_fire),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
