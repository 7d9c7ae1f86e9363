rtl/reorder/mrs_reorder_scale.sv
rtl/reorder/mrs_reorder_desc.sv
rtl/reorder/mrs_reorder_write.sv
rtl/reorder/mrs_reorder_ring.sv
rtl/reorder/mrs_reorder_read.sv
rtl/reorder/mrs_reorder.sv
