[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DJSH_SMALL jsh_pkg.sv jsh_ram_1r1w.sv jsh_sync_fifo.sv jsh_event_merge.sv event_merge_fv.sv --top event_merge_fv
prep -top event_merge_fv

[files]
../../rtl/jsh_pkg.sv
../../rtl/common/jsh_ram_1r1w.sv
../../rtl/common/jsh_sync_fifo.sv
../../rtl/jsh_event_merge.sv
event_merge_fv.sv
