rtl/ipr/ids_ipr_gather.sv
rtl/ipr/ids_ipr_nxn.sv
rtl/ipr/ids_ipr_setup.sv
rtl/ipr/ids_ipr_mbpred.sv
rtl/ipr/ids_ipr.sv
