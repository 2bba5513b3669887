[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DJSH_SMALL jsh_pkg.sv jsh_ram_1r1w.sv jsh_code_state_rom.sv jsh_sched_cmd.sv jsh_lane_sched.sv sched_ring_fv.sv --top sched_ring_fv
prep -top sched_ring_fv

[files]
../../rtl/jsh_pkg.sv
../../rtl/common/jsh_ram_1r1w.sv
../../rtl/jsh_code_state_rom.sv
../../rtl/jsh_sched_cmd.sv
../../rtl/jsh_lane_sched.sv
sched_ring_fv.sv
