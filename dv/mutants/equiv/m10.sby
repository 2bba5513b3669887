[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS jsh_pkg.sv jsh_bias_table.sv jsh_bias_table_m10.sv m10_miter.sv --top m10_miter
prep -top m10_miter

[files]
jsh_pkg.sv
jsh_bias_table.sv
jsh_bias_table_m10.sv
m10_miter.sv
