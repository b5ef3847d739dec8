+incdir+rtl
rtl/cs_pkg.sv
rtl/cs_recip.sv
rtl/cs_pacer.sv
dv/unit/cs_pacer/cs_pacer_model_pkg.sv
dv/unit/cs_pacer/tb_cs_pacer.sv
