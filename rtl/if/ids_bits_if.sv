// ============================================================================
// ids_bits_if.sv : RBSP bit window from ids_bsr to an entropy decoder
// ============================================================================

// The window is valid from start until done. Bit 63 is the next bit. Bits past
// the end of the NAL unit read as zero. avail counts the bits ahead of the
// RBSP stop bit, saturated at 64, so more_rbsp_data() is avail != 0 and a read
// that goes past avail is a truncation. The window follows an advance on the
// next cycle, so a consumer may advance every cycle while valid is high.
interface ids_bits_if;
  import ids_pkg::*;

  logic              start;  // slice_data() begins, hdr valid
  slice_hdr_t        hdr;
  logic              valid;
  logic       [63:0] window;
  logic       [ 6:0] avail;
  logic       [ 2:0] byte_phase;  // bit position of the window head in its byte
  logic              advance;
  logic       [ 5:0] advance_len;  // 0..63 bits
  logic              done;  // entropy decoder closes the slice
  err_vec_t          done_err;
  logic              pic_end;  // no further slice in this picture

  modport bsr(
      output start,
      output hdr,
      output valid,
      output window,
      output avail,
      output byte_phase,
      input advance,
      input advance_len,
      input done,
      input done_err,
      output pic_end
  );

  modport ent(
      input start,
      input hdr,
      input valid,
      input window,
      input avail,
      input byte_phase,
      output advance,
      output advance_len,
      output done,
      output done_err,
      input pic_end
  );
endinterface
