eu_fft_twiddle_rom.sv
eu_fft_twiddle.sv
eu_fft_bfly.sv
eu_fft_agu.sv
eu_fft_port.sv
eu_fft.sv
