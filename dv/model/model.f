+incdir+dv/model
dv/model/jsh_model_pkg.sv
