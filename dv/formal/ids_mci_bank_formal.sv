// ============================================================================
// ids_mci_bank_formal.sv : slice bank release proof harness for ids_mci_wgt
// ============================================================================

module ids_mci_bank_formal
  import ids_pkg::*;
#(
    parameter bit          DAMAGED     = 1'b0,
    parameter int unsigned RELEASE_MAX = 3
) (
    input logic clk,
    input logic reset_request,
    input logic pic_start,

    input logic             tab_valid,
    input logic             tab_bank,
    input logic             tab_list,
    input logic       [3:0] tab_idx,
    input ref_entry_t       tab_entry,
    input logic             hdr_valid,
    input slice_hdr_t       hdr,

    input logic     part_valid,
    input mv_part_t part,
    input logic     ctx_ready,

    input logic mbp_take,
    input logic stale
);

  localparam int unsigned SLICES = 16;
  localparam int unsigned NUM_W = $clog2(SLICES);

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
  logic              release_valid;
  logic              release_bank;
  logic              part_ready;
  logic              ctx_valid;
  ids_mci_pkg::ctx_t ctx;

  ids_mci_wgt u_wgt (
      .clk          (clk),
      .rst_n        (rst_n),
      .pic_start    (pic_start),
      .tab_valid    (tab_valid),
      .tab_bank     (tab_bank),
      .tab_list     (tab_list),
      .tab_idx      (tab_idx),
      .tab_entry    (tab_entry),
      .hdr_valid    (hdr_valid),
      .hdr          (hdr),
      .release_valid(release_valid),
      .release_bank (release_bank),
      .part_valid   (part_valid),
      .part_ready   (part_ready),
      .part         (part),
      .ctx_valid    (ctx_valid),
      .ctx_ready    (ctx_ready),
      .ctx          (ctx)
  );

  // ==========================================================================
  // Slice progress of the writer, of ids_mbp and of the partition stream
  // ==========================================================================
  // Slice k sits in bank k mod 2. The cursor is the slice whose records now
  // reach ids_mci, and ids_mbp has released every slice it took but the last.
  logic                         fire;
  logic                         marker;
  logic                         inter;
  logic                         cursor_bank;
  logic [ NUM_W-1:0]            written;
  logic [ NUM_W-1:0]            taken;
  logic [ NUM_W-1:0]            cursor;
  logic                         ended;
  logic                         cursor_inter;
  logic                         cursor_stale;
  logic [SLICES-1:0]            slice_i;
  logic [       1:0][NUM_W-1:0] content;
  logic [       1:0]            busy;
  logic                         writable;

  // Record fields named for traces
  logic                         part_bank;
  logic [       1:0]            part_pred;
  logic                         part_conceal;
  logic                         part_last;
  logic                         hdr_bank;
  logic                         hdr_i;

  assign part_bank = part.bank;
  assign part_pred = part.pred;
  assign part_conceal = part.conceal;
  assign part_last = part.pic_last;
  assign hdr_bank = hdr.bank;
  assign hdr_i = hdr.slice_type == SLICE_I;

  assign fire = part_valid && part_ready;
  assign marker = part.pred == 2'b00 && !part.conceal;
  assign inter = part.pred != 2'b00 && !part.conceal;
  assign cursor_bank = cursor[0];

  // ids_bsr writes slice k only after both units released slice k - 2
  assign writable    = !ended && written < NUM_W'(SLICES - 2) && !busy[written[0]]
                    && (written < NUM_W'(2) || taken >= written - NUM_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      written      <= '0;
      taken        <= '0;
      cursor       <= '0;
      ended        <= 1'b0;
      cursor_inter <= 1'b0;
      cursor_stale <= 1'b0;
      busy         <= '0;
    end else begin
      if (hdr_valid) begin
        written          <= written + NUM_W'(1);
        slice_i[written] <= hdr.slice_type == SLICE_I;
        busy[hdr.bank]   <= 1'b1;
      end
      if (release_valid) busy[release_bank] <= 1'b0;
      if (mbp_take) taken <= taken + NUM_W'(1);
      if (fire) begin
        if (inter) cursor_inter <= 1'b1;
        if (part.conceal && part.bank != cursor_bank) cursor_stale <= 1'b1;
        if (marker && !part.pic_last) begin
          cursor       <= cursor + NUM_W'(1);
          cursor_inter <= 1'b0;
          cursor_stale <= 1'b0;
        end
        if (part.pic_last) ended <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tab_valid) content[tab_bank] <= written;
    if (hdr_valid) content[hdr.bank] <= written;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // ids_bsr writes the tables and then the header of one slice into its own
  // bank, only once both units have released the bank. A picture starts
  // after the last one.
  // ids_mbp takes a slice only after its header. The records of slice k reach
  // ids_mci in order: partitions in bank k (none in an I slice), concealed
  // partitions in bank k, or in the bank of the slice before when slice k was
  // dropped, and then one marker in bank k. The last marker of the picture
  // carries pic_last once ids_mbp has taken every slice.
  always_comb begin
    if (rst_n) begin
      e_write_table : assume (!tab_valid || (writable && tab_bank == written[0]));
      e_write_header : assume (!hdr_valid || (writable && hdr.bank == written[0]));
      e_pic_start : assume (!pic_start || (busy == '0 && (ended || written == '0)));
      e_take : assume (!mbp_take || (taken < written && !ended));
      if (part_valid) begin
        e_part_taken : assume (cursor < taken && !ended);
        e_part_bank :
        assume (part.conceal || part.bank == cursor_bank || (part.pic_last && taken == '0));
        e_part_inter : assume (!inter || (!slice_i[cursor] && !cursor_stale));
        e_conceal_stale :
        assume (!part.conceal || part.bank == cursor_bank
                || (stale && cursor != '0 && !cursor_inter));
        e_marker_order : assume (!marker || part.pic_last || cursor + NUM_W'(1) < taken);
        if (!DAMAGED) begin
          e_clean_records : assume (!part.conceal);
        end
        e_marker_last :
        assume (!part.pic_last || (marker && taken == written
                                   && (cursor + NUM_W'(1) == taken || taken == '0)));
      end
    end
  end

  // ==========================================================================
  // Release bound
  // ==========================================================================
  // A bank is due once ids_mci has taken the last record of its slice: the
  // marker of that slice, or the last marker of the picture.
  logic [1:0]      due;
  logic [1:0]      held;
  logic [1:0][3:0] wait_cycles;

  always_comb begin
    for (int b = 0; b < 2; b++) held[b] = busy[b] && !(release_valid && release_bank == 1'(b));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      due <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (release_valid && release_bank == 1'(b)) due[b] <= 1'b0;
        if (fire && marker && part.bank == 1'(b) && held[b] && content[b] == cursor) due[b] <= 1'b1;
        if (fire && part.pic_last && held[b]) due[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n || !due[b]) wait_cycles[b] <= '0;
      else if (wait_cycles[b] != '1) wait_cycles[b] <= wait_cycles[b] + 4'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_bank_current : assert (!(fire && inter) || content[part.bank] == cursor);
      p_release_taken : assert (!release_valid || busy[release_bank]);
      p_release_bound :
      assert (wait_cycles[0] <= 4'(RELEASE_MAX) && wait_cycles[1] <= 4'(RELEASE_MAX));
    end
  end

endmodule
