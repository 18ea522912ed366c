// ============================================================================
// ids_bsr_poc.sv : picture order count of the current frame
// ============================================================================

module ids_bsr_poc
  import ids_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    // Only the POC fields of the picture context are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_params_t                  params,
    input  desc_t                        desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         idr,
    input  logic        [           1:0] nal_ref_idc,
    input  logic        [          15:0] frame_num,
    input  logic        [          15:0] poc_lsb,
    input  logic signed [          31:0] delta_bottom,
    input  logic signed [          31:0] delta0,
    input  logic signed [          31:0] delta1,
    output logic                         busy,
    output logic                         done,
    output logic signed [     POC_W-1:0] poc_top,
    output logic signed [     POC_W-1:0] poc_bottom,
    output logic                         tab_req,
    output logic        [    ADDR_W-1:4] tab_addr,
    input  logic                         tab_ack,
    input  logic        [AXI_DATA_W-1:0] tab_data
);

  typedef enum logic [3:0] {
    P_IDLE,
    P_LSB,
    P_MSB,
    P_OFFSET,
    P_TYPE2,
    P_ABS,
    P_DIVIDE,
    P_TABLE,
    P_WAIT,
    P_EXPECT,
    P_TYPE1,
    P_BOTTOM
  } state_e;

  state_e              state_q;
  logic   [      31:0] max_lsb;
  logic   [      31:0] prev_msb;
  logic   [      31:0] prev_lsb;
  logic   [      31:0] lsb_ext;
  logic                wrap_up_q;
  logic                wrap_down_q;
  logic   [      31:0] msb_q;
  logic   [      31:0] frame_num_offset_q;
  logic   [      31:0] abs_q;
  logic   [       7:0] remainder_q;
  logic   [       5:0] count_q;
  logic   [      31:0] product_q;
  logic   [      31:0] expected_q;
  logic   [      31:0] top_q;
  logic   [       8:0] rem_shift;
  logic                quotient_bit;
  logic   [ADDR_W-1:2] entry_addr_q;
  logic   [      31:0] max_frame_num;
  logic                non_ref;

  assign max_lsb       = 32'd1 << (5'(params.log2_max_poc_lsb_minus4) + 5'd4);
  assign max_frame_num = 32'd1 << (5'(params.log2_max_frame_num_minus4) + 5'd4);
  assign prev_msb      = idr ? '0 : desc.prev_poc_msb;
  assign prev_lsb      = idr ? '0 : desc.prev_poc_lsb;
  assign lsb_ext       = 32'(poc_lsb);
  assign non_ref       = (nal_ref_idc == 2'd0);
  assign rem_shift     = {remainder_q, abs_q[31]};
  assign quotient_bit  = (rem_shift >= 9'(params.num_ref_frames_in_poc_cycle));

  assign busy          = (state_q != P_IDLE);
  assign tab_addr      = entry_addr_q[ADDR_W-1:4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q            <= P_IDLE;
      done               <= 1'b0;
      tab_req            <= 1'b0;
      wrap_up_q          <= 1'b0;
      wrap_down_q        <= 1'b0;
      msb_q              <= '0;
      frame_num_offset_q <= '0;
      abs_q              <= '0;
      remainder_q        <= '0;
      count_q            <= '0;
      product_q          <= '0;
      expected_q         <= '0;
      top_q              <= '0;
      entry_addr_q       <= '0;
      poc_top            <= '0;
      poc_bottom         <= '0;
    end else begin
      done    <= 1'b0;
      tab_req <= 1'b0;
      case (state_q)
        P_IDLE: begin
          if (start) state_q <= (params.poc_type == 2'd0) ? P_LSB : P_OFFSET;
        end

        // Type 0
        P_LSB: begin
          wrap_up_q   <= (lsb_ext < prev_lsb) && ((prev_lsb - lsb_ext) >= (max_lsb >> 1));
          wrap_down_q <= (lsb_ext > prev_lsb) && ((lsb_ext - prev_lsb) > (max_lsb >> 1));
          state_q     <= P_MSB;
        end
        P_MSB: begin
          msb_q   <= wrap_up_q ? prev_msb + max_lsb : wrap_down_q ? prev_msb - max_lsb : prev_msb;
          state_q <= P_EXPECT;
        end

        // Types 1 and 2
        P_OFFSET: begin
          if (idr) frame_num_offset_q <= '0;
          else if (desc.prev_frame_num > frame_num)
            frame_num_offset_q <= desc.prev_frame_num_offset + max_frame_num;
          else frame_num_offset_q <= desc.prev_frame_num_offset;
          state_q <= (params.poc_type == 2'd2) ? P_TYPE2 : P_ABS;
        end
        P_TYPE2: begin
          top_q   <= idr ? '0 : ((frame_num_offset_q + 32'(frame_num)) << 1) - 32'(non_ref);
          state_q <= P_BOTTOM;
        end

        P_ABS: begin
          if (params.num_ref_frames_in_poc_cycle == '0) abs_q <= '0;
          else abs_q <= frame_num_offset_q + 32'(frame_num);
          state_q <= P_DIVIDE;
          count_q <= '0;
        end
        P_DIVIDE: begin
          // The first cycle turns absFrameNum into the dividend absFrameNum - 1
          if (count_q == '0) begin
            if (abs_q == '0 || (non_ref && abs_q == 32'd1)) begin
              product_q <= '0;
              state_q <= P_TYPE1;
              expected_q <= '0;
            end else begin
              abs_q       <= abs_q - (non_ref ? 32'd2 : 32'd1);
              remainder_q <= '0;
              product_q   <= '0;
              count_q     <= 6'd1;
            end
          end else begin
            remainder_q <= quotient_bit ?
                8'(rem_shift - 9'(params.num_ref_frames_in_poc_cycle)) : rem_shift[7:0];
            abs_q <= {abs_q[30:0], 1'b0};
            product_q   <= {product_q[30:0], 1'b0} +
                (quotient_bit ? params.expected_delta_per_poc_cycle : 32'sd0);
            count_q <= count_q + 6'd1;
            if (count_q == 6'd32) state_q <= P_TABLE;
          end
        end
        P_TABLE: begin
          entry_addr_q <= params.poc_cycle_table[ADDR_W-1:2] + (ADDR_W - 2)'(remainder_q);
          tab_req      <= 1'b1;
          state_q      <= P_WAIT;
        end
        P_WAIT: begin
          if (tab_ack) begin
            expected_q <= product_q + tab_data[32*entry_addr_q[3:2]+:32];
            state_q    <= P_TYPE1;
          end
        end
        P_TYPE1: begin
          top_q   <= expected_q + (non_ref ? params.offset_for_non_ref_pic : 32'sd0) + delta0;
          state_q <= P_BOTTOM;
        end

        P_EXPECT: begin
          top_q   <= msb_q + lsb_ext;
          state_q <= P_BOTTOM;
        end

        P_BOTTOM: begin
          poc_top <= top_q;
          if (params.poc_type == 2'd0) poc_bottom <= top_q + delta_bottom;
          else if (params.poc_type == 2'd1)
            poc_bottom <= top_q + params.offset_for_top_to_bottom_field + delta1;
          else poc_bottom <= top_q;
          done    <= 1'b1;
          state_q <= P_IDLE;
        end

        default: state_q <= P_IDLE;
      endcase
    end
  end

endmodule
