rtl/checkers/mrs_handshake_chk.sv
rtl/checkers/mrs_fifo_chk.sv
rtl/checkers/mrs_ram_1r1w_chk.sv
rtl/checkers/mrs_fft_chk.sv
rtl/checkers/mrs_fft_flow_chk.sv
rtl/checkers/mrs_fft_cmul_chk.sv
rtl/checkers/mrs_reorder_chk.sv
rtl/checkers/mrs_reorder_flow_chk.sv
rtl/checkers/mrs_ingest_chk.sv
rtl/checkers/mrs_ingest_half_read_chk.sv
rtl/checkers/mrs_ingest_half_write_chk.sv
rtl/checkers/mrs_host_chk.sv
rtl/checkers/mrs_cube_writer_chk.sv
rtl/checkers/mrs_sequencer_chk.sv
rtl/checkers/mrs_sequencer_range_chk.sv
rtl/checkers/mrs_doppler_reader_chk.sv
rtl/checkers/mrs_nci_chk.sv
rtl/checkers/mrs_cfar_chk.sv
rtl/checkers/mrs_peak_chk.sv
rtl/checkers/mrs_angle_chk.sv
rtl/checkers/mrs_common_bind.sv
rtl/checkers/mrs_fft_bind.sv
rtl/checkers/mrs_fft_flow_bind.sv
rtl/checkers/mrs_fft_arith_bind.sv
rtl/checkers/mrs_reorder_bind.sv
rtl/checkers/mrs_reorder_flow_bind.sv
rtl/checkers/mrs_ingest_bind.sv
rtl/checkers/mrs_host_bind.sv
rtl/checkers/mrs_cube_writer_bind.sv
rtl/checkers/mrs_sequencer_bind.sv
rtl/checkers/mrs_doppler_reader_bind.sv
rtl/checkers/mrs_nci_bind.sv
rtl/checkers/mrs_cfar_bind.sv
rtl/checkers/mrs_peak_bind.sv
rtl/checkers/mrs_angle_bind.sv
