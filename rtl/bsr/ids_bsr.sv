// ============================================================================
// ids_bsr.sv : bitstream reader, slice headers and reference lists
// ============================================================================

// Both builds share one bitstream reader, so SMALL selects nothing here.
/* verilator lint_off UNUSEDPARAM */
module ids_bsr
  import ids_pkg::*;
  import ids_bsr_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
          ids_pic_if.bsr   pic,
          ids_rd_if.client rd,
          ids_bits_if.bsr  bits,
          ids_slice_if.bsr slice
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned STREAM_BEATS = 32;
  localparam logic [4:0] NAL_SLICE = 5'd1;
  localparam logic [4:0] NAL_IDR = 5'd5;
  localparam logic [2:0] IMPLICIT_LOG2 = 3'd5;

  typedef enum logic [3:0] {
    C_IDLE,
    C_NAL,
    C_HDR,
    C_BANK,
    C_TAB,
    C_HDR_VALID,
    C_START,
    C_SERVE,
    C_PIC_END,
    C_FE_DONE
  } state_e;

  state_e                  state_q;

  // ==========================================================================
  // Byte stream
  // ==========================================================================
  logic                    byte_valid;
  logic                    byte_ready;
  logic   [           7:0] byte_data;
  logic                    byte_end;
  logic                    item_valid;
  logic                    item_ready;
  item_t                   item;
  logic                    tab_req;
  logic   [    ADDR_W-1:4] tab_addr;
  logic                    tab_ack;
  logic   [AXI_DATA_W-1:0] tab_data;

  ids_bsr_dma #(
      .DEPTH(STREAM_BEATS)
  ) u_dma (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (pic.start),
      .stream_addr(pic.desc.stream_addr),
      .stream_len (pic.desc.stream_len),
      .rd         (rd),
      .tab_req    (tab_req),
      .tab_addr   (tab_addr),
      .tab_ack    (tab_ack),
      .tab_data   (tab_data),
      .out_valid  (byte_valid),
      .out_ready  (byte_ready),
      .out_data   (byte_data),
      .out_end    (byte_end)
  );

  ids_bsr_nal u_nal (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (pic.start),
      .in_valid (byte_valid),
      .in_ready (byte_ready),
      .in_data  (byte_data),
      .in_end   (byte_end),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_item (item)
  );

  // ==========================================================================
  // Bit window and element reader
  // ==========================================================================
  logic            nal_valid;
  logic     [ 7:0] nal_header;
  logic            stream_end;
  logic            win_take;
  logic            win_skip;
  logic            win_advance;
  logic     [ 5:0] win_advance_len;
  logic     [63:0] window;
  logic            window_valid;
  logic     [ 6:0] avail;
  logic     [ 2:0] byte_phase;
  logic            serving;

  logic            exp_req;
  rd_kind_e        exp_kind;
  logic     [ 5:0] exp_bits;
  logic            exp_ack;
  logic     [31:0] exp_value;
  logic            exp_err_trunc;
  logic            exp_err_code;
  logic            exp_advance;
  logic     [ 5:0] exp_advance_len;

  assign serving         = (state_q == C_SERVE);
  assign win_advance     = serving ? (bits.advance && window_valid) : exp_advance;
  assign win_advance_len = serving ? bits.advance_len : exp_advance_len;

  ids_bsr_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (pic.start),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item        (item),
      .nal_valid   (nal_valid),
      .nal_header  (nal_header),
      .stream_end  (stream_end),
      .take        (win_take),
      .skip        (win_skip),
      .advance     (win_advance),
      .advance_len (win_advance_len),
      .window      (window),
      .window_valid(window_valid),
      .avail       (avail),
      .byte_phase  (byte_phase)
  );

  ids_bsr_exp u_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (exp_req),
      .req_kind    (exp_kind),
      .req_bits    (exp_bits),
      .ack         (exp_ack),
      .value       (exp_value),
      .err_trunc   (exp_err_trunc),
      .err_code    (exp_err_code),
      .head        (window[63:32]),
      .window_valid(window_valid && !serving),
      .avail       (avail),
      .advance     (exp_advance),
      .advance_len (exp_advance_len)
  );

  // ==========================================================================
  // Slice header
  // ==========================================================================
  logic                                        hdr_start;
  logic                                        hdr_done;
  logic                                        hdr_parsed;
  err_vec_t                                    hdr_err;
  logic                                        hdr_rd_req;
  rd_kind_e                                    hdr_rd_kind;
  logic         [           5:0]               hdr_rd_bits;
  logic                                        poc_start;
  logic                                        poc_busy;
  logic                                        poc_done;
  logic         [          15:0]               poc_lsb;
  logic signed  [          31:0]               delta_bottom;
  logic signed  [          31:0]               delta0;
  logic signed  [          31:0]               delta1;
  logic signed  [     POC_W-1:0]               poc_top;
  logic signed  [     POC_W-1:0]               poc_bottom;
  logic signed  [     POC_W-1:0]               poc_frame;
  logic                                        init_start;
  logic                                        init_done;
  logic                                        mod_valid;
  logic                                        mod_list;
  logic         [           1:0]               mod_idc;
  logic         [          31:0]               mod_value;
  logic                                        mod_ack;
  logic                                        mod_err;
  logic                                        fin_start;
  logic                                        fin_done;
  logic                                        list_busy;
  list_entry_t  [           1:0][LIST_LEN-1:0] lists;
  logic                                        conceal_valid;
  logic                                        ref_missing;
  logic                                        pwt_start;
  logic                                        pwt_busy;
  logic                                        pwt_done;
  logic                                        pwt_err_syntax;
  logic                                        pwt_err_trunc;
  logic                                        pwt_rd_req;
  rd_kind_e                                    pwt_rd_kind;
  logic         [           5:0]               pwt_rd_bits;
  logic         [           2:0]               pwt_luma_log2_wd;
  logic         [           2:0]               pwt_chroma_log2_wd;
  weight_t      [           1:0][LIST_LEN-1:0] weights;
  logic         [ MB_ADDR_W-1:0]               first_mb;
  slice_type_e                                 slice_type;
  logic         [          15:0]               frame_num;
  logic                                        direct_spatial;
  logic         [           4:0]               num_l0;
  logic         [           4:0]               num_l1;
  logic         [           1:0]               cabac_init_idc;
  logic         [           5:0]               slice_qp;
  logic         [           1:0]               disable_deblocking_idc;
  logic signed  [           4:0]               filter_offset_a;
  logic signed  [           4:0]               filter_offset_b;
  weight_mode_e                                weight_mode;
  logic         [           3:0]               marking_flags;
  logic         [           3:0]               mmco_count;
  logic         [MMCO_SLOTS-1:0][         2:0] mmco_op;
  logic         [MMCO_SLOTS-1:0][        31:0] mmco_arg0;
  logic         [MMCO_SLOTS-1:0][         7:0] mmco_arg1;
  logic         [           1:0]               nal_ref_idc_q;
  logic                                        idr_q;
  logic         [   MB_ADDR_W:0]               pic_size_q;

  assign exp_req   = pwt_busy ? pwt_rd_req : hdr_rd_req;
  assign exp_kind  = pwt_busy ? pwt_rd_kind : hdr_rd_kind;
  assign exp_bits  = pwt_busy ? pwt_rd_bits : hdr_rd_bits;
  assign poc_frame = (poc_top < poc_bottom) ? poc_top : poc_bottom;

  ids_bsr_hdr u_hdr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (hdr_start),
      .nal_ref_idc           (nal_ref_idc_q),
      .idr                   (idr_q),
      .params                (pic.params),
      .pic_size_mbs          (pic_size_q),
      .done                  (hdr_done),
      .parsed                (hdr_parsed),
      .err                   (hdr_err),
      .rd_req                (hdr_rd_req),
      .rd_kind               (hdr_rd_kind),
      .rd_bits               (hdr_rd_bits),
      .rd_ack                (exp_ack),
      .rd_value              (exp_value),
      .rd_err_trunc          (exp_err_trunc),
      .rd_err_code           (exp_err_code),
      .poc_start             (poc_start),
      .poc_busy              (poc_busy),
      .poc_done              (poc_done),
      .poc_lsb               (poc_lsb),
      .delta_bottom          (delta_bottom),
      .delta0                (delta0),
      .delta1                (delta1),
      .init_start            (init_start),
      .init_done             (init_done),
      .mod_valid             (mod_valid),
      .mod_list              (mod_list),
      .mod_idc               (mod_idc),
      .mod_value             (mod_value),
      .mod_ack               (mod_ack),
      .mod_err               (mod_err),
      .fin_start             (fin_start),
      .fin_done              (fin_done),
      .list_busy             (list_busy),
      .pwt_start             (pwt_start),
      .pwt_busy              (pwt_busy),
      .pwt_done              (pwt_done),
      .pwt_err_syntax        (pwt_err_syntax),
      .pwt_err_trunc         (pwt_err_trunc),
      .first_mb              (first_mb),
      .slice_type            (slice_type),
      .frame_num             (frame_num),
      .direct_spatial        (direct_spatial),
      .num_l0                (num_l0),
      .num_l1                (num_l1),
      .cabac_init_idc        (cabac_init_idc),
      .slice_qp              (slice_qp),
      .disable_deblocking_idc(disable_deblocking_idc),
      .filter_offset_a       (filter_offset_a),
      .filter_offset_b       (filter_offset_b),
      .weight_mode           (weight_mode),
      .marking_flags         (marking_flags),
      .mmco_count            (mmco_count),
      .mmco_op               (mmco_op),
      .mmco_arg0             (mmco_arg0),
      .mmco_arg1             (mmco_arg1)
  );

  ids_bsr_poc u_poc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (poc_start),
      .params      (pic.params),
      .desc        (pic.desc),
      .idr         (idr_q),
      .nal_ref_idc (nal_ref_idc_q),
      .frame_num   (frame_num),
      .poc_lsb     (poc_lsb),
      .delta_bottom(delta_bottom),
      .delta0      (delta0),
      .delta1      (delta1),
      .busy        (poc_busy),
      .done        (poc_done),
      .poc_top     (poc_top),
      .poc_bottom  (poc_bottom),
      .tab_req     (tab_req),
      .tab_addr    (tab_addr),
      .tab_ack     (tab_ack),
      .tab_data    (tab_data)
  );

  ids_bsr_list u_list (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dpb                      (pic.dpb),
      .cur_slot                 (pic.desc.cur_slot),
      .log2_max_frame_num_minus4(pic.params.log2_max_frame_num_minus4),
      .frame_num                (frame_num),
      .cur_poc                  (poc_frame),
      .is_b                     (slice_type == SLICE_B),
      .num_l0                   (num_l0),
      .num_l1                   (num_l1),
      .init_start               (init_start),
      .init_done                (init_done),
      .mod_valid                (mod_valid),
      .mod_list                 (mod_list),
      .mod_idc                  (mod_idc),
      .mod_value                (mod_value),
      .mod_ack                  (mod_ack),
      .mod_err                  (mod_err),
      .fin_start                (fin_start),
      .fin_done                 (fin_done),
      .lists                    (lists),
      .conceal_valid            (conceal_valid),
      .ref_missing              (ref_missing),
      .busy                     (list_busy)
  );

  ids_bsr_pwt u_pwt (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (pwt_start),
      .is_b          (slice_type == SLICE_B),
      .num_l0        (num_l0),
      .num_l1        (num_l1),
      .busy          (pwt_busy),
      .done          (pwt_done),
      .err_syntax    (pwt_err_syntax),
      .err_trunc     (pwt_err_trunc),
      .rd_req        (pwt_rd_req),
      .rd_kind       (pwt_rd_kind),
      .rd_bits       (pwt_rd_bits),
      .rd_ack        (exp_ack),
      .rd_value      (exp_value),
      .rd_err_trunc  (exp_err_trunc),
      .rd_err_code   (exp_err_code),
      .luma_log2_wd  (pwt_luma_log2_wd),
      .chroma_log2_wd(pwt_chroma_log2_wd),
      .weights       (weights)
  );

  // ==========================================================================
  // Slice parameters
  // ==========================================================================
  logic        [SLICE_NUM_W-1:0] slice_num_q;
  logic                          bank_q;
  logic        [            1:0] mbp_busy_q;
  logic        [            1:0] mci_busy_q;
  logic                          tab_list_q;
  logic        [            3:0] tab_idx_q;
  slice_hdr_t                    hdr_q;
  logic                          is_inter;
  logic                          is_b;
  logic        [            2:0] luma_log2_wd;
  logic        [            2:0] chroma_log2_wd;
  list_entry_t                   tab_pick;
  logic signed [      POC_W-1:0] tab_poc_top;
  logic signed [      POC_W-1:0] tab_poc_bottom;
  weight_t                       weight_pick;
  logic                          tab_last;

  assign is_inter = (slice_type != SLICE_I);
  assign is_b     = (slice_type == SLICE_B);

  always_comb begin
    case (weight_mode)
      WEIGHT_EXPLICIT: begin
        luma_log2_wd   = pwt_luma_log2_wd;
        chroma_log2_wd = pwt_chroma_log2_wd;
      end
      WEIGHT_IMPLICIT: begin
        luma_log2_wd   = IMPLICIT_LOG2;
        chroma_log2_wd = IMPLICIT_LOG2;
      end
      default: begin
        luma_log2_wd   = '0;
        chroma_log2_wd = '0;
      end
    endcase
  end
  assign tab_pick = lists[tab_list_q][tab_idx_q];

  always_comb begin
    tab_poc_top    = '0;
    tab_poc_bottom = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (tab_pick.slot == SLOT_W'(s)) begin
        tab_poc_top    = pic.dpb[s].poc_top;
        tab_poc_bottom = pic.dpb[s].poc_bottom;
      end
    end
  end
  assign tab_last = (5'(tab_idx_q) == (tab_list_q ? num_l1 : num_l0));

  always_comb begin
    if (weight_mode == WEIGHT_EXPLICIT) begin
      weight_pick = weights[tab_list_q][tab_idx_q];
    end else begin
      weight_pick.luma_weight = 9'sd1 <<< luma_log2_wd;
      weight_pick.luma_offset = '0;
      weight_pick.cb_weight   = 9'sd1 <<< chroma_log2_wd;
      weight_pick.cb_offset   = '0;
      weight_pick.cr_weight   = 9'sd1 <<< chroma_log2_wd;
      weight_pick.cr_offset   = '0;
    end
  end

  // ==========================================================================
  // Picture and slice sequencing
  // ==========================================================================
  logic     [4:0] nal_type;
  logic           nal_is_slice;
  logic           broadcast;
  logic           status_taken_q;
  logic           no_reference;
  err_vec_t       err_next;

  assign nal_type = nal_header[4:0];
  assign nal_is_slice = !nal_header[7] && ((nal_type == NAL_SLICE) || (nal_type == NAL_IDR));
  // A P or B slice without any reference picture goes out marked, so that the
  // entropy decoder skips its data and ids_mbp conceals it as a closed slice.
  assign no_reference = is_inter && !conceal_valid;
  assign broadcast = hdr_done && hdr_parsed;
  assign win_take = (state_q == C_NAL) && nal_valid && nal_is_slice;
  assign win_skip     = ((state_q == C_NAL) && nal_valid && !nal_is_slice) ||
      (hdr_done && !broadcast) || ((state_q == C_SERVE) && bits.done);
  assign hdr_start = win_take;

  always_comb begin
    err_next = hdr_done ? hdr_err : '0;
    if ((state_q == C_NAL) && nal_valid) begin
      if (nal_header[7]) err_next[ERR_SYNTAX] = 1'b1;
      else if ((nal_type >= 5'd2) && (nal_type <= 5'd4)) err_next[ERR_UNSUPPORTED] = 1'b1;
    end
    if (hdr_done && hdr_parsed && is_inter && (no_reference || ref_missing))
      err_next[ERR_REF_MISSING] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= C_IDLE;
      slice_num_q       <= '0;
      bank_q            <= 1'b0;
      mbp_busy_q        <= '0;
      mci_busy_q        <= '0;
      tab_list_q        <= 1'b0;
      tab_idx_q         <= '0;
      hdr_q             <= '0;
      nal_ref_idc_q     <= '0;
      idr_q             <= 1'b0;
      pic_size_q        <= '0;
      status_taken_q    <= 1'b0;
      slice.tab_valid   <= 1'b0;
      slice.tab_bank    <= 1'b0;
      slice.tab_list    <= 1'b0;
      slice.tab_idx     <= '0;
      slice.tab_entry   <= '0;
      slice.hdr_valid   <= 1'b0;
      bits.start        <= 1'b0;
      bits.pic_end      <= 1'b0;
      pic.fe_done       <= 1'b0;
      pic.bsr_err       <= '0;
      pic.poc_top       <= '0;
      pic.poc_bottom    <= '0;
      pic.frame_num     <= '0;
      pic.nal_ref_idc   <= '0;
      pic.idr           <= 1'b0;
      pic.slice_count   <= '0;
      pic.marking_flags <= '0;
      pic.mmco_count    <= '0;
      pic.mmco_op       <= '0;
      pic.mmco_arg0     <= '0;
      pic.mmco_arg1     <= '0;
    end else begin
      slice.tab_valid <= 1'b0;
      slice.hdr_valid <= 1'b0;
      bits.start      <= 1'b0;
      bits.pic_end    <= 1'b0;
      pic.fe_done     <= 1'b0;
      pic.bsr_err     <= err_next;

      // Bank credits
      if (slice.mbp_release) mbp_busy_q[slice.mbp_release_bank] <= 1'b0;
      if (slice.mci_release) mci_busy_q[slice.mci_release_bank] <= 1'b0;

      case (state_q)
        C_IDLE: begin
          if (pic.start) begin
            state_q           <= C_NAL;
            slice_num_q       <= '0;
            bank_q            <= 1'b0;
            mbp_busy_q        <= '0;
            mci_busy_q        <= '0;
            status_taken_q    <= 1'b0;
            pic_size_q        <= (MB_ADDR_W + 1)'(pic.params.width_mbs * pic.params.height_mbs);
            pic.poc_top       <= '0;
            pic.poc_bottom    <= '0;
            pic.frame_num     <= '0;
            pic.nal_ref_idc   <= '0;
            pic.idr           <= 1'b0;
            pic.slice_count   <= '0;
            pic.marking_flags <= '0;
            pic.mmco_count    <= '0;
            pic.mmco_op       <= '0;
            pic.mmco_arg0     <= '0;
            pic.mmco_arg1     <= '0;
          end
        end

        C_NAL: begin
          if (stream_end) begin
            state_q <= C_PIC_END;
          end else if (win_take) begin
            nal_ref_idc_q <= nal_header[6:5];
            idr_q         <= (nal_type == NAL_IDR);
            state_q       <= C_HDR;
          end
        end

        C_HDR: begin
          if (hdr_done) begin
            if (hdr_parsed && !status_taken_q) begin
              status_taken_q    <= 1'b1;
              pic.poc_top       <= poc_top;
              pic.poc_bottom    <= poc_bottom;
              pic.frame_num     <= frame_num;
              pic.nal_ref_idc   <= nal_ref_idc_q;
              pic.idr           <= idr_q;
              pic.marking_flags <= 8'(marking_flags);
              pic.mmco_count    <= mmco_count;
              pic.mmco_op       <= mmco_op;
              pic.mmco_arg0     <= mmco_arg0;
              pic.mmco_arg1     <= mmco_arg1;
            end
            hdr_q.slice_num              <= slice_num_q;
            hdr_q.bank                   <= bank_q;
            hdr_q.slice_type             <= slice_type;
            hdr_q.first_mb               <= first_mb;
            hdr_q.frame_num              <= frame_num;
            hdr_q.idr                    <= idr_q;
            hdr_q.nal_ref_idc            <= nal_ref_idc_q;
            hdr_q.mbaff_frame            <= pic.params.mbaff;
            hdr_q.direct_spatial         <= direct_spatial;
            hdr_q.num_ref_idx_l0_minus1  <= num_l0;
            hdr_q.num_ref_idx_l1_minus1  <= num_l1;
            hdr_q.cabac_init_idc         <= cabac_init_idc;
            hdr_q.slice_qp               <= slice_qp;
            hdr_q.disable_deblocking_idc <= disable_deblocking_idc;
            hdr_q.filter_offset_a        <= filter_offset_a;
            hdr_q.filter_offset_b        <= filter_offset_b;
            hdr_q.weight_mode            <= weight_mode;
            hdr_q.luma_log2_wd           <= luma_log2_wd;
            hdr_q.chroma_log2_wd         <= chroma_log2_wd;
            hdr_q.poc_top                <= poc_top;
            hdr_q.poc_bottom             <= poc_bottom;
            hdr_q.col_slot               <= is_b ? lists[1][0].slot : '0;
            hdr_q.col_valid              <= is_b && lists[1][0].valid;
            hdr_q.no_reference           <= no_reference;
            tab_list_q                   <= 1'b0;
            tab_idx_q                    <= '0;
            state_q                      <= broadcast ? C_BANK : C_NAL;
          end
        end

        C_BANK: begin
          if (!mbp_busy_q[bank_q] && !mci_busy_q[bank_q]) state_q <= is_inter ? C_TAB : C_HDR_VALID;
        end

        C_TAB: begin
          slice.tab_valid <= 1'b1;
          slice.tab_bank <= bank_q;
          slice.tab_list <= tab_list_q;
          slice.tab_idx <= tab_idx_q;
          slice.tab_entry <= '{
              valid: tab_pick.valid,
              slot: tab_pick.slot,
              long_term: tab_pick.long_term,
              poc_top: tab_poc_top,
              poc_bottom: tab_poc_bottom,
              luma_weight: weight_pick.luma_weight,
              luma_offset: weight_pick.luma_offset,
              cb_weight: weight_pick.cb_weight,
              cb_offset: weight_pick.cb_offset,
              cr_weight: weight_pick.cr_weight,
              cr_offset: weight_pick.cr_offset
          };
          tab_idx_q <= tab_idx_q + 4'd1;
          if (tab_last) begin
            tab_idx_q <= '0;
            if (is_b && !tab_list_q) tab_list_q <= 1'b1;
            else state_q <= C_HDR_VALID;
          end
        end

        C_HDR_VALID: begin
          slice.hdr_valid    <= 1'b1;
          mbp_busy_q[bank_q] <= 1'b1;
          mci_busy_q[bank_q] <= 1'b1;
          state_q            <= C_START;
        end

        C_START: begin
          bits.start <= 1'b1;
          state_q    <= C_SERVE;
        end

        C_SERVE: begin
          if (bits.done) begin
            slice_num_q     <= slice_num_q + 1'b1;
            bank_q          <= !bank_q;
            pic.slice_count <= pic.slice_count + 16'd1;
            state_q         <= C_NAL;
          end
        end

        C_PIC_END: begin
          bits.pic_end <= 1'b1;
          state_q      <= C_FE_DONE;
        end

        C_FE_DONE: begin
          pic.fe_done <= 1'b1;
          state_q     <= C_IDLE;
        end

        default: state_q <= C_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Window and header to the entropy decoder
  // ==========================================================================
  assign bits.hdr        = hdr_q;
  assign bits.valid      = (state_q == C_SERVE) && window_valid;
  assign bits.window     = window;
  assign bits.avail      = avail;
  assign bits.byte_phase = byte_phase;
  assign slice.hdr       = hdr_q;

endmodule
