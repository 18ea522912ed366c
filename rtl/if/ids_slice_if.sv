// ============================================================================
// ids_slice_if.sv : slice header and list table broadcast from ids_bsr
// ============================================================================

// ids_bsr writes a bank's list entries and then its header. A consumer frees a
// bank with a release pulse once its last macroblock of that slice has passed.
// ids_bsr writes a bank again only after every consumer has released it.
interface ids_slice_if;
  import ids_pkg::*;

  logic             tab_valid;
  logic             tab_bank;
  logic             tab_list;
  logic       [3:0] tab_idx;
  ref_entry_t       tab_entry;
  logic             hdr_valid;
  slice_hdr_t       hdr;

  logic             mbp_release;
  logic             mbp_release_bank;
  logic             mci_release;
  logic             mci_release_bank;

  modport bsr(
      output tab_valid,
      output tab_bank,
      output tab_list,
      output tab_idx,
      output tab_entry,
      output hdr_valid,
      output hdr,
      input mbp_release,
      input mbp_release_bank,
      input mci_release,
      input mci_release_bank
  );

  modport mbp(
      input tab_valid,
      input tab_bank,
      input tab_list,
      input tab_idx,
      input tab_entry,
      input hdr_valid,
      input hdr,
      output mbp_release,
      output mbp_release_bank
  );

  modport mci(
      input tab_valid,
      input tab_bank,
      input tab_list,
      input tab_idx,
      input tab_entry,
      input hdr_valid,
      input hdr,
      output mci_release,
      output mci_release_bank
  );
endinterface
