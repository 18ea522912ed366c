rtl/ids_pkg.sv
rtl/if/ids_pic_if.sv
rtl/if/ids_rd_if.sv
rtl/if/ids_wr_if.sv
rtl/if/ids_bits_if.sv
rtl/if/ids_slice_if.sv
rtl/if/ids_mbsyn_if.sv
rtl/if/ids_nbctx_if.sv
rtl/if/ids_coef_if.sv
rtl/if/ids_mbinfo_if.sv
rtl/if/ids_dbfinfo_if.sv
rtl/if/ids_mvpart_if.sv
rtl/if/ids_refpix_if.sv
rtl/if/ids_resid_if.sv
rtl/if/ids_pred_if.sv
rtl/if/ids_recon_if.sv
rtl/if/ids_pix_if.sv
rtl/if/ids_spill_if.sv
rtl/common/ids_fifo.sv
rtl/common/ids_ram_1r1w.sv
rtl/common/ids_ram_1rw.sv
rtl/common/ids_line_store.sv
-f rtl/cmd/cmd.f
-f rtl/bsr/bsr.f
-f rtl/cavlc/cavlc.f
-f rtl/cabac/cabac.f
-f rtl/mbp/mbp.f
-f rtl/itq/itq.f
-f rtl/ref/ref.f
-f rtl/mci/mci.f
-f rtl/ipr/ipr.f
-f rtl/dbf/dbf.f
-f rtl/axi/axi.f
rtl/top/ids_ent_mux.sv
rtl/top/ids_top.sv
