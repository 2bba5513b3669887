[tasks]
bmc
cover
short_prove short
short_cover short

[options]
bmc: mode bmc
bmc: depth 120
cover: mode cover
cover: depth 60
short_prove: mode prove
short_cover: mode cover
short_cover: depth 80

[engines]
bmc: abc bmc3
cover: smtbmc yices
short_prove: abc pdr
short_cover: smtbmc yices

[script]
~short: read_slang -DSYNTHESIS -DJSH_SMALL jsh_pkg.sv jsh_acq_pkg.sv jsh_acq_tables_pkg.sv jsh_sync_fifo.sv acq_stubs.sv jsh_acq_bb_ram.sv jsh_acq_front.sv acq_pingpong_fv.sv --top acq_pingpong_fv
short: read_slang -DSYNTHESIS -DJSH_SMALL -DJSH_FV_FFT_LOG2=4 jsh_pkg.sv jsh_acq_pkg.sv jsh_acq_tables_pkg.sv jsh_sync_fifo.sv acq_stubs.sv jsh_acq_bb_ram.sv jsh_acq_front.sv acq_pingpong_fv.sv --top acq_pingpong_fv
prep -top acq_pingpong_fv

[files]
../../rtl/jsh_pkg.sv
../../rtl/jsh_acq_pkg.sv
../../rtl/jsh_acq_tables_pkg.sv
../../rtl/common/jsh_sync_fifo.sv
../../rtl/jsh_acq_bb_ram.sv
../../rtl/jsh_acq_front.sv
acq_stubs.sv
acq_pingpong_fv.sv
