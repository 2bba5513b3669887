rtl/jsh_pkg.sv
rtl/common/jsh_sync.sv
rtl/common/jsh_reset_handshake.sv
rtl/common/jsh_async_fifo.sv
rtl/common/jsh_sync_fifo.sv
rtl/common/jsh_ram_sp.sv
rtl/common/jsh_ram_1r1w.sv
rtl/jsh_top.sv
