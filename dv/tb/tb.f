-f dv/model/model.f
+incdir+dv/tb
dv/tb/jsh_tb_if.sv
dv/tb/jsh_tb_pkg.sv
dv/tb/tb.sv
