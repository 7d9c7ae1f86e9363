rtl/fft/mrs_fft_round.sv
rtl/fft/mrs_fft_twiddle_rom_4096.sv
rtl/fft/mrs_fft_twiddle_rom_2048.sv
rtl/fft/mrs_fft_twiddle_rom_1024.sv
rtl/fft/mrs_fft_twiddle_rom_512.sv
rtl/fft/mrs_fft_twiddle_rom_256.sv
rtl/fft/mrs_fft_twiddle_rom_128.sv
rtl/fft/mrs_fft_twiddle_rom_64.sv
rtl/fft/mrs_fft_twiddle_rom_32.sv
rtl/fft/mrs_fft_twiddle_rom_16.sv
rtl/fft/mrs_fft_product_round.sv
rtl/fft/mrs_fft_cmul.sv
rtl/fft/mrs_fft_w8.sv
rtl/fft/mrs_fft_delay.sv
rtl/fft/mrs_fft_bf.sv
rtl/fft/mrs_fft_rotate.sv
rtl/fft/mrs_fft_exponent.sv
rtl/fft/mrs_fft.sv
