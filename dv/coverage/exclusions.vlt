// Coverage exclusions

`verilator_config

// Each exclusion names the text of its first and last line (or of its only
// line) below its reason. The coverage report fails when the file no longer
// holds that text at those line numbers.

// Constant function, evaluated for a parameter at elaboration only
// first: function automatic int unsigned pick_kind();
// last: endfunction
coverage_off -file "*rtl/common/mrs_ram_sp.sv" -lines 33-53

// Constant function, evaluated for the latency check at elaboration only
// first: function automatic int unsigned chain_latency();
// last: endfunction
coverage_off -file "*rtl/fft/mrs_fft.sv" -lines 35-45

// Constant function, evaluated for the reset profile parameters of the host
// port and the sequencer at elaboration only
// first: function automatic frame_desc_t reset_profile(int unsigned fft_log_max_size,
// last: endfunction
coverage_off -file "*rtl/pkg/mrs_pkg.sv" -lines 382-437

// Twiddle ROM default arm. The multiplier folds every exponent onto the
// quarter wave, so the index never exceeds N/4 and the table holds N/4 + 1
// entries.
// line: default: table_magnitude = '0;
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_32.sv" -lines 26
// line: default: table_magnitude = '0;
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_128.sv" -lines 50
// line: default: table_magnitude = '0;
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_512.sv" -lines 146
// line: default: table_magnitude = '0;
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_1024.sv" -lines 274
// line: default: table_magnitude = '0;
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_2048.sv" -lines 530
// line: default: table_magnitude = '0;
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_4096.sv" -lines 1042

// Default arm of the CFAR control state, whose four states fill the two-bit
// encoding
// first: default: begin
// last: end
coverage_off -file "*rtl/cfar/mrs_cfar.sv" -lines 200-202
