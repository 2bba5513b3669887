[tasks]
bmc
cover

[options]
multiclock on
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 60

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS jsh_sync.sv jsh_reset_handshake.sv jsh_async_fifo.sv async_fifo_fv.sv --top async_fifo_fv
prep -top async_fifo_fv

[files]
../../rtl/common/jsh_sync.sv
../../rtl/common/jsh_reset_handshake.sv
../../rtl/common/jsh_async_fifo.sv
async_fifo_fv.sv
