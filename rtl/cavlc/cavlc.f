rtl/cavlc/ids_cavlc_tables_pkg.sv
rtl/cavlc/ids_cavlc_pkg.sv
rtl/cavlc/ids_cavlc_level.sv
rtl/cavlc/ids_cavlc_place.sv
rtl/cavlc/ids_cavlc_resid.sv
rtl/cavlc/ids_cavlc_blkseq.sv
rtl/cavlc/ids_cavlc_nbreq.sv
rtl/cavlc/ids_cavlc_pcm.sv
rtl/cavlc/ids_cavlc_synout.sv
rtl/cavlc/ids_cavlc_mb.sv
rtl/cavlc/ids_cavlc_slice.sv
rtl/cavlc/ids_cavlc.sv
