// ============================================================================
// ids_cmd_seq.sv : picture sequencing, status record write and soft reset
// ============================================================================

module ids_cmd_seq
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetched picture
    input  logic                        fetch_ready,
    output logic                        fetch_take,
    input  logic                        fetch_reject,
    input  logic        [          7:0] fetch_reason,
    input  desc_t                       fetch_desc,
    input  pic_params_t                 fetch_params,
    input  scaling_t                    fetch_scaling,
    input  dpb_slot_t   [NUM_SLOTS-1:0] fetch_dpb,

    // Soft reset
    input  logic soft_reset_req,
    output logic soft_reset_active,
    output logic soft_reset_done,
    output logic core_rst_n,
    output logic unit_events_on,
    output logic flush_n,

    // Completion
    output logic               busy,
    output logic               pic_done,
    output logic               pic_error,
    output logic [MB_ADDR_W:0] pic_mbs,
    output logic               reject_event,
    output logic               status_error,

    ids_pic_if.cmd   pic,
    ids_wr_if.client wr
);

  localparam int unsigned STATUS_BEATS = 16;
  localparam int unsigned MMCO_MAX = 12;
  localparam int unsigned QUIESCE_WAIT = 2;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RJ_PARAM_READ = 0;
  localparam int unsigned RJ_DPB_READ = 1;

  // ==========================================================================
  // Soft reset
  // ==========================================================================
  typedef enum logic [1:0] {
    SR_IDLE,
    SR_QUIESCE,
    SR_RESET,
    SR_DONE
  } soft_state_e;

  soft_state_e sr_state;
  logic [2:0] sr_count;

  // A copy of the core reset register qualifies the unit events, so the gate
  // stays off the core reset tree. Both are low from the hardware reset edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sr_state       <= SR_IDLE;
      sr_count       <= '0;
      core_rst_n     <= 1'b0;
      unit_events_on <= 1'b0;
    end else begin
      core_rst_n     <= (sr_state != SR_RESET);
      unit_events_on <= (sr_state != SR_RESET);
      unique case (sr_state)
        SR_IDLE: begin
          sr_count <= '0;
          if (soft_reset_req) sr_state <= SR_QUIESCE;
        end
        SR_QUIESCE: begin
          // Waits for ids_axi to see quiesce before trusting its idle.
          if (sr_count != 3'(QUIESCE_WAIT)) begin
            sr_count <= sr_count + 1'b1;
          end else if (pic.idle) begin
            sr_count <= '0;
            sr_state <= SR_RESET;
          end
        end
        SR_RESET: begin
          sr_count <= sr_count + 1'b1;
          if (sr_count == 3'(RESET_CYCLES - 1)) sr_state <= SR_DONE;
        end
        default: sr_state <= SR_IDLE;
      endcase
    end
  end

  assign soft_reset_active = (sr_state != SR_IDLE) || soft_reset_req;
  assign soft_reset_done   = (sr_state == SR_DONE);
  assign flush_n           = rst_n && core_rst_n;
  // Quiesce from the request cycle, with STATUS.SOFT_RESET
  assign pic.quiesce       = soft_reset_active;

  // ==========================================================================
  // Picture sequence
  // ==========================================================================
  typedef enum logic [2:0] {
    E_IDLE,
    E_START,
    E_RUN,
    E_STATUS_REQ,
    E_STATUS_DATA,
    E_STATUS_RSP
  } exec_state_e;

  exec_state_e                     state;
  logic                            fe_seen;
  logic                            col_seen;
  logic                            col_rd_seen;
  logic                            wb_seen;
  logic                            slices_seen;
  logic                            rejected;
  logic        [        7:0]       reason;
  err_vec_t                        err_flags;
  logic        [       31:0]       cycles;
  logic        [        3:0]       beat;
  logic        [MB_ADDR_W:0]       mbs;
  logic        [ ADDR_W-1:0]       status_addr;
  logic        [       31:0]       tag;

  // Picture status captured at fe_done and col_done
  logic signed [       31:0]       poc_top;
  logic signed [       31:0]       poc_bottom;
  logic        [       15:0]       frame_num;
  logic        [        1:0]       nal_ref_idc;
  logic                            idr;
  logic        [       15:0]       slice_count;
  logic        [       15:0]       dropped;
  logic        [        7:0]       marking_flags;
  logic        [        3:0]       mmco_count;
  logic        [       11:0][ 2:0] mmco_op;
  logic        [       11:0][31:0] mmco_arg0;
  logic        [       11:0][ 7:0] mmco_arg1;
  logic        [MB_ADDR_W:0]       concealed;

  logic                            abandon;
  logic                            all_done;
  err_vec_t                        unit_err;

  assign abandon = soft_reset_active;
  assign fetch_take = (state == E_IDLE) && fetch_ready && !abandon;
  // The picture closes only once ids_mbp has taken its end, because a slice
  // dropped after the last macroblock is reported after col_done, and once
  // its co-located reads are answered, because their error responses count
  // in this picture.
  assign all_done = fe_seen && col_seen && col_rd_seen && wb_seen && slices_seen;
  assign unit_err   = pic.bsr_err | pic.ent_err | pic.mbp_err | pic.itq_err | pic.ref_err |
      pic.axi_err;

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      state       <= E_IDLE;
      fe_seen     <= 1'b0;
      col_seen    <= 1'b0;
      col_rd_seen <= 1'b0;
      wb_seen     <= 1'b0;
      slices_seen <= 1'b0;
      rejected    <= 1'b0;
      reason      <= '0;
      err_flags   <= '0;
      cycles      <= '0;
      beat        <= '0;
      mbs         <= '0;
      pic.start   <= 1'b0;
      pic.active  <= 1'b0;
    end else begin
      pic.start <= 1'b0;
      // The count stops once the record's beats start to go out.
      if ((state == E_START || state == E_RUN || state == E_STATUS_REQ) && cycles != '1) begin
        cycles <= cycles + 1'b1;
      end
      if (pic.active) err_flags <= err_flags | unit_err;
      if (pic.fe_done) fe_seen <= 1'b1;
      if (pic.col_done) col_seen <= 1'b1;
      if (pic.col_rd_done) col_rd_seen <= 1'b1;
      if (pic.wb_done) wb_seen <= 1'b1;
      if (pic.slices_done) slices_seen <= 1'b1;

      unique case (state)
        E_IDLE: begin
          if (fetch_take) begin
            rejected    <= fetch_reject;
            reason      <= fetch_reason;
            cycles      <= '0;
            fe_seen     <= 1'b0;
            col_seen    <= 1'b0;
            col_rd_seen <= 1'b0;
            wb_seen     <= 1'b0;
            slices_seen <= 1'b0;
            err_flags   <= '0;
            mbs         <= '0;
            if (fetch_reject) begin
              err_flags[ERR_REJECT] <= 1'b1;
              err_flags[ERR_AXI]    <= fetch_reason[RJ_PARAM_READ] || fetch_reason[RJ_DPB_READ];
              state                 <= E_STATUS_REQ;
            end else begin
              state <= E_START;
            end
          end
        end
        E_START: begin
          pic.start  <= 1'b1;
          pic.active <= 1'b1;
          mbs        <= (MB_ADDR_W + 1)'(pic.params.width_mbs * pic.params.height_mbs);
          state      <= E_RUN;
        end
        E_RUN: begin
          if (all_done) begin
            pic.active <= 1'b0;
            state      <= E_STATUS_REQ;
          end
        end
        E_STATUS_REQ: begin
          beat <= '0;
          if (wr.req_ready) state <= E_STATUS_DATA;
        end
        E_STATUS_DATA: begin
          if (wr.dat_ready) begin
            beat <= beat + 1'b1;
            if (beat == 4'(STATUS_BEATS - 1)) state <= E_STATUS_RSP;
          end
        end
        E_STATUS_RSP: begin
          if (wr.rsp_valid && !abandon) state <= E_IDLE;
        end
        default: state <= E_IDLE;
      endcase
    end
  end

  // Picture context, stable from start to the next start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic.desc    <= '0;
      pic.params  <= '0;
      pic.scaling <= '0;
      pic.dpb     <= '0;
      status_addr <= '0;
      tag         <= '0;
    end else if (fetch_take) begin
      status_addr <= fetch_desc.status_addr;
      tag         <= fetch_desc.tag;
      if (!fetch_reject) begin
        pic.desc    <= fetch_desc;
        pic.params  <= fetch_params;
        pic.scaling <= fetch_scaling;
        pic.dpb     <= fetch_dpb;
      end
    end
  end

  // Status fields from the units
  always_ff @(posedge clk) begin
    if (!flush_n || fetch_take) begin
      poc_top       <= '0;
      poc_bottom    <= '0;
      frame_num     <= '0;
      nal_ref_idc   <= '0;
      idr           <= 1'b0;
      slice_count   <= '0;
      dropped       <= '0;
      marking_flags <= '0;
      mmco_count    <= '0;
      mmco_op       <= '0;
      mmco_arg0     <= '0;
      mmco_arg1     <= '0;
      concealed     <= '0;
    end else begin
      if (pic.fe_done && pic.active) begin
        poc_top       <= pic.poc_top;
        poc_bottom    <= pic.poc_bottom;
        frame_num     <= pic.frame_num;
        nal_ref_idc   <= pic.nal_ref_idc;
        idr           <= pic.idr;
        slice_count   <= pic.slice_count;
        marking_flags <= pic.marking_flags;
        mmco_count    <= pic.mmco_count;
        for (int k = 0; k < MMCO_MAX; k++) begin
          if (4'(k) < pic.mmco_count) begin
            mmco_op[k]   <= pic.mmco_op[k];
            mmco_arg0[k] <= pic.mmco_arg0[k];
            mmco_arg1[k] <= pic.mmco_arg1[k];
          end
        end
      end
      if (pic.col_done && pic.active) concealed <= pic.concealed_mbs;
      if (pic.mbp_err[ERR_SLICE_DROP] && pic.active) dropped <= dropped + 16'd1;
    end
  end

  // ==========================================================================
  // Status record
  // ==========================================================================
  logic [AXI_DATA_W-1:0] beat_data;
  logic                  error_any;

  assign error_any = (err_flags != '0);

  always_comb begin
    beat_data = '0;
    unique case (beat)
      4'd0: begin
        beat_data[0]           = 1'b1;
        beat_data[1]           = rejected;
        beat_data[2]           = error_any;
        beat_data[32+:NUM_ERR] = err_flags;
        beat_data[64+:8]       = reason;
        beat_data[96+:32]      = tag;
      end
      4'd1: begin
        beat_data[0+:32]  = poc_top;
        beat_data[32+:32] = poc_bottom;
        beat_data[64+:16] = frame_num;
        beat_data[80+:2]  = nal_ref_idc;
        beat_data[82]     = idr;
        beat_data[96+:4]  = marking_flags[3:0];
        beat_data[104+:4] = mmco_count;
      end
      4'd2: begin
        // ids_bsr counts every slice it serves, dropped ones included
        beat_data[0+:16] = slice_count - dropped;
        beat_data[32+:MB_ADDR_W+1] = concealed;
        beat_data[64+:32] = cycles;
      end
      default: begin
        for (int m = 0; m < MMCO_MAX / 2; m++) begin
          if (beat == 4'(4 + m)) begin
            for (int k = 0; k < 2; k++) begin
              beat_data[64*k+:3]    = mmco_op[2*m+k];
              beat_data[64*k+8+:8]  = mmco_arg1[2*m+k];
              beat_data[64*k+32+:32] = mmco_arg0[2*m+k];
            end
          end
        end
      end
    endcase
  end

  assign wr.req_valid = (state == E_STATUS_REQ);
  assign wr.req_addr  = status_addr;
  assign wr.req_len   = 4'(STATUS_BEATS - 1);
  assign wr.req_tag   = '0;
  assign wr.dat_valid = (state == E_STATUS_DATA);
  assign wr.dat_data  = beat_data;
  assign wr.dat_strb  = '1;
  assign wr.dat_last  = (beat == 4'(STATUS_BEATS - 1));

  // ==========================================================================
  // Completion events
  // ==========================================================================
  assign pic_done     = (state == E_STATUS_RSP) && wr.rsp_valid && !abandon;
  assign pic_error    = rejected || error_any;
  assign pic_mbs      = rejected ? '0 : mbs;
  assign reject_event = fetch_take && fetch_reject;
  assign status_error = wr.rsp_valid && wr.rsp_err;
  assign busy         = (state != E_IDLE);

  logic unused;
  assign unused = ^{marking_flags[7:4], wr.rsp_tag};

endmodule
