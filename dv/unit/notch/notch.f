rtl/jsh_pkg.sv
rtl/common/jsh_sync.sv
rtl/common/jsh_reset_seen.sv
rtl/common/jsh_reset_handshake.sv
rtl/common/jsh_async_fifo.sv
rtl/common/jsh_ram_sp.sv
rtl/macros/fakeram_256x64.sv
rtl/jsh_sample_fmt.sv
rtl/jsh_agc.sv
rtl/jsh_sample_ring.sv
rtl/jsh_blanker.sv
rtl/jsh_notch_rom.sv
rtl/jsh_notch.sv
rtl/jsh_notch_cascade.sv
rtl/jsh_sample_in_regs.sv
rtl/jsh_sample_in.sv
