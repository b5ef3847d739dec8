+incdir+dv/bm/model
dv/bm/model/cs_bm_model_pkg.sv
