// ============================================================================
// ids_bsr_pwt.sv : pred_weight_table parse and weight store
// ============================================================================

module ids_bsr_pwt
  import ids_pkg::*;
  import ids_bsr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          is_b,
    input  logic     [ 4:0]               num_l0,
    input  logic     [ 4:0]               num_l1,
    output logic                          busy,
    output logic                          done,
    output logic                          err_syntax,
    output logic                          err_trunc,
    output logic                          rd_req,
    output rd_kind_e                      rd_kind,
    output logic     [ 5:0]               rd_bits,
    input  logic                          rd_ack,
    input  logic     [31:0]               rd_value,
    input  logic                          rd_err_trunc,
    input  logic                          rd_err_code,
    output logic     [ 2:0]               luma_log2_wd,
    output logic     [ 2:0]               chroma_log2_wd,
    output weight_t  [ 1:0][LIST_LEN-1:0] weights
);

  typedef enum logic [3:0] {
    T_IDLE,
    T_LUMA_DENOM,
    T_CHROMA_DENOM,
    T_LUMA_FLAG,
    T_LUMA_WEIGHT,
    T_LUMA_OFFSET,
    T_CHROMA_FLAG,
    T_CHROMA_VALUE,
    T_DONE
  } state_e;

  state_e                       state_q;
  logic                         list_q;
  logic        [LIST_IDX_W-1:0] index_q;
  logic        [           1:0] comp_q;
  logic                         value_ok;
  logic                         last_entry;
  logic signed [           8:0] luma_default;
  logic signed [           8:0] chroma_default;

  assign value_ok       = ($signed(rd_value) >= -32'sd128) && ($signed(rd_value) <= 32'sd127);
  assign last_entry     = (5'(index_q) == (list_q ? num_l1 : num_l0));
  assign luma_default   = 9'sd1 <<< luma_log2_wd;
  assign chroma_default = 9'sd1 <<< chroma_log2_wd;
  assign busy           = (state_q != T_IDLE);

  always_comb begin
    rd_req  = 1'b0;
    rd_kind = RD_SE;
    rd_bits = 6'd0;
    case (state_q)
      T_LUMA_DENOM, T_CHROMA_DENOM: begin
        rd_req  = 1'b1;
        rd_kind = RD_UE;
      end
      T_LUMA_FLAG, T_CHROMA_FLAG: begin
        rd_req  = 1'b1;
        rd_kind = RD_U;
        rd_bits = 6'd1;
      end
      T_LUMA_WEIGHT, T_LUMA_OFFSET, T_CHROMA_VALUE: begin
        rd_req  = 1'b1;
        rd_kind = RD_SE;
      end
      default: rd_req = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= T_IDLE;
      list_q         <= 1'b0;
      index_q        <= '0;
      comp_q         <= '0;
      done           <= 1'b0;
      err_syntax     <= 1'b0;
      err_trunc      <= 1'b0;
      luma_log2_wd   <= '0;
      chroma_log2_wd <= '0;
    end else begin
      done <= 1'b0;
      if (busy && rd_ack && (rd_err_trunc || rd_err_code)) begin
        err_trunc  <= rd_err_trunc;
        err_syntax <= rd_err_code;
        state_q    <= T_DONE;
      end else begin
        case (state_q)
          T_IDLE: begin
            if (start) begin
              state_q    <= T_LUMA_DENOM;
              list_q     <= 1'b0;
              index_q    <= '0;
              err_syntax <= 1'b0;
              err_trunc  <= 1'b0;
            end
          end

          T_LUMA_DENOM: begin
            if (rd_ack) begin
              luma_log2_wd <= rd_value[2:0];
              if (rd_value > 32'd7) begin
                err_syntax <= 1'b1;
                state_q    <= T_DONE;
              end else begin
                state_q <= T_CHROMA_DENOM;
              end
            end
          end

          T_CHROMA_DENOM: begin
            if (rd_ack) begin
              chroma_log2_wd <= rd_value[2:0];
              if (rd_value > 32'd7) begin
                err_syntax <= 1'b1;
                state_q    <= T_DONE;
              end else begin
                state_q <= T_LUMA_FLAG;
              end
            end
          end

          T_LUMA_FLAG: begin
            if (rd_ack) begin
              state_q <= rd_value[0] ? T_LUMA_WEIGHT : T_CHROMA_FLAG;
            end
          end

          T_LUMA_WEIGHT: begin
            if (rd_ack) begin
              state_q <= value_ok ? T_LUMA_OFFSET : T_DONE;
              err_syntax <= !value_ok;
            end
          end

          T_LUMA_OFFSET: begin
            if (rd_ack) begin
              state_q <= value_ok ? T_CHROMA_FLAG : T_DONE;
              err_syntax <= !value_ok;
            end
          end

          T_CHROMA_FLAG: begin
            if (rd_ack) begin
              comp_q <= '0;
              if (rd_value[0]) begin
                state_q <= T_CHROMA_VALUE;
              end else if (last_entry) begin
                index_q <= '0;
                list_q  <= 1'b1;
                state_q <= (is_b && !list_q) ? T_LUMA_FLAG : T_DONE;
              end else begin
                index_q <= index_q + 1'b1;
                state_q <= T_LUMA_FLAG;
              end
            end
          end

          T_CHROMA_VALUE: begin
            if (rd_ack) begin
              comp_q <= comp_q + 2'd1;
              if (!value_ok) begin
                err_syntax <= 1'b1;
                state_q    <= T_DONE;
              end else if (comp_q != 2'd3) begin
                state_q <= T_CHROMA_VALUE;
              end else if (last_entry) begin
                index_q <= '0;
                list_q  <= 1'b1;
                state_q <= (is_b && !list_q) ? T_LUMA_FLAG : T_DONE;
              end else begin
                index_q <= index_q + 1'b1;
                state_q <= T_LUMA_FLAG;
              end
            end
          end

          T_DONE: begin
            done    <= 1'b1;
            state_q <= T_IDLE;
          end

          default: state_q <= T_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Weight store
  // ==========================================================================
  logic write_ok;
  assign write_ok = busy && rd_ack && !rd_err_trunc && !rd_err_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weights <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        for (int k = 0; k < LIST_LEN; k++) begin
          if (write_ok && (l == int'(list_q)) && (k == int'(index_q))) begin
            case (state_q)
              T_LUMA_FLAG: begin
                weights[l][k].luma_weight <= luma_default;
                weights[l][k].luma_offset <= '0;
              end
              T_LUMA_WEIGHT: weights[l][k].luma_weight <= 9'(rd_value);
              T_LUMA_OFFSET: weights[l][k].luma_offset <= 8'(rd_value);
              T_CHROMA_FLAG: begin
                weights[l][k].cb_weight <= chroma_default;
                weights[l][k].cb_offset <= '0;
                weights[l][k].cr_weight <= chroma_default;
                weights[l][k].cr_offset <= '0;
              end
              T_CHROMA_VALUE: begin
                case (comp_q)
                  2'd0:    weights[l][k].cb_weight <= 9'(rd_value);
                  2'd1:    weights[l][k].cb_offset <= 8'(rd_value);
                  2'd2:    weights[l][k].cr_weight <= 9'(rd_value);
                  default: weights[l][k].cr_offset <= 8'(rd_value);
                endcase
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

endmodule
