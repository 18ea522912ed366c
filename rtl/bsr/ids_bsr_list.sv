// ============================================================================
// ids_bsr_list.sv : reference list initialization and modification
// ============================================================================

module ids_bsr_list
  import ids_pkg::*;
  import ids_bsr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  dpb_slot_t   [NUM_SLOTS-1:0]               dpb,
    input  logic        [   SLOT_W-1:0]               cur_slot,
    input  logic        [          3:0]               log2_max_frame_num_minus4,
    input  logic        [         15:0]               frame_num,
    input  logic signed [    POC_W-1:0]               cur_poc,
    input  logic                                      is_b,
    input  logic        [          4:0]               num_l0,
    input  logic        [          4:0]               num_l1,
    input  logic                                      init_start,
    output logic                                      init_done,
    input  logic                                      mod_valid,
    input  logic                                      mod_list,
    input  logic        [          1:0]               mod_idc,
    input  logic        [         31:0]               mod_value,
    output logic                                      mod_ack,
    output logic                                      mod_err,
    input  logic                                      fin_start,
    output logic                                      fin_done,
    output list_entry_t [          1:0][LIST_LEN-1:0] lists,
    output logic                                      conceal_valid,
    output logic                                      ref_missing,
    output logic                                      busy
);

  localparam int unsigned KEY_W = 34;
  localparam int unsigned NUM_W = 18;
  localparam int unsigned TMP_LEN = LIST_LEN + 1;
  localparam logic [1:0] CLS_NONE = 2'd3;

  typedef enum logic [3:0] {
    L_IDLE,
    L_KEYS,
    L_RANK,
    L_SWAP,
    L_TRUNC,
    L_MOD_NOWRAP,
    L_MOD_TARGET,
    L_MOD_MATCH,
    L_MOD_POS,
    L_MOD_APPLY,
    L_FIN
  } state_e;

  state_e                                   state_q;
  logic        [NUM_SLOTS-1:0]              short_q;
  logic        [NUM_SLOTS-1:0]              long_q;
  logic        [NUM_SLOTS-1:0][  NUM_W-1:0] num_q;
  logic        [NUM_SLOTS-1:0][  KEY_W-1:0] key_q;
  logic        [NUM_SLOTS-1:0]              below_q;
  list_entry_t [          1:0][TMP_LEN-1:0] list_q;
  logic        [          5:0]              count_q;
  logic                                     list_sel_q;
  logic                                     best_found_q;
  logic        [         32:0]              best_dist_q;
  logic        [   SLOT_W-1:0]              best_slot_q;

  logic        [         31:0]              max_frame_num;
  assign max_frame_num = 32'd1 << (5'(log2_max_frame_num_minus4) + 5'd4);

  // ==========================================================================
  // Key pass, one slot a cycle over four stages
  // ==========================================================================
  logic                     k1_valid_q;
  logic        [SLOT_W-1:0] k1_slot_q;
  // Buffer addresses of the slot are carried along and dropped
  /* verilator lint_off UNUSEDSIGNAL */
  dpb_slot_t                k1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     k2_valid_q;
  logic        [SLOT_W-1:0] k2_slot_q;
  logic                     k2_short_q;
  logic                     k2_long_q;
  logic signed [ NUM_W-1:0] k2_num_q;
  logic signed [ POC_W-1:0] k2_poc_q;
  logic                     k3_valid_q;
  logic        [SLOT_W-1:0] k3_slot_q;
  logic                     k3_below_q;
  logic        [      32:0] k3_dist_q;
  logic signed [ KEY_W-1:0] k3_key_q;
  logic                     k1_ref;
  logic signed [ NUM_W-1:0] k1_num;
  logic signed [ POC_W-1:0] k1_poc;
  logic                     k3_is_ref;
  logic signed [      32:0] k2_up;
  logic signed [      32:0] k2_down;
  logic                     k2_below;

  assign k1_ref = k1_q.valid && (k1_q.ref_top || k1_q.ref_bottom) && (k1_slot_q != cur_slot);
  assign k1_num = (!k1_q.long_term && (k1_q.frame_num > frame_num)) ?
      NUM_W'(k1_q.frame_num) - NUM_W'(max_frame_num) : NUM_W'(k1_q.frame_num);
  assign k1_poc = (k1_q.poc_top < k1_q.poc_bottom) ? k1_q.poc_top : k1_q.poc_bottom;

  assign k2_up = 33'(k2_poc_q) - 33'(cur_poc);
  assign k2_down = 33'(cur_poc) - 33'(k2_poc_q);
  assign k2_below = k2_up[32];
  assign k3_is_ref = |((short_q | long_q) & (NUM_SLOTS'(1) << k3_slot_q));

  // ==========================================================================
  // Rank pass, one slot a cycle over three stages
  // ==========================================================================
  logic [NUM_SLOTS-1:0][1:0] cls;
  logic                      r1_valid_q;
  logic [   SLOT_W-1:0]      r1_slot_q;
  logic [          1:0]      r1_cls_q;
  logic [    KEY_W-1:0]      r1_key_q;
  logic                      r2_valid_q;
  logic [   SLOT_W-1:0]      r2_slot_q;
  logic [          1:0]      r2_cls_q;
  logic [NUM_SLOTS-1:0]      r2_before_q;
  logic [NUM_SLOTS-1:0]      ahead;
  logic [          4:0]      r2_rank;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (long_q[s]) cls[s] = is_b ? 2'd2 : 2'd1;
      else if (!short_q[s]) cls[s] = CLS_NONE;
      else if (!is_b) cls[s] = 2'd0;
      else cls[s] = (below_q[s] ^ list_sel_q) ? 2'd0 : 2'd1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ahead[s] = (cls[s] < r1_cls_q) ||
          ((cls[s] == r1_cls_q) && (($signed(key_q[s]) < $signed(r1_key_q)) ||
                                    ((key_q[s] == r1_key_q) && (SLOT_W'(s) < r1_slot_q))));
    end
  end

  always_comb begin
    r2_rank = '0;
    for (int s = 0; s < NUM_SLOTS; s++) r2_rank = r2_rank + 5'(r2_before_q[s]);
  end

  // ==========================================================================
  // Modification
  // ==========================================================================
  logic                                   m_list_q;
  logic        [          1:0]            m_idc_q;
  logic        [         31:0]            m_value_q;
  logic        [          1:0][NUM_W-1:0] pred_q;
  logic        [          1:0][      4:0] ref_idx_q;
  logic signed [    NUM_W-1:0]            m_nowrap_q;
  logic signed [    NUM_W-1:0]            m_target_q;
  logic                                   m_found_q;
  logic        [   SLOT_W-1:0]            m_slot_q;
  logic                                   m_long_q;
  logic        [          4:0]            m_pos_q;
  logic        [          4:0]            m_num;
  logic        [          4:0]            m_ref_idx;
  logic signed [    NUM_W-1:0]            m_step;
  logic signed [    NUM_W-1:0]            m_sub;
  logic signed [    NUM_W-1:0]            m_add;
  logic        [NUM_SLOTS-1:0]            m_hit;
  logic        [          4:0]            m_pos;
  list_entry_t [  TMP_LEN-1:0]            m_old;
  list_entry_t [  TMP_LEN-1:0]            m_new;

  assign m_num     = m_list_q ? num_l1 : num_l0;
  assign m_ref_idx = ref_idx_q[m_list_q];
  assign m_step    = NUM_W'(m_value_q) + NUM_W'(1);
  assign m_sub     = $signed(pred_q[m_list_q]) - m_step;
  assign m_add     = $signed(pred_q[m_list_q]) + m_step;
  assign m_old     = list_q[m_list_q];

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (m_idc_q == 2'd2)
        m_hit[s] = long_q[s] && (m_value_q[31:16] == '0) && (num_q[s] == NUM_W'(m_value_q));
      else m_hit[s] = short_q[s] && (num_q[s] == m_target_q);
    end
  end

  always_comb begin
    m_pos = m_num + 5'd1;
    for (int k = TMP_LEN - 1; k >= 0; k--) begin
      if ((5'(k) >= m_ref_idx) && (5'(k) <= m_num) && m_found_q && m_old[k].valid &&
          (m_old[k].slot == m_slot_q))
        m_pos = 5'(k);
    end
  end

  always_comb begin
    for (int k = 0; k < TMP_LEN; k++) begin
      if (5'(k) < m_ref_idx) m_new[k] = m_old[k];
      else if (5'(k) == m_ref_idx)
        m_new[k] = '{valid: m_found_q, slot: m_found_q ? m_slot_q : '0, long_term: m_long_q};
      else if (5'(k) <= m_pos_q) m_new[k] = m_old[(k==0)?0 : k-1];
      else m_new[k] = m_old[k];
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic      [       5:0] pass_q;
  logic      [SLOT_W-1:0] pass_index;
  dpb_slot_t              pass_slot;
  logic      [       1:0] pass_cls;
  logic      [ KEY_W-1:0] pass_key;
  logic                   lists_equal;
  assign pass_index = (pass_q < 6'(NUM_SLOTS)) ? pass_q[SLOT_W-1:0] : '0;

  always_comb begin
    pass_slot = '0;
    pass_cls  = CLS_NONE;
    pass_key  = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (pass_index == SLOT_W'(s)) begin
        pass_slot = dpb[s];
        pass_cls  = cls[s];
        pass_key  = key_q[s];
      end
    end
  end

  always_comb begin
    lists_equal = 1'b1;
    for (int k = 0; k < TMP_LEN; k++) begin
      if (list_q[0][k] != list_q[1][k]) lists_equal = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= L_IDLE;
      pass_q       <= '0;
      list_sel_q   <= 1'b0;
      list_q       <= '0;
      short_q      <= '0;
      long_q       <= '0;
      num_q        <= '0;
      key_q        <= '0;
      below_q      <= '0;
      count_q      <= '0;
      best_found_q <= 1'b0;
      best_dist_q  <= '0;
      best_slot_q  <= '0;
      k1_valid_q   <= 1'b0;
      k1_slot_q    <= '0;
      k1_q         <= '0;
      k2_valid_q   <= 1'b0;
      k2_slot_q    <= '0;
      k2_short_q   <= 1'b0;
      k2_long_q    <= 1'b0;
      k2_num_q     <= '0;
      k2_poc_q     <= '0;
      k3_valid_q   <= 1'b0;
      k3_slot_q    <= '0;
      k3_below_q   <= 1'b0;
      k3_dist_q    <= '0;
      k3_key_q     <= '0;
      r1_valid_q   <= 1'b0;
      r1_slot_q    <= '0;
      r1_cls_q     <= '0;
      r1_key_q     <= '0;
      r2_valid_q   <= 1'b0;
      r2_slot_q    <= '0;
      r2_cls_q     <= '0;
      r2_before_q  <= '0;
      m_list_q     <= 1'b0;
      m_idc_q      <= '0;
      m_value_q    <= '0;
      pred_q       <= '0;
      ref_idx_q    <= '0;
      m_nowrap_q   <= '0;
      m_target_q   <= '0;
      m_found_q    <= 1'b0;
      m_slot_q     <= '0;
      m_long_q     <= 1'b0;
      m_pos_q      <= '0;
      init_done    <= 1'b0;
      mod_ack      <= 1'b0;
      mod_err      <= 1'b0;
      fin_done     <= 1'b0;
      ref_missing  <= 1'b0;
    end else begin
      init_done  <= 1'b0;
      mod_ack    <= 1'b0;
      fin_done   <= 1'b0;

      // Key stage 1: slot fields
      k1_valid_q <= (state_q == L_KEYS) && (pass_q < 6'(NUM_SLOTS));
      k1_slot_q  <= SLOT_W'(pass_q);
      k1_q       <= pass_slot;

      // Key stage 2: class, PicNum and frame POC
      k2_valid_q <= k1_valid_q;
      k2_slot_q  <= k1_slot_q;
      k2_short_q <= k1_ref && !k1_q.long_term;
      k2_long_q  <= k1_ref && k1_q.long_term;
      k2_num_q   <= k1_num;
      k2_poc_q   <= k1_poc;

      // Key stage 3: sort key and POC distance
      k3_valid_q <= k2_valid_q;
      k3_slot_q  <= k2_slot_q;
      k3_below_q <= k2_below;
      k3_dist_q  <= k2_below ? k2_down : k2_up;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (k2_valid_q && (k2_slot_q == SLOT_W'(s))) begin
          short_q[s] <= k2_short_q;
          long_q[s]  <= k2_long_q;
          num_q[s]   <= k2_num_q;
        end
      end
      if (k2_long_q) k3_key_q <= KEY_W'(k2_num_q);
      else if (!is_b) k3_key_q <= -KEY_W'(k2_num_q);
      else k3_key_q <= k2_below ? -KEY_W'(k2_poc_q) : KEY_W'(k2_poc_q);

      // Key stage 4: store and track the concealment reference
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (k3_valid_q && (k3_slot_q == SLOT_W'(s))) begin
          key_q[s]   <= k3_key_q;
          below_q[s] <= k3_below_q;
        end
      end
      if (k3_valid_q) begin
        if (k3_is_ref && (!best_found_q || (k3_dist_q < best_dist_q))) begin
          best_found_q <= 1'b1;
          best_dist_q  <= k3_dist_q;
          best_slot_q  <= k3_slot_q;
        end
      end

      // Rank stage 1: the slot under test
      r1_valid_q <= (state_q == L_RANK) && (pass_q < 6'(NUM_SLOTS));
      r1_slot_q  <= SLOT_W'(pass_q);
      r1_cls_q   <= pass_cls;
      r1_key_q   <= pass_key;

      // Rank stage 2: comparisons against every slot
      r2_valid_q  <= r1_valid_q;
      r2_slot_q   <= r1_slot_q;
      r2_cls_q    <= r1_cls_q;
      r2_before_q <= ahead & ~(NUM_SLOTS'(1) << r1_slot_q);

      // Rank stage 3: place the slot at its rank
      for (int l = 0; l < 2; l++) begin
        for (int k = 0; k < TMP_LEN; k++) begin
          if (r2_valid_q && (r2_cls_q != CLS_NONE) && (l == int'(list_sel_q)) &&
              (r2_rank == 5'(k))) begin
            list_q[l][k] <= '{
                valid: 1'b1,
                slot: r2_slot_q,
                long_term: |(long_q & (NUM_SLOTS'(1) << r2_slot_q))
            };
          end
        end
      end

      case (state_q)
        L_IDLE: begin
          if (init_start) begin
            state_q      <= L_KEYS;
            pass_q       <= '0;
            list_q       <= '0;
            best_found_q <= 1'b0;
            best_slot_q  <= '0;
            ref_missing  <= 1'b0;
            list_sel_q   <= 1'b0;
            pred_q       <= {2{NUM_W'(frame_num)}};
            ref_idx_q    <= '0;
          end else if (mod_valid) begin
            m_list_q  <= mod_list;
            m_idc_q   <= mod_idc;
            m_value_q <= mod_value;
            state_q   <= L_MOD_NOWRAP;
          end else if (fin_start) begin
            state_q <= L_FIN;
          end
        end

        L_KEYS: begin
          pass_q <= pass_q + 6'd1;
          if (pass_q == 6'(NUM_SLOTS + 3)) begin
            pass_q  <= '0;
            count_q <= 6'($countones(short_q | long_q));
            state_q <= L_RANK;
          end
        end

        L_RANK: begin
          pass_q <= pass_q + 6'd1;
          if (pass_q == 6'(NUM_SLOTS + 2)) begin
            pass_q <= '0;
            if (is_b && !list_sel_q) begin
              list_sel_q <= 1'b1;
            end else begin
              state_q <= is_b ? L_SWAP : L_TRUNC;
            end
          end
        end

        L_SWAP: begin
          if ((count_q > 6'd1) && lists_equal) begin
            list_q[1][0] <= list_q[1][1];
            list_q[1][1] <= list_q[1][0];
          end
          state_q <= L_TRUNC;
        end

        L_TRUNC: begin
          for (int k = 0; k < TMP_LEN; k++) begin
            if (5'(k) > num_l0) list_q[0][k] <= '0;
            if (!is_b || (5'(k) > num_l1)) list_q[1][k] <= '0;
          end
          init_done <= 1'b1;
          state_q   <= L_IDLE;
        end

        // picNumLXNoWrap
        L_MOD_NOWRAP: begin
          if ((m_idc_q == 2'd2) || (m_value_q >= max_frame_num) || (m_ref_idx > m_num)) begin
            state_q <= L_MOD_MATCH;
          end else begin
            if (m_idc_q == 2'd0)
              m_nowrap_q <= m_sub[NUM_W-1] ? m_sub + NUM_W'(max_frame_num) : m_sub;
            else
              m_nowrap_q <= (m_add >= $signed(
                  NUM_W'(max_frame_num)
              )) ? m_add - NUM_W'(max_frame_num) : m_add;
            state_q <= L_MOD_TARGET;
          end
        end

        // picNumLX
        L_MOD_TARGET: begin
          for (int l = 0; l < 2; l++) begin
            if (l == int'(m_list_q)) pred_q[l] <= m_nowrap_q;
          end
          m_target_q <= (m_nowrap_q > $signed(
              {2'b00, frame_num}
          )) ? m_nowrap_q - NUM_W'(max_frame_num) : m_nowrap_q;
          state_q <= L_MOD_MATCH;
        end

        L_MOD_MATCH: begin
          m_found_q <= (m_hit != '0);
          m_slot_q  <= '0;
          for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
            if (m_hit[s]) m_slot_q <= SLOT_W'(s);
          end
          m_long_q <= (m_idc_q == 2'd2);
          if ((m_idc_q != 2'd2 && m_value_q >= max_frame_num) || (m_ref_idx > m_num)) begin
            mod_err <= 1'b1;
            mod_ack <= 1'b1;
            state_q <= L_IDLE;
          end else begin
            mod_err <= 1'b0;
            state_q <= L_MOD_POS;
          end
        end

        L_MOD_POS: begin
          m_pos_q <= m_pos;
          state_q <= L_MOD_APPLY;
        end

        L_MOD_APPLY: begin
          for (int l = 0; l < 2; l++) begin
            if (l == int'(m_list_q)) begin
              list_q[l]    <= m_new;
              ref_idx_q[l] <= m_ref_idx + 5'd1;
            end
          end
          mod_ack <= 1'b1;
          state_q <= L_IDLE;
        end

        L_FIN: begin
          for (int l = 0; l < 2; l++) begin
            for (int k = 0; k < LIST_LEN; k++) begin
              if (((l == 0) || is_b) && (5'(k) <= (l == 0 ? num_l0 : num_l1)) &&
                  !list_q[l][k].valid) begin
                list_q[l][k].slot      <= best_slot_q;
                list_q[l][k].long_term <= 1'b0;
                ref_missing            <= 1'b1;
              end
            end
          end
          fin_done <= 1'b1;
          state_q  <= L_IDLE;
        end

        default: state_q <= L_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < LIST_LEN; k++) lists[l][k] = list_q[l][k];
    end
  end

  assign conceal_valid = best_found_q;
  assign busy          = (state_q != L_IDLE);

endmodule
