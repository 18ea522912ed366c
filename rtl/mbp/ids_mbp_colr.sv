// ============================================================================
// ids_mbp_colr.sv : co-located record prefetch for B pictures
// ============================================================================

module ids_mbp_colr
  import ids_pkg::*;
  import ids_mbp_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            pic_start,
    input  logic                            pic_end,
    input  logic            [  MB_ADDR_W:0] pic_mbs,
    input  dpb_slot_t       [NUM_SLOTS-1:0] dpb,
    input  logic                            hint_valid,
    // Only some fields of the shared record are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_hdr_t                      hint_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            need,
    input  logic                            need_pair,
    input  logic            [MB_ADDR_W-1:0] need_addr,
    input  logic            [   SLOT_W-1:0] need_slot,
    output logic                            rec_valid,
    output col_rec_t        [          1:0] rec,
           ids_rd_if.client                 rd,
    output logic                            done,
    output logic                            axi_err
);

  localparam int unsigned NREC = SMALL ? 2 : 8;
  localparam int unsigned IDX_W = $clog2(NREC);
  localparam int unsigned RAM_DEPTH = NREC * COL_RECORD_BEATS;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);

  // ==========================================================================
  // Ring of records in flight or received
  // ==========================================================================
  logic     [     NREC-1:0]                     ent_busy;
  logic     [     NREC-1:0]                     ent_stale;
  logic     [     NREC-1:0][          1:0][3:0] ent_beats;  // [entry][half]
  logic     [     NREC-1:0][MB_ADDR_W-1:0]      ent_addr;
  logic     [     NREC-1:0][   SLOT_W-1:0]      ent_slot;
  logic     [    IDX_W-1:0]                     head;
  logic     [    IDX_W-1:0]                     tail;
  logic     [      IDX_W:0]                     count;

  // Stream of sequential addresses
  logic                                         active;
  logic     [   SLOT_W-1:0]                     s_slot;
  logic     [  MB_ADDR_W:0]                     s_next;
  logic     [  MB_ADDR_W:0]                     s_first;

  // Two staged records: the engine reads one while the next one is copied
  // out of the RAM.
  logic     [          1:0]                     st_valid;
  logic     [          1:0][MB_ADDR_W-1:0]      st_addr;
  logic     [          1:0][   SLOT_W-1:0]      st_slot;
  col_rec_t [          1:0]                     st_rec;
  logic     [          1:0]                     st_match;
  logic     [          1:0]                     st_match_next;
  logic     [          1:0]                     st_free;
  logic     [          1:0]                     st_filling;
  logic     [          1:0]                     st_in_pair;
  logic     [          1:0]                     st_hit;
  logic                                         need_staged;
  logic     [          1:0]                     st_has_head;
  logic     [MB_ADDR_W-1:0]                     last_addr;
  logic                                         last_pair;
  logic                                         last_valid;
  logic                                         loading;
  logic                                         load_sel;
  logic     [          3:0]                     load_beat;
  logic     [    IDX_W-1:0]                     load_idx;
  logic                                         load_rd;
  logic                                         load_rd_sel;
  logic     [          2:0]                     load_rd_beat;

  logic     [   ADDR_W-1:0]                     base_addr;
  logic                                         split;
  logic                                         alloc;
  logic                                         head_done;
  logic                                         head_live;
  logic                                         head_drop;
  logic                                         head_staged;
  logic     [  MB_ADDR_W:0]                     cover_addr;
  logic                                         covers;
  logic                                         restart;
  logic                                         pop;
  logic                                         load_start;
  logic     [    IDX_W-1:0]                     issue_idx;
  logic                                         issue_pending;
  logic                                         issue_second;
  logic                                         closing;
  logic                                         stop;
  logic                                         settled;

  assign base_addr = dpb[s_slot].motion_base;
  assign split     = base_addr[6];

  // ==========================================================================
  // Consumer side
  // ==========================================================================
  // The engine raises need for as long as it uses the record, so a staged
  // record below the address in need, or up to the last one needed while
  // need is low, is finished with. Nothing counts as used before the first
  // need of a picture. In MBAFF frames the engine needs both records of the
  // co-located pair, and the bottom macroblock needs them again, so a pair
  // stays staged until a later address is needed. While a pair is needed
  // any other staged record is free, because the two registers must hold
  // the pair. While a single record is needed and neither register holds
  // it, both are free: after a restart to a lower address they may hold
  // later records, and the needed one must find a register. A register is
  // not matched until its last beat has landed, one cycle after the last
  // RAM read.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      st_in_pair[i] = (st_slot[i] == need_slot) &&
          ((st_addr[i] == need_addr) || (st_addr[i] == need_addr + 1'b1));
      st_hit[i] = st_valid[i] && (st_addr[i] == need_addr) && (st_slot[i] == need_slot);
      st_has_head[i] = st_valid[i] && (st_addr[i] == ent_addr[head]) &&
          (st_slot[i] == ent_slot[head]);
      st_filling[i] = (loading && (load_sel == 1'(i))) || (load_rd && (load_rd_sel == 1'(i)));
      st_match[i] = st_valid[i] && (st_addr[i] == need_addr) && (st_slot[i] == need_slot) &&
          !st_filling[i];
      st_match_next[i] = st_valid[i] && (st_addr[i] == need_addr + 1'b1) &&
          (st_slot[i] == need_slot) && !st_filling[i];
    end
  end

  // Whether a register is free depends on the hit of the other one, so both
  // hits are formed in the block above and read here as one signal.
  assign need_staged = st_hit != '0;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      if (!st_valid[i]) st_free[i] = 1'b1;
      else if (need && need_pair) st_free[i] = !st_in_pair[i];
      else if (need)
        st_free[i] = (st_addr[i] < need_addr) || (st_slot[i] != need_slot) || !need_staged;
      else if (!last_valid) st_free[i] = 1'b0;
      else if (last_pair) st_free[i] = st_addr[i] < last_addr;
      else st_free[i] = st_addr[i] <= last_addr;
    end
  end

  assign rec_valid = need && (st_match != '0) && (!need_pair || (st_match_next != '0));
  assign rec[0] = st_match[1] ? st_rec[1] : st_rec[0];
  assign rec[1] = st_match_next[1] ? st_rec[1] : st_rec[0];
  assign head_done = (count != 0) && (ent_beats[head][0] + ent_beats[head][1] == 4'd8);
  assign head_live  = !ent_stale[head] && !(need && ((ent_addr[head] < need_addr) ||
      (ent_slot[head] != need_slot)));
  // A record already staged is not staged twice.
  assign head_staged = st_has_head != '0;
  assign head_drop = head_done && (!head_live || head_staged);
  // With the top record of a pair staged, the stream need only cover the
  // bottom one, and a restart begins there so that the top is not staged
  // twice.
  assign cover_addr = (MB_ADDR_W + 1)'(need_addr) + (MB_ADDR_W + 1)'(need_pair && (st_match != '0));
  assign covers = active && (s_slot == need_slot) && (s_first <= cover_addr) &&
      (cover_addr < s_next + (MB_ADDR_W + 1)'(NREC));
  assign restart = need && !rec_valid && (st_filling == '0) && !covers && !issue_pending;
  assign load_start = !loading && head_done && head_live && !head_staged && (st_free != '0);
  assign pop = (!loading && head_drop) || (loading && (load_beat == 4'd7));

  // ==========================================================================
  // Issue side
  // ==========================================================================
  assign alloc = active && (count < (IDX_W + 1)'(NREC)) && (s_next < pic_mbs) && !restart &&
      !issue_pending && !stop;

  // One request per record, or two halves when the record straddles a
  // 128-byte boundary. Tags carry the ring index and the half.
  assign rd.req_valid = issue_pending;
  assign rd.req_len = split ? 4'd3 : 4'd7;
  assign rd.req_tag = 5'({issue_idx, issue_second});
  assign rd.req_addr  = base_addr + (ADDR_W'(ent_addr[issue_idx]) << 7) +
      (issue_second ? ADDR_W'(64) : ADDR_W'(0));

  // ==========================================================================
  // Picture end
  // ==========================================================================
  // The engine needs no record after the picture end, so the stream stops
  // there. The done event waits for the request in issue and for the last
  // beat of every issued record, because the next picture must not see a
  // request or a response of this one.
  assign stop = pic_end || closing;

  always_comb begin
    settled = !issue_pending;
    for (int i = 0; i < NREC; i++) begin
      if (ent_busy[i] && (ent_beats[i][0] + ent_beats[i][1] != 4'd8)) settled = 1'b0;
    end
  end

  // ==========================================================================
  // Record RAM
  // ==========================================================================
  // Beats of one request arrive in order, but the two halves of a split
  // record may interleave, so each half counts its own beats.
  logic                  ram_wr;
  logic [    RAM_AW-1:0] ram_wr_addr;
  logic [    RAM_AW-1:0] ram_rd_addr;
  logic [AXI_DATA_W-1:0] ram_rd_data;
  logic [     IDX_W-1:0] rsp_idx;
  logic                  rsp_half;

  assign rsp_idx = rd.rsp_tag[IDX_W:1];
  assign rsp_half = rd.rsp_tag[0];
  assign ram_wr = rd.rsp_valid;
  assign ram_wr_addr = RAM_AW'({
    rsp_idx, rsp_half ? (3'd4 + ent_beats[rsp_idx][1][2:0]) : ent_beats[rsp_idx][0][2:0]
  });
  assign ram_rd_addr = RAM_AW'({load_idx, load_beat[2:0]});

  ids_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr),
      .wr_addr(ram_wr_addr),
      .wr_data(rd.rsp_data),
      .rd_en  (loading),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_busy      <= '0;
      ent_stale     <= '0;
      ent_beats     <= '0;
      ent_addr      <= '0;
      ent_slot      <= '0;
      head          <= '0;
      tail          <= '0;
      count         <= '0;
      active        <= 1'b0;
      s_slot        <= '0;
      s_next        <= '0;
      s_first       <= '0;
      st_valid      <= '0;
      st_addr       <= '0;
      st_slot       <= '0;
      st_rec        <= '0;
      last_addr     <= '0;
      last_pair     <= 1'b0;
      last_valid    <= 1'b0;
      loading       <= 1'b0;
      load_sel      <= 1'b0;
      load_beat     <= '0;
      load_idx      <= '0;
      load_rd       <= 1'b0;
      load_rd_sel   <= 1'b0;
      load_rd_beat  <= '0;
      issue_idx     <= '0;
      issue_pending <= 1'b0;
      issue_second  <= 1'b0;
      closing       <= 1'b0;
      done          <= 1'b0;
      axi_err       <= 1'b0;
    end else begin
      axi_err <= rd.rsp_valid && rd.rsp_err;
      done    <= stop && settled;
      if (pic_start || (stop && settled)) closing <= 1'b0;
      else if (pic_end) closing <= 1'b1;
      if (need) begin
        last_addr  <= need_addr;
        last_pair  <= need_pair;
        last_valid <= 1'b1;
      end

      // Stream control
      if (pic_start) begin
        active    <= 1'b0;
        st_valid  <= '0;
        last_addr <= '0;
        last_pair <= 1'b0;
        last_valid <= 1'b0;
        ent_stale <= ent_busy;
      end else if (stop) begin
        active <= 1'b0;
      end else if (restart) begin
        active    <= 1'b1;
        s_slot    <= need_slot;
        s_next    <= cover_addr;
        s_first   <= cover_addr;
        ent_stale <= ent_busy;
      end else if (hint_valid && (hint_hdr.slice_type == SLICE_B) && hint_hdr.col_valid &&
                   !active && !issue_pending) begin
        active  <= 1'b1;
        s_slot  <= hint_hdr.col_slot;
        s_next  <= (MB_ADDR_W + 1)'(hint_hdr.first_mb);
        s_first <= (MB_ADDR_W + 1)'(hint_hdr.first_mb);
      end

      // Allocation and requests
      if (alloc) begin
        ent_busy[tail]  <= 1'b1;
        ent_stale[tail] <= 1'b0;
        ent_beats[tail] <= '0;
        ent_addr[tail]  <= MB_ADDR_W'(s_next);
        ent_slot[tail]  <= s_slot;
        issue_idx       <= tail;
        issue_pending   <= 1'b1;
        issue_second    <= 1'b0;
        tail            <= (tail == IDX_W'(NREC - 1)) ? '0 : tail + 1'b1;
        s_next          <= s_next + 1'b1;
      end
      if (rd.req_valid && rd.req_ready) begin
        if (split && !issue_second) issue_second <= 1'b1;
        else issue_pending <= 1'b0;
      end

      // Responses
      if (rd.rsp_valid) ent_beats[rsp_idx][rsp_half] <= ent_beats[rsp_idx][rsp_half] + 1'b1;

      // Staging copy, one beat a cycle, into a free staging register
      load_rd      <= loading;
      load_rd_sel  <= load_sel;
      load_rd_beat <= load_beat[2:0];
      if (load_rd) st_rec[load_rd_sel][2*load_rd_beat+:2] <= ram_rd_data;
      if (load_start) begin
        loading               <= 1'b1;
        load_beat             <= '0;
        load_idx              <= head;
        load_sel              <= st_free[0] ? 1'b0 : 1'b1;
        st_valid[!st_free[0]] <= 1'b1;
        st_addr[!st_free[0]]  <= ent_addr[head];
        st_slot[!st_free[0]]  <= ent_slot[head];
      end else if (loading) begin
        load_beat <= load_beat + 1'b1;
        if (load_beat == 4'd7) loading <= 1'b0;
      end

      // Pop
      if (pop) begin
        ent_busy[head] <= 1'b0;
        head           <= (head == IDX_W'(NREC - 1)) ? '0 : head + 1'b1;
        if (!ent_stale[head]) s_first <= (MB_ADDR_W + 1)'(ent_addr[head]) + 1'b1;
      end
      count <= count + (IDX_W + 1)'(alloc) - (IDX_W + 1)'(pop);
    end
  end

endmodule
