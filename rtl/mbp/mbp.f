rtl/mbp/ids_mbp_pkg.sv
rtl/mbp/ids_mbp_nbctx.sv
rtl/mbp/ids_mbp_slice.sv
rtl/mbp/ids_mbp_conceal.sv
rtl/mbp/ids_mbp_ctl.sv
rtl/mbp/ids_mbp_nbr.sv
rtl/mbp/ids_mbp_intra.sv
rtl/mbp/ids_mbp_direct.sv
rtl/mbp/ids_mbp_mvpred.sv
rtl/mbp/ids_mbp_mvp.sv
rtl/mbp/ids_mbp_out.sv
rtl/mbp/ids_mbp_colw.sv
rtl/mbp/ids_mbp_colr.sv
rtl/mbp/ids_mbp.sv
