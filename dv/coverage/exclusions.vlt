// Coverage exclusions

`verilator_config

// Constant function, evaluated for a parameter at elaboration only
coverage_off -file "*rtl/common/mrs_ram_sp.sv" -lines 33-53

// Constant function, evaluated for the latency check at elaboration only
coverage_off -file "*rtl/fft/mrs_fft.sv" -lines 32-42

// Twiddle ROM default arm. The multiplier folds every exponent onto the
// quarter wave, so the index never exceeds N/4 and the table holds N/4 + 1
// entries.
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_32.sv" -lines 26
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_128.sv" -lines 50
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_512.sv" -lines 146
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_2048.sv" -lines 530
coverage_off -file "*rtl/fft/mrs_fft_twiddle_rom_4096.sv" -lines 1042

// Default arm of the CFAR control state, whose four states fill the two-bit
// encoding
coverage_off -file "*rtl/cfar/mrs_cfar.sv" -lines 166-168
