`verilator_config
// The FFT stand-in is testbench code and is not judged by the RTL rules
lint_off -file "*/dv/unit/fft_corr/fft_model.sv"
