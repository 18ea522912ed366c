// ============================================================================
// ids_cabac_coef.sv : level buffers and residual chunk writes
// ============================================================================

// Two block buffers alternate, so one block's chunks are written while the
// next block is parsed. Each buffer keeps a written flag per position instead
// of being cleared, and unwritten positions read as zero.
module ids_cabac_coef
  import ids_pkg::*;
  import ids_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Levels of the residual sequencer
    input  logic                         lvl_buf,
    input  logic                         lvl_we,
    input  logic        [           5:0] lvl_pos,
    input  logic signed [   LEVEL_W-1:0] lvl_value,
    input  logic                         blk_done,
    input  logic        [BLK_SLOT_W-1:0] blk_slot,
    input  logic                         blk_8x8,
    output logic        [           1:0] buf_free,

    // I_PCM chunks
    input  logic                 pcm_valid,
    output logic                 pcm_ready,
    input  logic   [CHUNK_W-1:0] pcm_chunk,
    input  chunk_t               pcm_data,

    // Slot control
    input  logic commit,
    input  logic commit_pcm,
    input  logic discard,
    output logic idle,
    output logic written,

    ids_coef_if.ent coef
);

  // ==========================================================================
  // Block buffers
  // ==========================================================================
  logic        [        1:0][          63:0][LEVEL_W-1:0] level_q;
  logic        [        1:0][          63:0]              set_q;
  logic        [        1:0]                              full_q;
  logic        [        1:0][BLK_SLOT_W-1:0]              slot_q;
  logic        [        1:0]                              is8x8_q;
  logic                                                   rd_sel_q;
  logic        [        1:0]                              part_q;
  chunk_mask_t                                            mask_q;
  logic                                                   written_q;

  logic                                                   blk_valid;
  logic                                                   take;
  logic        [CHUNK_W-1:0]                              blk_chunk;
  chunk_t                                                 blk_data;

  assign blk_valid = full_q[rd_sel_q];
  assign buf_free  = ~full_q;

  // An 8x8 block writes chunk 4q+k with its scan positions 4i+k
  always_comb begin
    logic [5:0] p;
    blk_chunk = is8x8_q[rd_sel_q] ? CHUNK_W'(slot_q[rd_sel_q] + 5'(part_q)) : slot_q[rd_sel_q];
    for (int i = 0; i < 16; i++) begin
      p = is8x8_q[rd_sel_q] ? 6'(4 * i + int'(part_q)) : 6'(i);
      blk_data[i] = set_q[rd_sel_q][p] ? level_q[rd_sel_q][p] : '0;
    end
  end

  // ==========================================================================
  // Chunk writes
  // ==========================================================================
  assign coef.wr_valid = blk_valid || pcm_valid;
  assign coef.wr_chunk = blk_valid ? blk_chunk : pcm_chunk;
  assign coef.wr_data  = blk_valid ? blk_data : pcm_data;
  assign pcm_ready     = coef.wr_ready && !blk_valid;
  assign take          = coef.wr_valid && coef.wr_ready;

  always_ff @(posedge clk) begin
    if (lvl_we) level_q[lvl_buf][lvl_pos] <= lvl_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      set_q    <= '0;
      full_q   <= '0;
      slot_q   <= '0;
      is8x8_q  <= '0;
      rd_sel_q <= 1'b0;
      part_q   <= '0;
    end else begin
      if (lvl_we) set_q[lvl_buf][lvl_pos] <= 1'b1;
      if (blk_done) begin
        full_q[lvl_buf]  <= 1'b1;
        slot_q[lvl_buf]  <= blk_slot;
        is8x8_q[lvl_buf] <= blk_8x8;
      end
      if (take && blk_valid) begin
        if (is8x8_q[rd_sel_q] && (part_q != 2'd3)) begin
          part_q <= part_q + 2'd1;
        end else begin
          part_q           <= '0;
          full_q[rd_sel_q] <= 1'b0;
          set_q[rd_sel_q]  <= '0;
          rd_sel_q         <= !rd_sel_q;
        end
      end
    end
  end

  // ==========================================================================
  // Commit and discard
  // ==========================================================================
  assign coef.commit      = commit;
  assign coef.commit_mask = mask_q;
  assign coef.commit_pcm  = commit_pcm;
  assign coef.discard     = discard && written_q;

  always_ff @(posedge clk) begin
    if (!rst_n || commit || discard) begin
      mask_q    <= '0;
      written_q <= 1'b0;
    end else if (take) begin
      mask_q[coef.wr_chunk] <= 1'b1;
      written_q             <= 1'b1;
    end
  end

  assign idle    = !full_q[0] && !full_q[1] && !pcm_valid;
  assign written = written_q;

endmodule
