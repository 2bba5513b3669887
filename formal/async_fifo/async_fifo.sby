[tasks]
bmc
cover
prove induction
prove_cover induction

[options]
multiclock on
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 60
prove: mode prove
prove: depth 8
prove_cover: mode cover
prove_cover: depth 60

[engines]
bmc: abc bmc3
cover: smtbmc yices
induction: smtbmc yices

[script]
~induction: read_slang -DSYNTHESIS jsh_sync.sv jsh_reset_handshake.sv jsh_async_fifo.sv async_fifo_fv.sv --top async_fifo_fv
induction: read_slang -DSYNTHESIS -DJSH_FV_INDUCTION --blackboxed-module step_watch jsh_sync.sv jsh_reset_handshake.sv jsh_async_fifo.sv async_fifo_fv.sv --top async_fifo_fv
induction: read_verilog -formal -overwrite step_watch.v
prep -top async_fifo_fv

[files]
../../rtl/common/jsh_sync.sv
../../rtl/common/jsh_reset_handshake.sv
../../rtl/common/jsh_async_fifo.sv
async_fifo_fv.sv
step_watch.v
