// ============================================================================
// ids_cmd_fetch.sv : descriptor, parameter and DPB fetch with set-up checks
// ============================================================================

module ids_cmd_fetch
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Queue
    input  logic                   enable,
    input  logic                   stop,
    input  logic [     ADDR_W-1:0] queue_base,
    input  logic [QUEUE_PTR_W-1:0] queue_tail,
    input  logic                   halt,
    output logic                   busy,

    // Descriptor fetch failure
    output logic                   desc_fail,
    output logic [QUEUE_PTR_W-1:0] desc_fail_head,
    output logic                   desc_fail_read,
    output logic                   desc_fail_align,
    output logic                   read_error,

    // Fetched picture, held until taken
    output logic                        ready,
    input  logic                        take,
    output logic                        reject,
    output logic        [          7:0] reject_reason,
    output desc_t                       desc,
    output pic_params_t                 params,
    output scaling_t                    scaling,
    output dpb_slot_t   [NUM_SLOTS-1:0] dpb,

    ids_rd_if.client rd
);

  // ==========================================================================
  // Layout of the fetched structures, in 16-byte beats
  // ==========================================================================
  localparam int unsigned INDEX_W = 7;
  localparam int unsigned DESC_BEATS = 4;
  localparam int unsigned PARAM_BEATS = 18;
  localparam int unsigned DPB_BEATS = NUM_SLOTS * 4;
  localparam int unsigned BEAT_LIST4 = 4;
  localparam int unsigned BEAT_LIST8 = 10;
  localparam logic [ADDR_W-1:0] POC_TABLE_OFFSET = ADDR_W'(12'h200);
  localparam logic [ADDR_W-1:0] DESC_BYTES = ADDR_W'(64);

  // Reject reasons
  localparam int unsigned RJ_PARAM_READ = 0;
  localparam int unsigned RJ_DPB_READ = 1;
  localparam int unsigned RJ_WIDTH = 2;
  localparam int unsigned RJ_HEIGHT = 3;
  localparam int unsigned RJ_PITCH = 4;
  localparam int unsigned RJ_ALIGN = 5;
  localparam int unsigned RJ_SLOT = 6;
  localparam int unsigned RJ_CUR_REF = 7;

  typedef enum logic [2:0] {
    F_IDLE,
    F_DESC,
    F_DESC_CHECK,
    F_PARAM,
    F_DPB,
    F_CHECK,
    F_RESULT,
    F_READY
  } fetch_state_e;

  fetch_state_e                   state;
  logic         [QUEUE_PTR_W-1:0] fetch_ptr;
  logic                           load;
  logic         [     ADDR_W-1:0] load_addr;
  logic         [    INDEX_W-1:0] load_beats;
  logic                           region_done;
  logic                           region_error;
  logic                           beat_valid;
  logic         [    INDEX_W-1:0] beat_index;
  logic         [ AXI_DATA_W-1:0] beat_data;
  logic                           param_error;
  logic                           dpb_error;
  logic                           slot_high;

  ids_cmd_reader #(
      .INDEX_W(INDEX_W)
  ) u_reader (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_addr (load_addr),
      .load_beats(load_beats),
      .stop      (stop),
      .done      (region_done),
      .error     (region_error),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_data (beat_data),
      .rd        (rd)
  );

  // ==========================================================================
  // Sequence
  // ==========================================================================
  logic start_fetch;
  logic desc_align_bad;
  logic desc_reject;

  // desc_fail covers the cycle before the halt register takes it.
  assign start_fetch = (state == F_IDLE) && enable && !halt && !desc_fail && !stop &&
      (fetch_ptr != queue_tail);
  assign desc_align_bad = (desc.status_addr[7:0] != '0);
  assign desc_reject = slot_high || (desc.param_addr[5:0] != '0) || (desc.dpb_addr[5:0] != '0);

  always_comb begin
    load       = 1'b0;
    load_addr  = '0;
    load_beats = '0;
    unique case (state)
      F_IDLE: begin
        load       = start_fetch;
        load_addr  = queue_base + DESC_BYTES * ADDR_W'(fetch_ptr[1:0]);
        load_beats = INDEX_W'(DESC_BEATS);
      end
      F_DESC_CHECK: begin
        load       = !region_error && !desc_align_bad && !desc_reject;
        load_addr  = desc.param_addr;
        load_beats = INDEX_W'(PARAM_BEATS);
      end
      F_PARAM: begin
        load       = region_done;
        load_addr  = desc.dpb_addr;
        load_beats = INDEX_W'(DPB_BEATS);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= F_IDLE;
      fetch_ptr       <= '0;
      desc_fail       <= 1'b0;
      desc_fail_head  <= '0;
      desc_fail_read  <= 1'b0;
      desc_fail_align <= 1'b0;
      read_error      <= 1'b0;
      param_error     <= 1'b0;
      dpb_error       <= 1'b0;
    end else begin
      desc_fail  <= 1'b0;
      read_error <= 1'b0;
      unique case (state)
        F_IDLE:  if (start_fetch) state <= F_DESC;
        F_DESC:  if (region_done) state <= F_DESC_CHECK;
        F_DESC_CHECK: begin
          param_error <= 1'b0;
          dpb_error   <= 1'b0;
          if (region_error || desc_align_bad) begin
            desc_fail       <= 1'b1;
            desc_fail_head  <= fetch_ptr;
            desc_fail_read  <= region_error;
            desc_fail_align <= !region_error && desc_align_bad;
            read_error      <= region_error;
            state           <= F_IDLE;
          end else if (desc_reject) begin
            state <= F_RESULT;
          end else begin
            state <= F_PARAM;
          end
        end
        F_PARAM: begin
          if (region_done) begin
            param_error <= region_error;
            read_error  <= region_error;
            state       <= F_DPB;
          end
        end
        F_DPB: begin
          if (region_done) begin
            dpb_error  <= region_error;
            read_error <= region_error;
            state      <= F_CHECK;
          end
        end
        F_CHECK: state <= F_RESULT;
        F_RESULT: begin
          fetch_ptr <= fetch_ptr + 1'b1;
          state     <= F_READY;
        end
        F_READY: if (take) state <= F_IDLE;
        default: state <= F_IDLE;
      endcase
    end
  end

  assign ready = (state == F_READY);
  assign busy  = (state != F_IDLE);

  // ==========================================================================
  // Beat parsing
  // ==========================================================================
  logic in_desc;
  logic in_param;
  logic in_dpb;

  assign in_desc  = beat_valid && (state == F_DESC);
  assign in_param = beat_valid && (state == F_PARAM);
  assign in_dpb   = beat_valid && (state == F_DPB);

  // Descriptor
  always_ff @(posedge clk) begin
    if (in_desc) begin
      unique case (beat_index[1:0])
        2'd0: begin
          desc.stream_addr <= beat_data[ADDR_W-1:0];
          desc.stream_len  <= beat_data[95:64];
          desc.cur_slot    <= beat_data[96+:SLOT_W];
          slot_high        <= (beat_data[127:96] >= 32'(NUM_SLOTS));
        end
        2'd1: begin
          desc.param_addr <= beat_data[ADDR_W-1:0];
          desc.dpb_addr   <= beat_data[64+:ADDR_W];
        end
        2'd2: begin
          desc.status_addr  <= beat_data[ADDR_W-1:0];
          desc.prev_poc_msb <= beat_data[95:64];
          desc.prev_poc_lsb <= beat_data[127:96];
        end
        default: begin
          desc.prev_frame_num_offset <= beat_data[31:0];
          desc.prev_frame_num        <= beat_data[47:32];
          desc.tag                   <= beat_data[95:64];
        end
      endcase
    end
  end

  // Parameter block
  always_ff @(posedge clk) begin
    if (in_param) begin
      unique case (beat_index)
        INDEX_W'(0): begin
          params.width_mbs                   <= beat_data[8:0];
          params.height_mbs                  <= beat_data[24:16];
          params.pitch                       <= beat_data[47:32];
          params.frame_mbs_only              <= beat_data[64];
          // mb_adaptive_frame_field_flag is inferred 0 under frame_mbs_only_flag
          params.mbaff                       <= beat_data[65] && !beat_data[64];
          params.direct_8x8_inference        <= beat_data[66];
          params.log2_max_frame_num_minus4   <= beat_data[71:68];
          params.poc_type                    <= beat_data[73:72];
          params.log2_max_poc_lsb_minus4     <= beat_data[79:76];
          params.delta_poc_always_zero       <= beat_data[80];
          params.max_num_ref_frames          <= beat_data[92:88];
          params.num_ref_frames_in_poc_cycle <= beat_data[103:96];
        end
        INDEX_W'(1): begin
          params.offset_for_non_ref_pic            <= beat_data[31:0];
          params.offset_for_top_to_bottom_field    <= beat_data[63:32];
          params.expected_delta_per_poc_cycle      <= beat_data[95:64];
          params.entropy_coding_mode               <= beat_data[96];
          params.bottom_field_pic_order_present    <= beat_data[97];
          params.weighted_pred                     <= beat_data[98];
          params.weighted_bipred_idc               <= beat_data[100:99];
          params.deblocking_filter_control_present <= beat_data[101];
          params.constrained_intra_pred            <= beat_data[102];
          params.redundant_pic_cnt_present         <= beat_data[103];
          params.transform_8x8_mode                <= beat_data[104];
          params.num_ref_idx_l0_default_minus1     <= beat_data[116:112];
          params.num_ref_idx_l1_default_minus1     <= beat_data[124:120];
        end
        INDEX_W'(2): begin
          params.pic_init_qp_minus26           <= beat_data[6:0];
          params.chroma_qp_index_offset        <= beat_data[12:8];
          params.second_chroma_qp_index_offset <= beat_data[20:16];
          params.spill_base                    <= beat_data[64+:ADDR_W];
        end
        default: begin
          for (int i = 0; i < 6; i++) begin
            if (beat_index == INDEX_W'(BEAT_LIST4 + i)) scaling.list4x4[i] <= beat_data;
          end
          for (int i = 0; i < 2; i++) begin
            for (int m = 0; m < 4; m++) begin
              if (beat_index == INDEX_W'(BEAT_LIST8 + 4 * i + m)) begin
                scaling.list8x8[i][16*m+:16] <= beat_data;
              end
            end
          end
        end
      endcase
    end
  end

  // DPB table, four beats per slot
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (in_dpb && (beat_index[INDEX_W-1:2] == (INDEX_W - 2)'(s))) begin
        unique case (beat_index[1:0])
          2'd0: begin
            dpb[s].valid      <= beat_data[0];
            dpb[s].long_term  <= beat_data[1];
            dpb[s].ref_top    <= beat_data[2];
            dpb[s].ref_bottom <= beat_data[3];
            dpb[s].frame_num  <= beat_data[47:32];
            dpb[s].poc_top    <= beat_data[95:64];
            dpb[s].poc_bottom <= beat_data[127:96];
          end
          2'd1: begin
            dpb[s].luma_base   <= beat_data[ADDR_W-1:0];
            dpb[s].chroma_base <= beat_data[64+:ADDR_W];
          end
          2'd2: dpb[s].motion_base <= beat_data[ADDR_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Set-up checks
  // ==========================================================================
  // Evaluated in F_CHECK from the stored fields and registered into the
  // result, which F_RESULT publishes.
  logic [          7:0] check_reason;
  logic [NUM_SLOTS-1:0] slot_misaligned;
  logic                 cur_valid;
  logic                 cur_ref;
  logic [   MB_X_W+4:0] width_bytes;

  always_comb begin
    cur_valid = 1'b0;
    cur_ref   = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (desc.cur_slot == SLOT_W'(s)) begin
        cur_valid = dpb[s].valid;
        cur_ref   = dpb[s].ref_top || dpb[s].ref_bottom;
      end
    end
  end

  assign width_bytes = {params.width_mbs, 4'b0};

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_misaligned[s] = (dpb[s].valid || (desc.cur_slot == SLOT_W'(s))) &&
          ((dpb[s].luma_base[5:0] != '0) || (dpb[s].chroma_base[5:0] != '0) ||
           (dpb[s].motion_base[7:0] != '0));
    end
  end

  always_comb begin
    check_reason = '0;
    check_reason[RJ_PARAM_READ] = param_error;
    check_reason[RJ_DPB_READ] = dpb_error;
    if (!param_error) begin
      check_reason[RJ_WIDTH] = (params.width_mbs == '0) ||
          (params.width_mbs > (MB_X_W + 1)'(max_width_mbs(SMALL)));
      check_reason[RJ_HEIGHT] = (params.height_mbs == '0) ||
          (params.height_mbs > (MB_Y_W + 1)'(max_height_mbs(SMALL))) ||
          (!params.frame_mbs_only && params.height_mbs[0]);
      check_reason[RJ_PITCH] = (params.pitch < PITCH_W'(width_bytes)) || (params.pitch[5:0] != '0);
      if (SMALL && (params.spill_base[11:0] != '0)) check_reason[RJ_ALIGN] = 1'b1;
    end
    if (!dpb_error) begin
      if (slot_misaligned != '0) check_reason[RJ_ALIGN] = 1'b1;
      check_reason[RJ_CUR_REF] = cur_valid && cur_ref;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject        <= 1'b0;
      reject_reason <= '0;
    end else if (state == F_DESC_CHECK) begin
      reject                  <= desc_reject;
      reject_reason           <= '0;
      reject_reason[RJ_SLOT]  <= slot_high;
      reject_reason[RJ_ALIGN] <= (desc.param_addr[5:0] != '0) || (desc.dpb_addr[5:0] != '0);
    end else if (state == F_CHECK) begin
      reject        <= (check_reason != '0);
      reject_reason <= check_reason;
    end
  end

  always_ff @(posedge clk) begin
    if (state == F_CHECK) params.poc_cycle_table <= desc.param_addr + POC_TABLE_OFFSET;
  end

endmodule
