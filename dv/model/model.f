+incdir+dv/model
dv/model/cs_model_pkg.sv
