// ============================================================================
// ids_mbp_nbctx.sv : syntax intake and entropy neighbour context service
// ============================================================================

module ids_mbp_nbctx
  import ids_pkg::*;
  import ids_mbp_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              pic_start,
    // Only some fields of the shared record are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_params_t       params,
    /* verilator lint_on UNUSEDSIGNAL */
           ids_mbsyn_if.dst   syn,
           ids_nbctx_if.mbp   nb,
    output logic              tok_valid,
    input  logic              tok_ready,
    output tok_t              tok,
           ids_spill_if.store spill
);

  localparam int unsigned NBX_W = $bits(nbx_t);
  localparam int unsigned DIV_STEPS = MB_Y_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIV,
    ST_POS,
    ST_GAP,
    ST_PUSH,
    ST_TAIL
  } state_e;

  // ==========================================================================
  // Store contents of one macroblock
  // ==========================================================================
  function automatic logic [6:0] abs_sat(input logic [MV_W-1:0] value);
    logic [MV_W-1:0] magnitude;
    magnitude = value[MV_W-1] ? (~value + 1'b1) : value;
    return (magnitude > 127) ? 7'd127 : magnitude[6:0];
  endfunction

  // Only the fields that neighbours use are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic nbx_mb_t make_mb(input mb_syntax_t mb);
    nbx_mb_t info;
    logic    skip;
    logic    ipcm;
    skip = (mb.mb_class == MBC_P_SKIP) || (mb.mb_class == MBC_B_SKIP);
    ipcm = (mb.mb_class == MBC_I_PCM);
    info.skip = skip;
    info.intra = (mb.mb_class == MBC_I_NXN) || (mb.mb_class == MBC_I_16X16) || ipcm;
    info.i_nxn = (mb.mb_class == MBC_I_NXN);
    info.ipcm = ipcm;
    info.b_skip_direct = (mb.mb_class == MBC_B_SKIP) ||
        ((mb.mb_class == MBC_INTER) && (mb.part == PART_16X16) &&
         (mb.part_pred[0] == PRED_DIRECT));
    info.field = mb.field;
    info.transform_8x8 = mb.transform_8x8 && !skip && !ipcm && (mb.mb_class != MBC_I_16X16);
    info.chroma_mode_nz = info.intra && !ipcm && (mb.chroma_mode != 2'd0);
    info.cbp_chroma = ipcm ? 2'd2 : (skip ? 2'd0 : mb.cbp[5:4]);
    info.cbp_luma = ipcm ? 4'hf : (skip ? 4'h0 : mb.cbp[3:0]);
    info.cbf_dc[0] = ipcm || ((mb.mb_class == MBC_I_16X16) && mb.cbf_dc[0]);
    info.cbf_dc[1] = ipcm || (!skip && (mb.cbp[5:4] != 2'd0) && mb.cbf_dc[1]);
    info.cbf_dc[2] = ipcm || (!skip && (mb.cbp[5:4] != 2'd0) && mb.cbf_dc[2]);
    return info;
  endfunction

  // Edge blocks: right column (right = 1) or bottom row
  function automatic nbx_edge_t make_edge(input mb_syntax_t mb, input logic right);
    nbx_edge_t       side;
    nbx_mb_t         info;
    logic      [3:0] blk;
    logic      [1:0] quad;
    logic      [1:0] cblk;
    logic            uses;
    info = make_mb(mb);
    for (int i = 0; i < 4; i++) begin
      blk = right ? blk_idx(2'd3, 2'(i)) : blk_idx(2'(i), 2'd3);
      quad = blk[3:2];
      side.tc_luma[i] = info.ipcm ? 5'd16 : (info.skip ? 5'd0 : mb.total_coeff_luma[blk]);
      side.cbf_luma[i] = info.ipcm ||
          (!info.skip && mb.cbp[{1'b0, quad}] && (info.transform_8x8 || mb.cbf_luma[blk]));
      for (int l = 0; l < 2; l++) begin
        uses = !info.skip && !info.intra && (mb.part_pred[quad] != PRED_DIRECT) &&
            ((mb.part_pred[quad] == PRED_BI) || (mb.part_pred[quad] == 2'(l)));
        side.abs_mvd[i][l][0] = uses ? abs_sat(mb.mvd[l][blk][0]) : 7'd0;
        side.abs_mvd[i][l][1] = uses ? abs_sat(mb.mvd[l][blk][1]) : 7'd0;
      end
    end
    for (int e = 0; e < 2; e++) begin
      quad = right ? 2'(2 * e + 1) : 2'(2 + e);
      for (int l = 0; l < 2; l++) begin
        uses = !info.skip && !info.intra && (mb.part_pred[quad] != PRED_DIRECT) &&
            ((mb.part_pred[quad] == PRED_BI) || (mb.part_pred[quad] == 2'(l)));
        side.ref_gt[l][e][0] = uses && (mb.ref_idx[l][quad] > 0);
        side.ref_gt[l][e][1] = uses && (mb.ref_idx[l][quad] > 1);
      end
      cblk = right ? 2'(2 * e + 1) : 2'(2 + e);
      for (int c = 0; c < 2; c++) begin
        side.tc_chroma[c][e] = info.ipcm ? 5'd16 :
            (info.skip ? 5'd0 : mb.total_coeff_chroma[c][cblk]);
        side.cbf_chroma_ac[c][e] = info.ipcm ||
            (!info.skip && (mb.cbp[5:4] == 2'd2) && mb.cbf_chroma_ac[c][cblk]);
      end
    end
    return side;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Position tracking and slice start
  // ==========================================================================
  state_e                               state;
  slice_hdr_t                           hdr_q;
  logic       [          MB_ADDR_W-1:0] div_rem;
  logic       [               MB_Y_W:0] div_quot;
  logic       [$clog2(DIV_STEPS+1)-1:0] div_step;
  logic       [             MB_X_W-1:0] pos_x;
  logic       [               MB_Y_W:0] pos_y;
  logic       [            MB_ADDR_W:0] pos_pair;
  logic       [            MB_ADDR_W:0] first_pair;
  logic       [          MB_ADDR_W-1:0] hdr_first_pair;
  logic                                 mbaff;
  logic                                 slice_b;
  logic       [               MB_X_W:0] width;
  logic                                 syn_mb;
  logic                                 syn_fire;
  logic                                 mb_bottom;
  logic       [     MB_ADDR_W+MB_X_W:0] div_sub;
  logic                                 line_wr_ready;
  logic                                 gap_wr;
  logic                                 pos_step;
  logic       [               MB_Y_W:0] pair_rows;
  logic                                 past_end;
  logic                                 spill_mode;
  logic                                 tail_fill;
  logic                                 line_rd_ready;
  logic                                 behind;
  logic       [             MB_X_W-1:0] front_x;
  logic       [               MB_Y_W:0] front_y;
  logic       [            MB_ADDR_W:0] front_pair;

  assign width = params.width_mbs;
  assign hdr_first_pair = syn.hdr.mbaff_frame ? (syn.hdr.first_mb >> 1) : syn.hdr.first_mb;
  assign syn_fire = syn.valid && syn.ready;
  assign syn_mb = syn_fire && (syn.kind == SYN_MB);
  assign mb_bottom = mbaff && syn.mb.mb_addr[0];
  assign div_sub = (MB_ADDR_W + MB_X_W + 1)'(width) << (div_step - 1'b1);

  assign pair_rows = mbaff ? (params.height_mbs >> 1) : params.height_mbs;
  assign past_end = (pos_y >= pair_rows);
  assign spill_mode = SMALL && (width > (MB_X_W + 1)'(line_store_mbs(SMALL)));

  // Pairs concealed after the last slice are filled in before the picture
  // end passes, or the spill engine would wait for their records.
  assign tail_fill = (behind || !past_end) && (syn.kind == SYN_PIC_END);

  assign syn.ready = (state == ST_IDLE) &&
      ((syn.kind == SYN_SLICE_START) || (tok_ready && line_wr_ready && !tail_fill));

  // Pairs that no slice covered take an empty store entry in every picture,
  // so the store sees every column of a row in order. Each waits for the
  // record above, because its write releases that record's window slot.
  assign gap_wr = (((state == ST_GAP) && (pos_pair != first_pair)) || (state == ST_TAIL)) &&
      !past_end && line_wr_ready && line_rd_ready;
  assign pos_step = (syn_mb && (!mbaff || mb_bottom)) || gap_wr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      hdr_q      <= '0;
      div_rem    <= '0;
      div_quot   <= '0;
      div_step   <= '0;
      pos_x      <= '0;
      pos_y      <= '0;
      pos_pair   <= '0;
      first_pair <= '0;
      mbaff      <= 1'b0;
      slice_b    <= 1'b0;
      behind     <= 1'b0;
      front_x    <= '0;
      front_y    <= '0;
      front_pair <= '0;
    end else begin
      // A slice start can arrive in the cycle of the picture start.
      if (pic_start) begin
        pos_x    <= '0;
        pos_y    <= '0;
        pos_pair <= '0;
      end else if (pos_step) begin
        pos_pair <= pos_pair + 1'b1;
        if ((MB_X_W + 1)'(pos_x) + 1'b1 == width) begin
          pos_x <= '0;
          pos_y <= pos_y + 1'b1;
        end else begin
          pos_x <= pos_x + 1'b1;
        end
      end

      case (state)
        ST_IDLE: begin
          if (syn_fire && (syn.kind == SYN_SLICE_START)) begin
            hdr_q      <= syn.hdr;
            mbaff      <= syn.hdr.mbaff_frame;
            slice_b    <= (syn.hdr.slice_type == SLICE_B);
            first_pair <= (MB_ADDR_W + 1)'(hdr_first_pair);
            div_rem    <= hdr_first_pair;
            div_quot   <= '0;
            div_step   <= ($clog2(DIV_STEPS + 1))'(DIV_STEPS);
            state      <= ST_DIV;
            if (behind && !pic_start) begin
              pos_x    <= front_x;
              pos_y    <= front_y;
              pos_pair <= front_pair;
              behind   <= 1'b0;
            end
          end else if (syn.valid && tail_fill) begin
            state <= ST_TAIL;
            if (behind) begin
              pos_x    <= front_x;
              pos_y    <= front_y;
              pos_pair <= front_pair;
              behind   <= 1'b0;
            end
          end
        end

        // Restoring division of the first pair index by the width, one
        // quotient bit a cycle from the top.
        ST_DIV: begin
          if ((MB_ADDR_W + MB_X_W + 1)'(div_rem) >= div_sub) begin
            div_rem  <= div_rem - MB_ADDR_W'(div_sub);
            div_quot <= div_quot | ((MB_Y_W + 1)'(1) << (div_step - 1'b1));
          end
          div_step <= div_step - 1'b1;
          if (div_step == 1) state <= ST_POS;
        end

        // Gap entries stop at the picture end, so a slice that starts past
        // the picture fills only the rest of it. A slice behind the
        // position is dropped, so its macroblocks are served from their own
        // position, and the store position comes back at the next slice or
        // the picture end.
        ST_POS: begin
          if ((pos_pair < first_pair) && !past_end) begin
            state <= ST_GAP;
          end else begin
            if (first_pair < pos_pair) begin
              behind     <= 1'b1;
              front_x    <= pos_x;
              front_y    <= pos_y;
              front_pair <= pos_pair;
            end
            pos_x    <= MB_X_W'(div_rem);
            pos_y    <= div_quot;
            pos_pair <= first_pair;
            state    <= ST_PUSH;
          end
        end

        ST_GAP: begin
          if ((pos_pair == first_pair) || past_end) state <= ST_POS;
        end

        ST_PUSH: begin
          if (tok_ready) state <= ST_IDLE;
        end

        ST_TAIL: begin
          if (past_end) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
      if (pic_start) behind <= 1'b0;
    end
  end

  // ==========================================================================
  // Tokens to the sequencer
  // ==========================================================================
  logic [15:0] nonzero;

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      if (params.entropy_coding_mode) nonzero[b] = syn.mb.cbf_luma[b];
      else nonzero[b] = (syn.mb.total_coeff_luma[b] != '0);
    end
    if (syn.mb.mb_class == MBC_I_16X16) nonzero = nonzero | {16{syn.mb.cbf_dc[0]}};
    if (syn.mb.mb_class == MBC_I_PCM) nonzero = '1;
    if ((syn.mb.mb_class == MBC_P_SKIP) || (syn.mb.mb_class == MBC_B_SKIP)) nonzero = '0;
    if (syn.mb.transform_8x8) begin
      for (int q = 0; q < 4; q++) begin
        nonzero[4*q+:4] = {4{|nonzero[4*q+:4]}};
      end
    end
  end

  assign tok_valid = ((state == ST_IDLE) && syn.valid && (syn.kind != SYN_SLICE_START) &&
      !tail_fill) || (state == ST_PUSH);

  always_comb begin
    tok         = '0;
    tok.kind    = (state == ST_PUSH) ? SYN_SLICE_START : syn.kind;
    tok.mb      = syn.mb;
    tok.nonzero = nonzero;
    tok.mb_x    = pos_x;
    tok.mb_y    = mbaff ? {pos_y[MB_Y_W-2:0], syn.mb.mb_addr[0]} : pos_y[MB_Y_W-1:0];
    tok.hdr     = (state == ST_PUSH) ? hdr_q : syn.hdr;
    tok.err     = syn.err;
    tok.next_mb = syn.next_mb;
  end

  // ==========================================================================
  // Store: line buffer of the pairs above, left pair and current top
  // ==========================================================================
  nbx_t [1:0] left_q;
  nbx_t       top_bottom_q;  // current top MB, bottom row
  nbx_t       top_right_q;  // current top MB, right column
  logic       top_valid;
  nbx_t [1:0] line_rd;
  logic       line_wr;
  nbx_t [1:0] line_wr_data;
  logic       line_rd_en;
  nbx_t       cur_bottom;
  nbx_t       cur_right;

  always_comb begin
    cur_bottom.mb   = make_mb(syn.mb);
    cur_bottom.side = make_edge(syn.mb, 1'b0);
    cur_right.mb    = cur_bottom.mb;
    cur_right.side  = make_edge(syn.mb, 1'b1);
  end

  // A dropped slice's records would break the spill order. Narrow pictures
  // keep them, as the entropy decoders send no macroblock of such a slice.
  assign line_wr = pos_step && !(behind && spill_mode);
  assign line_wr_data = gap_wr ? '0 : mbaff ? {cur_bottom, top_bottom_q} : {cur_bottom, cur_bottom};

  ids_line_store #(
      .WIDTH    (2 * NBX_W),
      .SMALL    (SMALL),
      .PAIR_ROWS(1'b1)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .pic_start(pic_start),
      .width    (width),
      .wr_en    (line_wr),
      .wr_col   ((MB_X_W + 1)'(pos_x)),
      .wr_data  (line_wr_data),
      .wr_ready (line_wr_ready),
      .rd_en    (line_rd_en),
      .rd_row   (pos_y[MB_Y_W-1:0]),
      .rd_col   ((MB_X_W + 1)'(pos_x)),
      .rd_data  (line_rd),
      .rd_ready (line_rd_ready),
      .spill    (spill)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q       <= '0;
      top_bottom_q <= '0;
      top_right_q  <= '0;
      top_valid    <= 1'b0;
    end else begin
      if (syn_fire && (syn.kind == SYN_SLICE_START)) top_valid <= 1'b0;
      if (syn_mb) begin
        if (!mbaff) begin
          left_q <= {cur_right, cur_right};
        end else if (!mb_bottom) begin
          top_bottom_q <= cur_bottom;
          top_right_q  <= cur_right;
          top_valid    <= 1'b1;
        end else begin
          left_q    <= {cur_right, top_right_q};
          top_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  logic    req_fire;
  logic    s1_valid;
  logic    s1_field;
  logic    s1_bot;
  logic    s1_left_ok;
  logic    s1_above_ok;
  logic    s1_top_missing;
  nb_ctx_t rsp_d;

  // A request waits while a record is offered, because that record is older.
  // The entropy decoder can ask once past the last macroblock, where no row
  // above is kept.
  assign nb.req_ready = (state == ST_IDLE) && !syn.valid && (line_rd_ready || past_end);
  assign req_fire     = nb.req_valid && nb.req_ready;
  assign line_rd_en   = req_fire && line_rd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid       <= 1'b0;
      s1_field       <= 1'b0;
      s1_bot         <= 1'b0;
      s1_left_ok     <= 1'b0;
      s1_above_ok    <= 1'b0;
      s1_top_missing <= 1'b0;
      nb.rsp_valid   <= 1'b0;
      nb.rsp         <= '0;
    end else begin
      s1_valid <= req_fire;
      s1_field <= mbaff && nb.req_field;
      s1_bot <= mbaff && nb.req_mb_addr[0];
      s1_left_ok <= (pos_x != '0) && (pos_pair - 1'b1 >= first_pair);
      s1_above_ok    <= (pos_y != '0) && (pos_pair - (MB_ADDR_W + 1)'(width) >= first_pair) &&
          (pos_pair >= (MB_ADDR_W + 1)'(width));
      s1_top_missing <= mbaff && nb.req_mb_addr[0] && !top_valid;
      nb.rsp_valid <= s1_valid;
      if (s1_valid) nb.rsp <= rsp_d;
    end
  end

  // ==========================================================================
  // Response assembly
  // ==========================================================================
  // The luma cbp bits travel in the edge fields instead.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic nb_mb_t to_nb_mb(input nbx_mb_t info, input logic avail);
    nb_mb_t value;
    value.avail          = avail;
    value.skip           = avail && info.skip;
    value.intra          = avail && info.intra;
    value.i_nxn          = avail && info.i_nxn;
    value.ipcm           = avail && info.ipcm;
    value.b_skip_direct  = avail && info.b_skip_direct;
    value.pair_field     = avail && info.field;
    value.transform_8x8  = avail && info.transform_8x8;
    value.chroma_mode_nz = avail && info.chroma_mode_nz;
    value.cbp_chroma     = avail ? info.cbp_chroma : 2'd0;
    value.cbf_dc         = avail ? info.cbf_dc : 3'd0;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [6:0] scale_vert(input logic [6:0] value, input logic cur_field,
                                            input logic nb_field);
    if (!cur_field && nb_field) return (value > 63) ? 7'd127 : {value[5:0], 1'b0};
    else if (cur_field && !nb_field) return value >> 1;
    else return value;
  endfunction

  always_comb begin
    nbx_t  top_mb;
    nbx_t  nbr;
    nsel_t sel;
    logic  left_field;
    logic  above_field;
    logic  nb_field;
    logic  avail;
    logic  quad_row;

    top_mb = top_bottom_q;
    if (s1_top_missing) begin
      top_mb                  = '0;
      top_mb.mb.skip          = 1'b1;
      top_mb.mb.field         = s1_field;
      top_mb.mb.b_skip_direct = slice_b;
    end
    left_field = left_q[0].mb.field;
    above_field = line_rd[1].mb.field;

    rsp_d = '0;
    rsp_d.pair_a_avail = s1_left_ok;
    rsp_d.pair_a_field = s1_left_ok && left_field;
    rsp_d.pair_b_avail = s1_above_ok;
    rsp_d.pair_b_field = s1_above_ok && above_field;

    // Left column
    sel = map_nb(mbaff, s1_field, s1_bot, left_field, 6'sd0, 1'b0);
    rsp_d.mb_a = to_nb_mb(left_q[sel.bot].mb, s1_left_ok);
    for (int r = 0; r < 4; r++) begin
      sel = map_nb(mbaff, s1_field, s1_bot, left_field, 6'(4 * r), 1'b0);
      nbr = left_q[sel.bot];
      rsp_d.edge_a.avail[r] = s1_left_ok;
      if (s1_left_ok) begin
        rsp_d.edge_a.total_coeff_luma[r] = nbr.side.tc_luma[sel.row];
        rsp_d.edge_a.cbf_luma[r] = nbr.side.cbf_luma[sel.row];
        for (int l = 0; l < 2; l++) begin
          rsp_d.edge_a.abs_mvd[r][l][0] = nbr.side.abs_mvd[sel.row][l][0];
          rsp_d.edge_a.abs_mvd[r][l][1] =
              scale_vert(nbr.side.abs_mvd[sel.row][l][1], s1_field, mbaff && left_field);
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      sel = map_nb(mbaff, s1_field, s1_bot, left_field, 6'(8 * e), 1'b0);
      nbr = left_q[sel.bot];
      quad_row = sel.row[1];
      if (s1_left_ok) begin
        rsp_d.edge_a.cbp_luma[e] = nbr.mb.cbp_luma[{quad_row, 1'b1}];
        for (int l = 0; l < 2; l++) begin
          rsp_d.edge_a.ref_cond[l][e] = (mbaff && !s1_field && left_field) ?
              nbr.side.ref_gt[l][quad_row][1] : nbr.side.ref_gt[l][quad_row][0];
        end
      end
      sel = map_nb(mbaff, s1_field, s1_bot, left_field, 6'(4 * e), 1'b1);
      nbr = left_q[sel.bot];
      for (int c = 0; c < 2; c++) begin
        rsp_d.edge_a.chroma_avail[c][e] = s1_left_ok;
        if (s1_left_ok) begin
          rsp_d.edge_a.total_coeff_chroma[c][e] = nbr.side.tc_chroma[c][sel.row[0]];
          rsp_d.edge_a.cbf_chroma_ac[c][e] = nbr.side.cbf_chroma_ac[c][sel.row[0]];
        end
      end
    end

    // Top row: the pair above, or the top macroblock of a frame pair
    sel = map_nb(mbaff, s1_field, s1_bot, above_field, -6'sd1, 1'b0);
    if (sel.above) begin
      nbr   = line_rd[sel.bot];
      avail = s1_above_ok;
    end else begin
      nbr   = top_mb;
      avail = 1'b1;
    end
    nb_field   = mbaff && nbr.mb.field;
    rsp_d.mb_b = to_nb_mb(nbr.mb, avail);
    for (int x = 0; x < 4; x++) begin
      rsp_d.edge_b.avail[x] = avail;
      if (avail) begin
        rsp_d.edge_b.total_coeff_luma[x] = nbr.side.tc_luma[x];
        rsp_d.edge_b.cbf_luma[x] = nbr.side.cbf_luma[x];
        for (int l = 0; l < 2; l++) begin
          rsp_d.edge_b.abs_mvd[x][l][0] = nbr.side.abs_mvd[x][l][0];
          rsp_d.edge_b.abs_mvd[x][l][1] = scale_vert(nbr.side.abs_mvd[x][l][1], s1_field, nb_field);
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (avail) begin
        rsp_d.edge_b.cbp_luma[e] = nbr.mb.cbp_luma[2+e];
        for (int l = 0; l < 2; l++) begin
          rsp_d.edge_b.ref_cond[l][e] = (mbaff && !s1_field && nb_field) ?
              nbr.side.ref_gt[l][e][1] : nbr.side.ref_gt[l][e][0];
        end
      end
      for (int c = 0; c < 2; c++) begin
        rsp_d.edge_b.chroma_avail[c][e] = avail;
        if (avail) begin
          rsp_d.edge_b.total_coeff_chroma[c][e] = nbr.side.tc_chroma[c][e];
          rsp_d.edge_b.cbf_chroma_ac[c][e] = nbr.side.cbf_chroma_ac[c][e];
        end
      end
    end
  end

endmodule
