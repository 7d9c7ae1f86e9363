rtl/pkg/mrs_pkg.sv
rtl/common/mrs_ram_sp.sv
rtl/common/mrs_ram_1r1w.sv
rtl/common/mrs_fifo.sv
rtl/common/mrs_fifo_ram.sv
rtl/common/mrs_secded_enc.sv
rtl/common/mrs_secded_dec.sv
rtl/common/mrs_reset_sync.sv
