[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS jsh_cal_port_owner.sv cal_port_owner_fv.sv --top cal_port_owner_fv
prep -top cal_port_owner_fv

[files]
../../rtl/jsh_cal_port_owner.sv
cal_port_owner_fv.sv
