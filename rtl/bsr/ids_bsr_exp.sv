// ============================================================================
// ids_bsr_exp.sv : fixed-length and Exp-Golomb element reader
// ============================================================================

module ids_bsr_exp
  import ids_pkg::*;
  import ids_bsr_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            req,
    input  rd_kind_e        req_kind,
    input  logic     [ 5:0] req_bits,
    output logic            ack,
    output logic     [31:0] value,
    output logic            err_trunc,
    output logic            err_code,
    input  logic     [31:0] head,
    input  logic            window_valid,
    input  logic     [ 6:0] avail,
    output logic            advance,
    output logic     [ 5:0] advance_len
);

  typedef enum logic [1:0] {
    X_IDLE,
    X_PREFIX,
    X_SUFFIX,
    X_ACK
  } state_e;

  state_e          state_q;
  rd_kind_e        kind_q;
  logic     [ 5:0] zeros_q;
  logic            trunc_q;
  logic     [ 5:0] leading;
  logic     [31:0] field;
  logic     [ 5:0] field_bits;
  logic     [31:0] code_num;
  logic            step_trunc;

  // Leading zeros of the next 32 bits, 32 when all are zero
  always_comb begin
    leading = 6'd32;
    for (int b = 0; b < 32; b++) begin
      if (head[b]) leading = 6'(31 - b);
    end
  end

  assign field_bits = (state_q == X_IDLE) ? req_bits : zeros_q;
  assign field      = (field_bits == '0) ? '0 : (head >> (6'd32 - field_bits));
  assign code_num   = ((32'd1 << zeros_q) - 32'd1) + field;

  // ==========================================================================
  // Window advance
  // ==========================================================================
  always_comb begin
    advance     = 1'b0;
    advance_len = '0;
    case (state_q)
      X_IDLE: begin
        advance     = req && window_valid && (req_kind == RD_U) && (req_bits != '0);
        advance_len = req_bits;
      end
      X_PREFIX: begin
        advance     = window_valid;
        advance_len = zeros_q + 6'd1;
      end
      X_SUFFIX: begin
        advance     = window_valid && (zeros_q != '0);
        advance_len = zeros_q;
      end
      default: ;
    endcase
  end

  assign step_trunc = advance && (7'(advance_len) > avail);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= X_IDLE;
      kind_q    <= RD_U;
      zeros_q   <= '0;
      trunc_q   <= 1'b0;
      ack       <= 1'b0;
      value     <= '0;
      err_trunc <= 1'b0;
      err_code  <= 1'b0;
    end else begin
      ack <= 1'b0;
      case (state_q)
        X_IDLE: begin
          if (req && window_valid) begin
            kind_q   <= req_kind;
            trunc_q  <= 1'b0;
            err_code <= 1'b0;
            if (req_kind == RD_U) begin
              value     <= field;
              err_trunc <= step_trunc;
              ack       <= 1'b1;
              state_q   <= X_ACK;
            end else if (leading == 6'd32) begin
              value     <= '0;
              err_code  <= 1'b1;
              err_trunc <= (avail < 7'd33);
              ack       <= 1'b1;
              state_q   <= X_ACK;
            end else begin
              zeros_q <= leading;
              state_q <= X_PREFIX;
            end
          end
        end

        X_PREFIX: begin
          if (window_valid) begin
            trunc_q <= step_trunc;
            state_q <= X_SUFFIX;
          end
        end

        X_SUFFIX: begin
          if (window_valid) begin
            err_trunc <= trunc_q || step_trunc;
            if (kind_q == RD_SE) begin
              value <= code_num[0] ? 32'((33'(code_num) + 33'd1) >> 1) : -(code_num >> 1);
            end else begin
              value <= code_num;
            end
            ack     <= 1'b1;
            state_q <= X_ACK;
          end
        end

        X_ACK: state_q <= X_IDLE;

        default: state_q <= X_IDLE;
      endcase
    end
  end

endmodule
