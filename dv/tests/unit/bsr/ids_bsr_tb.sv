// ============================================================================
// ids_bsr_tb.sv : flat-port wrapper of ids_bsr for the C++ testbench
// ============================================================================

module ids_bsr_tb
  import ids_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Picture context
    input  logic                                   pic_start,
    input  logic [        $bits(pic_params_t)-1:0] params_bits,
    input  logic [              $bits(desc_t)-1:0] desc_bits,
    input  logic [NUM_SLOTS*$bits(dpb_slot_t)-1:0] dpb_bits,
    output logic                                   fe_done,
    output logic [                           31:0] st_poc_top,
    output logic [                           31:0] st_poc_bottom,
    output logic [                           15:0] st_frame_num,
    output logic [                            1:0] st_nal_ref_idc,
    output logic                                   st_idr,
    output logic [                           15:0] st_slice_count,
    output logic [                            7:0] st_marking_flags,
    output logic [                            3:0] st_mmco_count,
    output logic [                           35:0] st_mmco_op,
    output logic [                          383:0] st_mmco_arg0,
    output logic [                           95:0] st_mmco_arg1,
    output logic [                    NUM_ERR-1:0] bsr_err,

    // Read port
    output logic                  req_valid,
    input  logic                  req_ready,
    output logic [    ADDR_W-1:0] req_addr,
    output logic [           3:0] req_len,
    output logic [           4:0] req_tag,
    input  logic                  rsp_valid,
    input  logic [AXI_DATA_W-1:0] rsp_data,
    input  logic                  rsp_last,
    input  logic                  rsp_err,
    input  logic [           4:0] rsp_tag,

    // Bit window
    output logic                          bits_start,
    output logic [$bits(slice_hdr_t)-1:0] bits_hdr,
    output logic                          bits_valid,
    output logic [                  63:0] bits_window,
    output logic [                   6:0] bits_avail,
    output logic [                   2:0] bits_byte_phase,
    input  logic                          bits_advance,
    input  logic [                   5:0] bits_advance_len,
    input  logic                          bits_done,
    output logic                          bits_pic_end,

    // Slice table
    output logic                          tab_valid,
    output logic                          tab_bank,
    output logic                          tab_list,
    output logic [                   3:0] tab_idx,
    output logic [$bits(ref_entry_t)-1:0] tab_entry,
    output logic                          hdr_valid,
    output logic [$bits(slice_hdr_t)-1:0] slice_hdr,
    input  logic                          mbp_release,
    input  logic                          mbp_release_bank,
    input  logic                          mci_release,
    input  logic                          mci_release_bank,

    // Byte stream into the NAL scanner, for coverage only
    output logic scan_valid,
    output logic scan_take
);

  ids_pic_if pic ();
  ids_rd_if rd ();
  ids_bits_if bits ();
  ids_slice_if slice ();

  // Context
  assign pic.start              = pic_start;
  assign pic.active             = 1'b1;
  assign pic.params             = pic_params_t'(params_bits);
  assign pic.desc               = desc_t'(desc_bits);
  assign pic.dpb                = dpb_bits;
  assign pic.scaling            = '0;
  assign pic.quiesce            = 1'b0;

  assign fe_done                = pic.fe_done;
  assign st_poc_top             = pic.poc_top;
  assign st_poc_bottom          = pic.poc_bottom;
  assign st_frame_num           = pic.frame_num;
  assign st_nal_ref_idc         = pic.nal_ref_idc;
  assign st_idr                 = pic.idr;
  assign st_slice_count         = pic.slice_count;
  assign st_marking_flags       = pic.marking_flags;
  assign st_mmco_count          = pic.mmco_count;
  assign st_mmco_op             = pic.mmco_op;
  assign st_mmco_arg0           = pic.mmco_arg0;
  assign st_mmco_arg1           = pic.mmco_arg1;
  assign bsr_err                = pic.bsr_err;

  // Read port
  assign req_valid              = rd.req_valid;
  assign rd.req_ready           = req_ready;
  assign req_addr               = rd.req_addr;
  assign req_len                = rd.req_len;
  assign req_tag                = rd.req_tag;
  assign rd.rsp_valid           = rsp_valid;
  assign rd.rsp_data            = rsp_data;
  assign rd.rsp_last            = rsp_last;
  assign rd.rsp_err             = rsp_err;
  assign rd.rsp_tag             = rsp_tag;

  // Bit window
  assign bits_start             = bits.start;
  assign bits_hdr               = bits.hdr;
  assign bits_valid             = bits.valid;
  assign bits_window            = bits.window;
  assign bits_avail             = bits.avail;
  assign bits_byte_phase        = bits.byte_phase;
  assign bits.advance           = bits_advance;
  assign bits.advance_len       = bits_advance_len;
  assign bits.done              = bits_done;
  assign bits.done_err          = '0;
  assign bits_pic_end           = bits.pic_end;

  // Slice table
  assign tab_valid              = slice.tab_valid;
  assign tab_bank               = slice.tab_bank;
  assign tab_list               = slice.tab_list;
  assign tab_idx                = slice.tab_idx;
  assign tab_entry              = slice.tab_entry;
  assign hdr_valid              = slice.hdr_valid;
  assign slice_hdr              = slice.hdr;
  assign slice.mbp_release      = mbp_release;
  assign slice.mbp_release_bank = mbp_release_bank;
  assign slice.mci_release      = mci_release;
  assign slice.mci_release_bank = mci_release_bank;

  assign scan_valid             = u_bsr.byte_valid;
  assign scan_take              = u_bsr.byte_valid && u_bsr.byte_ready;

  ids_bsr #(
      .SMALL(1'b0)
  ) u_bsr (
      .clk  (clk),
      .rst_n(rst_n),
      .pic  (pic.bsr),
      .rd   (rd.client),
      .bits (bits.bsr),
      .slice(slice.bsr)
  );

endmodule
