# ============================================================================
# axi_rd.sby : ids_axi_rd ID ownership, read limit, routing and progress
# ============================================================================
# Small build (eight outstanding reads). Ownership, routing and progress are
# unbounded proofs by PDR. The read limit is a bounded check of depth 12,
# because PDR did not converge on it. The progress task assumes no quiesce
# and an AR wait of at most two cycles.

[tasks]
ownership
limit
routing
progress

[options]
ownership: mode prove
routing: mode prove
progress: mode prove
limit: mode bmc
limit: depth 12
timeout 900

[engines]
ownership: abc pdr
routing: abc pdr
progress: abc pdr
limit: abc bmc3

[script]
ownership: read_slang -G SMALL=1 -G SET=0 --top ids_axi_rd_formal ids_pkg.sv ids_rd_if.sv ids_fifo.sv ids_axi_rd.sv ids_axi_rd_formal.sv
limit: read_slang -G SMALL=1 -G SET=3 --top ids_axi_rd_formal ids_pkg.sv ids_rd_if.sv ids_fifo.sv ids_axi_rd.sv ids_axi_rd_formal.sv
routing: read_slang -G SMALL=1 -G SET=1 --top ids_axi_rd_formal ids_pkg.sv ids_rd_if.sv ids_fifo.sv ids_axi_rd.sv ids_axi_rd_formal.sv
progress: read_slang -G SMALL=1 -G SET=2 --top ids_axi_rd_formal ids_pkg.sv ids_rd_if.sv ids_fifo.sv ids_axi_rd.sv ids_axi_rd_formal.sv
prep -top ids_axi_rd_formal

[files]
../../rtl/ids_pkg.sv
../../rtl/if/ids_rd_if.sv
../../rtl/common/ids_fifo.sv
../../rtl/axi/ids_axi_rd.sv
ids_axi_rd_formal.sv
