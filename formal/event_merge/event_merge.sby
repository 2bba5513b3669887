[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DJSH_SMALL jsh_pkg.sv jsh_ram_1r1w.sv jsh_sync_fifo.sv jsh_event_merge.sv event_merge_fv.sv --top event_merge_fv
prep -top event_merge_fv

[files]
../../rtl/jsh_pkg.sv
../../rtl/common/jsh_ram_1r1w.sv
../../rtl/common/jsh_sync_fifo.sv
../../rtl/jsh_event_merge.sv
event_merge_fv.sv
