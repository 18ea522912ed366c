# ============================================================================
# mbp_ctl.sby : ids_mbp_ctl slice markers and bank releases
# ============================================================================
# Pictures of up to 4 x 4 macroblocks, an engine that holds up to three jobs.
# The markers task is an unbounded proof by PDR. The reach task shows within
# 32 cycles a release after a job, a release with the last marker, a last
# marker alone, a second marker and a picture end after the last marker, so
# the proof is not vacuous.

[tasks]
markers
reach

[options]
markers: mode prove
reach: mode cover
reach: depth 32
timeout 900

[engines]
markers: abc pdr
reach: smtbmc yices

[script]
read_slang -G MAX_WIDTH=4 -G MAX_HEIGHT=4 -G ENGINE_MAX=3 --top ids_mbp_ctl_formal ids_pkg.sv ids_mbp_pkg.sv ids_mbp_conceal.sv ids_mbp_ctl.sv ids_mbp_ctl_formal.sv
prep -top ids_mbp_ctl_formal

[files]
../../rtl/ids_pkg.sv
../../rtl/mbp/ids_mbp_pkg.sv
../../rtl/mbp/ids_mbp_conceal.sv
../../rtl/mbp/ids_mbp_ctl.sv
ids_mbp_ctl_formal.sv
