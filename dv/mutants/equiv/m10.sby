[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS jsh_pkg.sv jsh_bias_table.sv jsh_bias_table_m10.sv m10_miter.sv --top m10_miter
prep -top m10_miter
# The lookup addresses the TIC bank with a value read from it, which the SMT
# model takes for a loop while the banks stay memories
memory_map

[files]
jsh_pkg.sv
jsh_bias_table.sv
jsh_bias_table_m10.sv
m10_miter.sv
