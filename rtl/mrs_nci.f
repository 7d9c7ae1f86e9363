rtl/nci/mrs_nci_log2_rom.sv
rtl/nci/mrs_nci_fold.sv
rtl/nci/mrs_nci_lane.sv
rtl/nci/mrs_nci_map.sv
rtl/nci/mrs_nci.sv
