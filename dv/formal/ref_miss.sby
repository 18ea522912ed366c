# ============================================================================
# ref_miss.sby : ids_ref_miss entry ownership and fill placement
# ============================================================================
# Small build (eight entries), two location bits. Bounded check of depth
# 12, because PDR did not converge on it.

[options]
mode bmc
depth 12
timeout 900

[engines]
abc bmc3

[script]
read_slang -G SMALL=1 -G LOC_W=2 --top ids_ref_miss_formal ids_pkg.sv ids_ref_pkg.sv ids_rd_if.sv ids_fifo.sv ids_ref_miss.sv ids_ref_miss_formal.sv
prep -top ids_ref_miss_formal

[files]
../../rtl/ids_pkg.sv
../../rtl/ref/ids_ref_pkg.sv
../../rtl/if/ids_rd_if.sv
../../rtl/common/ids_fifo.sv
../../rtl/ref/ids_ref_miss.sv
ids_ref_miss_formal.sv
