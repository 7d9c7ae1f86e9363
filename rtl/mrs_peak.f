rtl/peak/mrs_peak_window.sv
rtl/peak/mrs_peak_table.sv
rtl/peak/mrs_peak.sv
