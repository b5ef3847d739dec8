+incdir+rtl
rtl/cs_pkg.sv
rtl/cs_recip.sv
rtl/cs_egress_window.sv
rtl/cs_egress_rate.sv
rtl/cs_egress.sv
dv/unit/cs_egress/tb_cs_egress.sv
