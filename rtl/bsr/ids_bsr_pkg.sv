// ============================================================================
// ids_bsr_pkg.sv : types shared inside the bitstream reader
// ============================================================================

package ids_bsr_pkg;
  import ids_pkg::*;

  // ==========================================================================
  // NAL stage items
  // ==========================================================================
  typedef enum logic [1:0] {
    ITEM_BYTE = 2'd0,  // RBSP payload byte
    ITEM_HDR  = 2'd1,  // nal_unit header byte, a new NAL unit begins
    ITEM_EOS  = 2'd2   // end of the byte stream
  } item_kind_e;

  typedef struct packed {
    item_kind_e kind;
    logic [7:0] data;
    logic       last;  // byte holding the rbsp_stop_one_bit
  } item_t;

  // ==========================================================================
  // Syntax element reader
  // ==========================================================================
  typedef enum logic [1:0] {
    RD_U  = 2'd0,  // u(n), n = 0..32
    RD_UE = 2'd1,
    RD_SE = 2'd2
  } rd_kind_e;

  // ==========================================================================
  // Reference list entry inside the unit
  // ==========================================================================
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              long_term;
  } list_entry_t;

  localparam int unsigned LIST_LEN = 16;
  localparam int unsigned LIST_IDX_W = 4;

  // Explicit weights of one list entry
  typedef struct packed {
    logic signed [8:0] luma_weight;
    logic signed [7:0] luma_offset;
    logic signed [8:0] cb_weight;
    logic signed [7:0] cb_offset;
    logic signed [8:0] cr_weight;
    logic signed [7:0] cr_offset;
  } weight_t;

  localparam int unsigned MMCO_SLOTS = 12;

endpackage
