rtl/cfar/mrs_cfar_reciprocal_rom.sv
rtl/cfar/mrs_cfar_scan.sv
rtl/cfar/mrs_cfar_flags.sv
rtl/cfar/mrs_cfar_window.sv
rtl/cfar/mrs_cfar_average.sv
rtl/cfar/mrs_cfar_order.sv
rtl/cfar/mrs_cfar.sv
