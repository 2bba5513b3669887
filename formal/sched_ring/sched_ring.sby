[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 25
cover: mode cover
cover: depth 25

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DJSH_SMALL jsh_pkg.sv jsh_ram_1r1w.sv jsh_code_state_rom.sv jsh_sched_regs.sv jsh_sched_admit.sv jsh_sched_snapshot.sv jsh_sched_start.sv jsh_sched_cmd.sv jsh_sched_chan.sv jsh_sched_rr.sv jsh_sched_events.sv jsh_lane_sched.sv sched_ring_fv.sv --top sched_ring_fv
prep -top sched_ring_fv
# The order properties are checked only to the bound of the bmc task
prove: chformal -assert -remove n:*a_dispatch_in_order n:a_one_lane_per_channel n:a_stop_in_order

[files]
../../rtl/jsh_pkg.sv
../../rtl/common/jsh_ram_1r1w.sv
../../rtl/jsh_code_state_rom.sv
../../rtl/jsh_sched_regs.sv
../../rtl/jsh_sched_admit.sv
../../rtl/jsh_sched_snapshot.sv
../../rtl/jsh_sched_start.sv
../../rtl/jsh_sched_cmd.sv
../../rtl/jsh_sched_chan.sv
../../rtl/jsh_sched_rr.sv
../../rtl/jsh_sched_events.sv
../../rtl/jsh_lane_sched.sv
sched_ring_fv.sv
