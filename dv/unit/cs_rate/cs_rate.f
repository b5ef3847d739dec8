rtl/cs_pkg.sv
rtl/cs_rate_step.sv
rtl/cs_rate.sv
dv/unit/cs_rate/tb_cs_rate_pkg.sv
dv/unit/cs_rate/tb_cs_rate.sv
