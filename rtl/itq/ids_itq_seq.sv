// ============================================================================
// ids_itq_seq.sv : per-macroblock chunk read sequencer
// ============================================================================

module ids_itq_seq
  import ids_pkg::*;
  import ids_itq_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Macroblock records
    input  logic                 info_valid,
    output logic                 info_ready,
    input  logic                 info_resid,
    input  logic [MB_ADDR_W-1:0] info_mb_addr,
    input  logic                 info_i16,
    input  logic                 info_t8,
    input  logic                 info_field,
    input  logic                 info_intra,
    input  logic [          5:0] info_qp_y,
    input  logic [          5:0] info_qp_cb,
    input  logic [          5:0] info_qp_cr,

    // Committed slots
    input  logic              slot_valid,
    input  logic        [1:0] slot_id,
    input  chunk_mask_t       slot_mask,
    input  logic              slot_pcm,
    output logic              slot_pop,
    output logic              slot_release,

    // Output order records
    input  logic                 order_ready,
    output logic                 order_valid,
    output logic [MB_ADDR_W-1:0] order_mb_addr,
    output logic                 order_luma8,
    output logic                 order_chroma8,

    // Credits
    input  logic blk_credit,
    input  logic quad_credit,
    output logic blk_take,
    output logic quad_take,

    // Chunk reads and their jobs
    output logic               rd_en,
    output logic [        1:0] rd_slot,
    output logic [CHUNK_W-1:0] rd_chunk,
    output job_t               rd_job
);

  localparam int unsigned GAP = itq_cycles_per_blk(SMALL);
  localparam int unsigned GAP_W = 2;

  // Luma steps: Intra16x16 DC, then 16 blocks or 8x8 chunks, or 32 I_PCM
  // luma rows followed by 8 I_PCM chroma chunks. Chroma steps: two DC chunks
  // and eight AC chunks, issued whenever the luma step has to wait.
  typedef enum logic [2:0] {
    L_IDLE,
    L_DC,
    L_BLK,
    L_PCM,
    L_PCM_CHROMA,
    L_DONE
  } luma_e;

  typedef enum logic [1:0] {
    C_IDLE,
    C_DC,
    C_AC,
    C_DONE
  } chroma_e;

  luma_e                     luma_q;
  chroma_e                   chroma_q;
  logic        [        4:0] luma_idx_q;
  logic        [        2:0] chroma_idx_q;
  logic        [        1:0] slot_q;
  chunk_mask_t               mask_q;
  logic                      field_q;
  logic                      intra_q;
  logic                      i16_q;
  logic                      t8_q;
  logic        [        5:0] qp_y_q;
  logic        [        5:0] qp_cb_q;
  logic        [        5:0] qp_cr_q;
  logic        [  GAP_W-1:0] gap_q;

  logic                      idle;
  logic                      start;
  logic                      skip_info;

  job_t                      luma_job;
  logic        [CHUNK_W-1:0] luma_chunk;
  logic                      luma_blk;
  logic                      luma_quad;
  logic                      luma_ok;
  luma_e                     luma_next;

  job_t                      chroma_job;
  logic        [CHUNK_W-1:0] chroma_chunk;
  logic                      chroma_ok;
  chroma_e                   chroma_next;

  logic                      issue;
  logic                      issue_luma;
  logic                      issue_chroma;
  logic                      mb_last;

  // ==========================================================================
  // Macroblock start
  // ==========================================================================
  assign idle          = (luma_q == L_IDLE);
  assign skip_info     = idle && info_valid && !info_resid;
  assign start         = idle && info_valid && info_resid && slot_valid && order_ready;
  assign info_ready    = skip_info || start;
  assign slot_pop      = start;

  assign order_valid   = start;
  assign order_mb_addr = info_mb_addr;
  assign order_luma8   = slot_pcm || info_t8;
  assign order_chroma8 = slot_pcm;

  // ==========================================================================
  // Luma step
  // ==========================================================================
  always_comb begin
    luma_job       = '0;
    luma_job.field = field_q;
    luma_job.intra = intra_q;
    luma_job.i16   = i16_q;
    luma_job.qp    = qp_y_q;
    luma_chunk     = '0;
    luma_blk       = 1'b0;
    luma_quad      = 1'b0;
    luma_next      = luma_q;

    case (luma_q)
      L_DC: begin
        luma_job.kind = JOB_LUMA_DC;
        luma_chunk    = CHUNK_W'(CHUNK_LUMA_DC);
        luma_next     = L_BLK;
      end

      L_BLK: begin
        luma_chunk = CHUNK_W'(luma_idx_q[3:0]);
        if (t8_q) begin
          luma_job.kind = JOB_LUMA8;
          luma_job.blk  = {2'b00, luma_idx_q[3:2]};
          luma_job.row  = {1'b0, luma_idx_q[1:0]};
          luma_job.last = (luma_idx_q[1:0] == 2'd3);
          luma_quad     = (luma_idx_q[1:0] == 2'd0);
        end else begin
          luma_job.kind = JOB_LUMA4;
          luma_job.blk  = luma_idx_q[3:0];
          luma_blk      = 1'b1;
        end
        if (luma_idx_q[3:0] == 4'd15) luma_next = L_DONE;
      end

      L_PCM: begin
        luma_job.kind = JOB_PCM;
        luma_job.blk  = {2'b00, luma_idx_q[4:3]};
        luma_job.row  = luma_idx_q[2:0];
        luma_job.half = luma_idx_q[3];
        luma_job.last = (luma_idx_q[2:0] == 3'd7);
        luma_chunk    = CHUNK_W'({luma_idx_q[4], luma_idx_q[2:0]});
        luma_quad     = (luma_idx_q[2:0] == 3'd0);
        if (luma_idx_q == 5'd31) luma_next = L_PCM_CHROMA;
      end

      L_PCM_CHROMA: begin
        luma_job.kind = JOB_PCM;
        luma_job.blk  = 4'd4 + 4'(luma_idx_q[2]);
        luma_job.cr   = luma_idx_q[2];
        luma_job.row  = {1'b0, luma_idx_q[1:0]};
        luma_job.last = (luma_idx_q[1:0] == 2'd3);
        luma_chunk    = CHUNK_W'(CHUNK_CB_AC0) + CHUNK_W'(luma_idx_q[2:0]);
        luma_quad     = (luma_idx_q[1:0] == 2'd0);
        if (luma_idx_q[2:0] == 3'd7) luma_next = L_DONE;
      end

      default: ;
    endcase

    luma_job.coded = mask_q[luma_chunk];
  end

  assign luma_ok = (luma_q != L_IDLE) && (luma_q != L_DONE) && (!luma_blk || blk_credit) &&
      (!luma_quad || quad_credit);

  // ==========================================================================
  // Chroma step
  // ==========================================================================
  always_comb begin
    chroma_job       = '0;
    chroma_job.field = field_q;
    chroma_job.intra = intra_q;
    chroma_job.cr    = chroma_idx_q[2];
    chroma_job.blk   = {2'b00, chroma_idx_q[1:0]};
    chroma_job.qp    = chroma_idx_q[2] ? qp_cr_q : qp_cb_q;
    chroma_chunk     = '0;
    chroma_next      = chroma_q;

    case (chroma_q)
      C_DC: begin
        chroma_job.kind = JOB_CHROMA_DC;
        chroma_job.cr   = chroma_idx_q[0];
        chroma_job.qp   = chroma_idx_q[0] ? qp_cr_q : qp_cb_q;
        chroma_chunk    = CHUNK_W'(CHUNK_CB_DC) + CHUNK_W'(chroma_idx_q[0]);
        if (chroma_idx_q[0]) chroma_next = C_AC;
      end

      C_AC: begin
        chroma_job.kind = JOB_CHROMA_AC;
        chroma_chunk    = CHUNK_W'(CHUNK_CB_AC0) + CHUNK_W'(chroma_idx_q);
        if (chroma_idx_q == 3'd7) chroma_next = C_DONE;
      end

      default: ;
    endcase

    chroma_job.coded = mask_q[chroma_chunk];
  end

  assign chroma_ok = ((chroma_q == C_DC) || ((chroma_q == C_AC) && blk_credit));

  // ==========================================================================
  // Issue, one chunk read every GAP cycles
  // ==========================================================================
  assign issue = (gap_q == '0) && (luma_ok || chroma_ok);
  assign issue_luma = (gap_q == '0) && luma_ok;
  assign issue_chroma = (gap_q == '0) && !luma_ok && chroma_ok;

  assign rd_en = issue;
  assign rd_slot = slot_q;
  assign rd_chunk = issue_luma ? luma_chunk : chroma_chunk;
  assign rd_job = issue_luma ? luma_job : chroma_job;

  assign blk_take = (issue_luma && luma_blk) || (issue_chroma && (chroma_q == C_AC));
  assign quad_take = issue_luma && luma_quad;

  // The macroblock ends with its last chunk read, from either step
  assign mb_last = ((issue_luma && (luma_next == L_DONE)) || (luma_q == L_DONE)) &&
      ((issue_chroma && (chroma_next == C_DONE)) || (chroma_q == C_DONE)) &&
      (issue_luma || issue_chroma);
  assign slot_release = mb_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_q       <= L_IDLE;
      chroma_q     <= C_IDLE;
      luma_idx_q   <= '0;
      chroma_idx_q <= '0;
      gap_q        <= '0;
    end else begin
      if (start) begin
        luma_idx_q   <= '0;
        chroma_idx_q <= '0;
        if (slot_pcm) begin
          luma_q   <= L_PCM;
          chroma_q <= C_DONE;
        end else begin
          luma_q   <= info_i16 ? L_DC : L_BLK;
          chroma_q <= C_DC;
        end
      end else if (mb_last) begin
        luma_q   <= L_IDLE;
        chroma_q <= C_IDLE;
      end else begin
        if (issue_luma) begin
          luma_q     <= luma_next;
          luma_idx_q <= (luma_next != luma_q) ? '0 : luma_idx_q + 5'd1;
        end
        if (issue_chroma) begin
          chroma_q     <= chroma_next;
          chroma_idx_q <= (chroma_next != chroma_q) ? '0 : chroma_idx_q + 3'd1;
        end
      end

      if (issue) gap_q <= GAP_W'(GAP - 1);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      slot_q  <= slot_id;
      mask_q  <= slot_mask;
      field_q <= info_field;
      intra_q <= info_intra;
      i16_q   <= info_i16;
      t8_q    <= info_t8;
      qp_y_q  <= info_qp_y;
      qp_cb_q <= info_qp_cb;
      qp_cr_q <= info_qp_cr;
    end
  end

endmodule
