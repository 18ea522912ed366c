// ============================================================================
// ids_bsr_hdr.sv : slice header parse from first_mb_in_slice on
// ============================================================================

module ids_bsr_hdr
  import ids_pkg::*;
  import ids_bsr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic        [        1:0] nal_ref_idc,
    input  logic                      idr,
    // Only the slice header fields of the parameter block are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_params_t               params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [MB_ADDR_W:0] pic_size_mbs,
    output logic                      done,
    output logic                      parsed,
    output err_vec_t                  err,

    // Element reader
    output logic            rd_req,
    output rd_kind_e        rd_kind,
    output logic     [ 5:0] rd_bits,
    input  logic            rd_ack,
    input  logic     [31:0] rd_value,
    input  logic            rd_err_trunc,
    input  logic            rd_err_code,

    // POC
    output logic               poc_start,
    input  logic               poc_busy,
    input  logic               poc_done,
    output logic        [15:0] poc_lsb,
    output logic signed [31:0] delta_bottom,
    output logic signed [31:0] delta0,
    output logic signed [31:0] delta1,

    // Lists
    output logic        init_start,
    input  logic        init_done,
    output logic        mod_valid,
    output logic        mod_list,
    output logic [ 1:0] mod_idc,
    output logic [31:0] mod_value,
    input  logic        mod_ack,
    input  logic        mod_err,
    output logic        fin_start,
    input  logic        fin_done,
    input  logic        list_busy,

    // Weights
    output logic pwt_start,
    input  logic pwt_busy,
    input  logic pwt_done,
    input  logic pwt_err_syntax,
    input  logic pwt_err_trunc,

    // Parsed fields
    output logic         [ MB_ADDR_W-1:0]       first_mb,
    output slice_type_e                         slice_type,
    output logic         [          15:0]       frame_num,
    output logic                                direct_spatial,
    output logic         [           4:0]       num_l0,
    output logic         [           4:0]       num_l1,
    output logic         [           1:0]       cabac_init_idc,
    output logic         [           5:0]       slice_qp,
    output logic         [           1:0]       disable_deblocking_idc,
    output logic signed  [           4:0]       filter_offset_a,
    output logic signed  [           4:0]       filter_offset_b,
    output weight_mode_e                        weight_mode,
    output logic         [           3:0]       marking_flags,
    output logic         [           3:0]       mmco_count,
    output logic         [MMCO_SLOTS-1:0][ 2:0] mmco_op,
    output logic         [MMCO_SLOTS-1:0][31:0] mmco_arg0,
    output logic         [MMCO_SLOTS-1:0][ 7:0] mmco_arg1
);

  typedef enum logic [5:0] {
    H_IDLE,
    H_FIRST_MB,
    H_SLICE_TYPE,
    H_PPS_ID,
    H_FRAME_NUM,
    H_FIELD_PIC,
    H_IDR_ID,
    H_POC_LSB,
    H_DELTA_BOTTOM,
    H_DELTA0,
    H_DELTA1,
    H_REDUNDANT,
    H_POC_START,
    H_DIRECT,
    H_OVERRIDE,
    H_NUM_L0,
    H_NUM_L1,
    H_LIST_WAIT,
    H_LIST_INIT,
    H_MOD_FLAG,
    H_MOD_IDC,
    H_MOD_VALUE,
    H_MOD_APPLY,
    H_LIST_FIN,
    H_PWT,
    H_NO_OUTPUT,
    H_LONG_TERM,
    H_ADAPTIVE,
    H_MMCO,
    H_MMCO_ARG0,
    H_MMCO_ARG1,
    H_CABAC_INIT,
    H_QP_DELTA,
    H_DBF_IDC,
    H_ALPHA,
    H_BETA,
    H_FINISH,
    H_ABORT,
    H_DONE
  } state_e;

  localparam int unsigned MARK_NO_OUTPUT = 0;
  localparam int unsigned MARK_LONG_TERM = 1;
  localparam int unsigned MARK_ADAPTIVE = 2;
  localparam int unsigned MARK_OVERFLOW = 3;

  state_e             state_q;
  logic               is_p;
  logic               is_b;
  logic               is_i;
  logic               explicit_wp;
  logic               poc_ready_q;
  logic               mod_list_q;
  logic        [ 2:0] mmco_cur_q;
  logic               rd_error;
  logic        [32:0] first_mb_scaled;
  logic signed [31:0] qp_sum;
  logic signed [31:0] value_s;

  assign is_p = (slice_type == SLICE_P);
  assign is_b = (slice_type == SLICE_B);
  assign is_i = (slice_type == SLICE_I);
  assign explicit_wp = (is_p && params.weighted_pred) || (is_b && params.weighted_bipred_idc == 2'd1);
  assign rd_error = rd_ack && (rd_err_trunc || rd_err_code);
  assign value_s = $signed(rd_value);
  assign qp_sum = 32'sd26 + 32'(params.pic_init_qp_minus26) + value_s;
  assign first_mb_scaled = params.mbaff ? {rd_value, 1'b0} : {1'b0, rd_value};

  // ==========================================================================
  // Element order
  // ==========================================================================
  function automatic state_e after_marking();
    return (params.entropy_coding_mode && !is_i) ? H_CABAC_INIT : H_QP_DELTA;
  endfunction

  function automatic state_e after_weights();
    if (nal_ref_idc == 2'd0) return after_marking();
    return idr ? H_NO_OUTPUT : H_ADAPTIVE;
  endfunction

  function automatic state_e after_lists();
    return explicit_wp ? H_PWT : after_weights();
  endfunction

  function automatic state_e after_poc();
    return params.redundant_pic_cnt_present ? H_REDUNDANT : H_POC_START;
  endfunction

  function automatic state_e after_idr();
    if (params.poc_type == 2'd0) return H_POC_LSB;
    if (params.poc_type == 2'd1 && !params.delta_poc_always_zero) return H_DELTA0;
    return after_poc();
  endfunction

  function automatic state_e after_field();
    return idr ? H_IDR_ID : after_idr();
  endfunction

  function automatic state_e after_mmco_op(input logic [2:0] op);
    case (op)
      3'd1, 3'd2, 3'd3: return H_MMCO_ARG0;
      3'd4, 3'd6:       return H_MMCO_ARG1;
      default:          return H_MMCO;
    endcase
  endfunction

  // ==========================================================================
  // Reader requests
  // ==========================================================================
  always_comb begin
    rd_req  = 1'b1;
    rd_kind = RD_UE;
    rd_bits = 6'd0;
    case (state_q)
      H_FRAME_NUM: begin
        rd_kind = RD_U;
        rd_bits = 6'(params.log2_max_frame_num_minus4) + 6'd4;
      end
      H_POC_LSB: begin
        rd_kind = RD_U;
        rd_bits = 6'(params.log2_max_poc_lsb_minus4) + 6'd4;
      end
      H_FIELD_PIC, H_DIRECT, H_OVERRIDE, H_MOD_FLAG, H_NO_OUTPUT, H_LONG_TERM, H_ADAPTIVE: begin
        rd_kind = RD_U;
        rd_bits = 6'd1;
      end
      H_DELTA_BOTTOM, H_DELTA0, H_DELTA1, H_QP_DELTA, H_ALPHA, H_BETA: rd_kind = RD_SE;
      H_FIRST_MB, H_SLICE_TYPE, H_PPS_ID, H_IDR_ID, H_REDUNDANT, H_NUM_L0, H_NUM_L1, H_MOD_IDC,
      H_MOD_VALUE, H_MMCO, H_MMCO_ARG0, H_MMCO_ARG1, H_CABAC_INIT, H_DBF_IDC:
      rd_kind = RD_UE;
      default: rd_req = 1'b0;
    endcase
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q                <= H_IDLE;
      done                   <= 1'b0;
      parsed                 <= 1'b0;
      err                    <= '0;
      poc_start              <= 1'b0;
      poc_ready_q            <= 1'b0;
      poc_lsb                <= '0;
      delta_bottom           <= '0;
      delta0                 <= '0;
      delta1                 <= '0;
      init_start             <= 1'b0;
      mod_valid              <= 1'b0;
      mod_list               <= 1'b0;
      mod_idc                <= '0;
      mod_value              <= '0;
      mod_list_q             <= 1'b0;
      fin_start              <= 1'b0;
      pwt_start              <= 1'b0;
      first_mb               <= '0;
      slice_type             <= SLICE_I;
      frame_num              <= '0;
      direct_spatial         <= 1'b0;
      num_l0                 <= '0;
      num_l1                 <= '0;
      cabac_init_idc         <= '0;
      slice_qp               <= '0;
      disable_deblocking_idc <= '0;
      filter_offset_a        <= '0;
      filter_offset_b        <= '0;
      marking_flags          <= '0;
      mmco_count             <= '0;
      mmco_op                <= '0;
      mmco_arg0              <= '0;
      mmco_arg1              <= '0;
      mmco_cur_q             <= '0;
    end else begin
      done       <= 1'b0;
      poc_start  <= 1'b0;
      init_start <= 1'b0;
      mod_valid  <= 1'b0;
      fin_start  <= 1'b0;
      pwt_start  <= 1'b0;
      if (poc_done) poc_ready_q <= 1'b1;

      if (rd_req && rd_error) begin
        err[ERR_TRUNC]  <= rd_err_trunc;
        err[ERR_SYNTAX] <= rd_err_code && !rd_err_trunc;
        state_q         <= H_ABORT;
      end else begin
        case (state_q)
          H_IDLE: begin
            if (start) begin
              state_q                <= H_FIRST_MB;
              parsed                 <= 1'b0;
              err                    <= '0;
              poc_ready_q            <= 1'b0;
              poc_lsb                <= '0;
              delta_bottom           <= '0;
              delta0                 <= '0;
              delta1                 <= '0;
              direct_spatial         <= 1'b0;
              num_l0                 <= '0;
              num_l1                 <= '0;
              cabac_init_idc         <= '0;
              disable_deblocking_idc <= '0;
              filter_offset_a        <= '0;
              filter_offset_b        <= '0;
              marking_flags          <= '0;
              mmco_count             <= '0;
              mmco_op                <= '0;
              mmco_arg0              <= '0;
              mmco_arg1              <= '0;
            end
          end

          H_FIRST_MB: begin
            if (rd_ack) begin
              first_mb <= MB_ADDR_W'(first_mb_scaled);
              if (first_mb_scaled >= 33'(pic_size_mbs)) begin
                err[ERR_SLICE_DROP] <= 1'b1;
                state_q             <= H_ABORT;
              end else begin
                state_q <= H_SLICE_TYPE;
              end
            end
          end

          H_SLICE_TYPE: begin
            if (rd_ack) begin
              case ((rd_value >= 32'd5) ? rd_value - 32'd5 : rd_value)
                32'd0:   slice_type <= SLICE_P;
                32'd1:   slice_type <= SLICE_B;
                default: slice_type <= SLICE_I;
              endcase
              if (rd_value > 32'd9) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else if (rd_value == 32'd3 || rd_value == 32'd4 || rd_value == 32'd8 ||
                           rd_value == 32'd9) begin
                err[ERR_UNSUPPORTED] <= 1'b1;
                state_q              <= H_ABORT;
              end else begin
                state_q <= H_PPS_ID;
              end
            end
          end

          H_PPS_ID: begin
            if (rd_ack) begin
              if (rd_value > 32'd255) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= H_FRAME_NUM;
              end
            end
          end

          H_FRAME_NUM: begin
            if (rd_ack) begin
              frame_num <= rd_value[15:0];
              state_q   <= !params.frame_mbs_only ? H_FIELD_PIC : after_field();
            end
          end

          H_FIELD_PIC: begin
            if (rd_ack) begin
              if (rd_value[0]) begin
                err[ERR_UNSUPPORTED] <= 1'b1;
                state_q              <= H_ABORT;
              end else begin
                state_q <= after_field();
              end
            end
          end

          H_IDR_ID: begin
            if (rd_ack) begin
              if (rd_value > 32'd65535) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= after_idr();
              end
            end
          end

          H_POC_LSB: begin
            if (rd_ack) begin
              poc_lsb <= rd_value[15:0];
              state_q <= params.bottom_field_pic_order_present ? H_DELTA_BOTTOM : after_poc();
            end
          end

          H_DELTA_BOTTOM: begin
            if (rd_ack) begin
              delta_bottom <= value_s;
              state_q      <= after_poc();
            end
          end

          H_DELTA0: begin
            if (rd_ack) begin
              delta0  <= value_s;
              state_q <= params.bottom_field_pic_order_present ? H_DELTA1 : after_poc();
            end
          end

          H_DELTA1: begin
            if (rd_ack) begin
              delta1  <= value_s;
              state_q <= after_poc();
            end
          end

          H_REDUNDANT: begin
            if (rd_ack) begin
              if (rd_value > 32'd127) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else if (rd_value != '0) begin
                state_q <= H_ABORT;
              end else begin
                state_q <= H_POC_START;
              end
            end
          end

          H_POC_START: begin
            poc_start <= 1'b1;
            num_l0    <= is_i ? 5'd0 : params.num_ref_idx_l0_default_minus1;
            num_l1    <= is_b ? params.num_ref_idx_l1_default_minus1 : 5'd0;
            if (is_b) state_q <= H_DIRECT;
            else if (is_p) state_q <= H_OVERRIDE;
            else state_q <= after_lists();
          end

          H_DIRECT: begin
            if (rd_ack) begin
              direct_spatial <= rd_value[0];
              state_q        <= H_OVERRIDE;
            end
          end

          H_OVERRIDE: begin
            if (rd_ack) state_q <= rd_value[0] ? H_NUM_L0 : H_LIST_WAIT;
          end

          H_NUM_L0: begin
            if (rd_ack) begin
              num_l0  <= (rd_value > 32'd15) ? 5'd16 : rd_value[4:0];
              state_q <= is_b ? H_NUM_L1 : H_LIST_WAIT;
            end
          end

          H_NUM_L1: begin
            if (rd_ack) begin
              num_l1  <= (rd_value > 32'd15) ? 5'd16 : rd_value[4:0];
              state_q <= H_LIST_WAIT;
            end
          end

          H_LIST_WAIT: begin
            if ((num_l0 > 5'd15) || (num_l1 > 5'd15)) begin
              err[ERR_SYNTAX] <= 1'b1;
              state_q         <= H_ABORT;
            end else if (poc_ready_q) begin
              init_start <= 1'b1;
              mod_list_q <= 1'b0;
              state_q    <= H_LIST_INIT;
            end
          end

          H_LIST_INIT: begin
            if (init_done) state_q <= H_MOD_FLAG;
          end

          H_MOD_FLAG: begin
            if (rd_ack) begin
              if (rd_value[0]) begin
                state_q <= H_MOD_IDC;
              end else if (is_b && !mod_list_q) begin
                mod_list_q <= 1'b1;
                state_q    <= H_MOD_FLAG;
              end else begin
                fin_start <= 1'b1;
                state_q   <= H_LIST_FIN;
              end
            end
          end

          H_MOD_IDC: begin
            if (rd_ack) begin
              mod_idc <= rd_value[1:0];
              if (rd_value > 32'd3) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else if (rd_value != 32'd3) begin
                state_q <= H_MOD_VALUE;
              end else if (is_b && !mod_list_q) begin
                mod_list_q <= 1'b1;
                state_q    <= H_MOD_FLAG;
              end else begin
                fin_start <= 1'b1;
                state_q   <= H_LIST_FIN;
              end
            end
          end

          H_MOD_VALUE: begin
            if (rd_ack) begin
              mod_valid <= 1'b1;
              mod_list  <= mod_list_q;
              mod_value <= rd_value;
              state_q   <= H_MOD_APPLY;
            end
          end

          H_MOD_APPLY: begin
            if (mod_ack) begin
              if (mod_err) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= H_MOD_IDC;
              end
            end
          end

          H_LIST_FIN: begin
            if (fin_done) begin
              if (explicit_wp) begin
                pwt_start <= 1'b1;
                state_q   <= H_PWT;
              end else begin
                state_q <= after_weights();
              end
            end
          end

          H_PWT: begin
            if (pwt_done) begin
              if (pwt_err_syntax || pwt_err_trunc) begin
                err[ERR_SYNTAX] <= pwt_err_syntax && !pwt_err_trunc;
                err[ERR_TRUNC]  <= pwt_err_trunc;
                state_q         <= H_ABORT;
              end else begin
                state_q <= after_weights();
              end
            end
          end

          H_NO_OUTPUT: begin
            if (rd_ack) begin
              marking_flags[MARK_NO_OUTPUT] <= rd_value[0];
              state_q                       <= H_LONG_TERM;
            end
          end

          H_LONG_TERM: begin
            if (rd_ack) begin
              marking_flags[MARK_LONG_TERM] <= rd_value[0];
              state_q                       <= after_marking();
            end
          end

          H_ADAPTIVE: begin
            if (rd_ack) begin
              marking_flags[MARK_ADAPTIVE] <= rd_value[0];
              state_q                      <= rd_value[0] ? H_MMCO : after_marking();
            end
          end

          // Operations past the twelfth are parsed and only counted
          H_MMCO: begin
            if (rd_ack) begin
              mmco_cur_q <= rd_value[2:0];
              if (rd_value > 32'd6) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else if (rd_value == '0) begin
                state_q <= after_marking();
              end else begin
                if (mmco_count < 4'(MMCO_SLOTS)) begin
                  for (int k = 0; k < MMCO_SLOTS; k++) begin
                    if (mmco_count == 4'(k)) mmco_op[k] <= rd_value[2:0];
                  end
                  mmco_count <= mmco_count + 4'd1;
                end else begin
                  marking_flags[MARK_OVERFLOW] <= 1'b1;
                end
                state_q <= after_mmco_op(rd_value[2:0]);
              end
            end
          end

          H_MMCO_ARG0: begin
            if (rd_ack) begin
              for (int k = 0; k < MMCO_SLOTS; k++) begin
                if (!marking_flags[MARK_OVERFLOW] && (mmco_count == 4'(k + 1)))
                  mmco_arg0[k] <= rd_value;
              end
              state_q <= (mmco_cur_q == 3'd3) ? H_MMCO_ARG1 : H_MMCO;
            end
          end

          H_MMCO_ARG1: begin
            if (rd_ack) begin
              for (int k = 0; k < MMCO_SLOTS; k++) begin
                if (!marking_flags[MARK_OVERFLOW] && (mmco_count == 4'(k + 1)))
                  mmco_arg1[k] <= rd_value[7:0];
              end
              if (rd_value > 32'd255) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= H_MMCO;
              end
            end
          end

          H_CABAC_INIT: begin
            if (rd_ack) begin
              cabac_init_idc <= rd_value[1:0];
              if (rd_value > 32'd2) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= H_QP_DELTA;
              end
            end
          end

          H_QP_DELTA: begin
            if (rd_ack) begin
              slice_qp <= qp_sum[5:0];
              if (qp_sum < 32'sd0 || qp_sum > 32'sd51) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= params.deblocking_filter_control_present ? H_DBF_IDC : H_FINISH;
              end
            end
          end

          H_DBF_IDC: begin
            if (rd_ack) begin
              disable_deblocking_idc <= rd_value[1:0];
              if (rd_value > 32'd2) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= (rd_value == 32'd1) ? H_FINISH : H_ALPHA;
              end
            end
          end

          H_ALPHA, H_BETA: begin
            if (rd_ack) begin
              if (state_q == H_ALPHA) filter_offset_a <= 5'(value_s <<< 1);
              else filter_offset_b <= 5'(value_s <<< 1);
              if (value_s < -32'sd6 || value_s > 32'sd6) begin
                err[ERR_SYNTAX] <= 1'b1;
                state_q         <= H_ABORT;
              end else begin
                state_q <= (state_q == H_ALPHA) ? H_BETA : H_FINISH;
              end
            end
          end

          H_FINISH: begin
            if (poc_ready_q && !poc_busy) begin
              parsed  <= 1'b1;
              state_q <= H_DONE;
            end
          end

          // POC may wait on a table read, and it must finish before the next slice
          H_ABORT: begin
            if (!poc_busy && !list_busy && !pwt_busy) state_q <= H_DONE;
          end

          H_DONE: begin
            done    <= 1'b1;
            state_q <= H_IDLE;
          end

          default: state_q <= H_IDLE;
        endcase
      end
    end
  end

  assign weight_mode = explicit_wp ? WEIGHT_EXPLICIT :
      (is_b && params.weighted_bipred_idc == 2'd2) ? WEIGHT_IMPLICIT : WEIGHT_NONE;

endmodule
