# ============================================================================
# mbp_out.sby : ids_mbp_out slice markers on the ids_mci stream
# ============================================================================
# Bounded check of depth 12, because PDR did not converge on the 16-entry
# partition queue within 300 seconds.

[options]
mode bmc
depth 12
timeout 900

[engines]
abc bmc3

[script]
read_slang --top ids_mbp_out_formal ids_pkg.sv ids_mbp_pkg.sv ids_mbinfo_if.sv ids_dbfinfo_if.sv ids_mvpart_if.sv ids_fifo.sv ids_mbp_out.sv ids_mbp_out_formal.sv
prep -top ids_mbp_out_formal

[files]
../../rtl/ids_pkg.sv
../../rtl/mbp/ids_mbp_pkg.sv
../../rtl/if/ids_mbinfo_if.sv
../../rtl/if/ids_dbfinfo_if.sv
../../rtl/if/ids_mvpart_if.sv
../../rtl/common/ids_fifo.sv
../../rtl/mbp/ids_mbp_out.sv
ids_mbp_out_formal.sv
