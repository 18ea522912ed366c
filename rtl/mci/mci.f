rtl/mci/ids_mci_pkg.sv
rtl/mci/ids_mci_wgt.sv
rtl/mci/ids_mci_seq.sv
rtl/mci/ids_mci_rows.sv
rtl/mci/ids_mci_filt_lane.sv
rtl/mci/ids_mci_filt.sv
rtl/mci/ids_mci_wp_lane.sv
rtl/mci/ids_mci_wp.sv
rtl/mci/ids_mci_buf.sv
rtl/mci/ids_mci.sv
