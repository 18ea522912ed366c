# ============================================================================
# mci_bank.sby : ids_mci_wgt slice bank release
# ============================================================================
# Unbounded proofs by PDR. The clean task drives the records of undamaged
# streams. The damaged task adds concealed records and dropped slices.

[tasks]
clean
damaged

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
clean: read_slang -G DAMAGED=0 --top ids_mci_bank_formal ids_pkg.sv ids_mci_pkg.sv ids_ram_1r1w.sv ids_fifo.sv ids_mci_wgt.sv ids_mci_bank_formal.sv
damaged: read_slang -G DAMAGED=1 --top ids_mci_bank_formal ids_pkg.sv ids_mci_pkg.sv ids_ram_1r1w.sv ids_fifo.sv ids_mci_wgt.sv ids_mci_bank_formal.sv
prep -top ids_mci_bank_formal

[files]
../../rtl/ids_pkg.sv
../../rtl/mci/ids_mci_pkg.sv
../../rtl/common/ids_ram_1r1w.sv
../../rtl/common/ids_fifo.sv
../../rtl/mci/ids_mci_wgt.sv
ids_mci_bank_formal.sv
