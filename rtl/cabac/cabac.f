rtl/cabac/ids_cabac_tables_pkg.sv
rtl/cabac/ids_cabac_pkg.sv
rtl/cabac/ids_cabac_mb_pkg.sv
rtl/cabac/ids_cabac_engine.sv
rtl/cabac/ids_cabac_init_rom.sv
rtl/cabac/ids_cabac_init.sv
rtl/cabac/ids_cabac_ctx.sv
rtl/cabac/ids_cabac_mbrec.sv
rtl/cabac/ids_cabac_mbctx.sv
rtl/cabac/ids_cabac_mb.sv
rtl/cabac/ids_cabac_resid.sv
rtl/cabac/ids_cabac_coef.sv
rtl/cabac/ids_cabac_ctl.sv
rtl/cabac/ids_cabac.sv
