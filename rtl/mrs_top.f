rtl/top/mrs_top.sv
