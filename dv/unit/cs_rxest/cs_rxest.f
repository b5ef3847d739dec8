+incdir+rtl
rtl/cs_pkg.sv
rtl/cs_recip.sv
rtl/cs_rxest_mean.sv
rtl/cs_rxest_resize.sv
rtl/cs_rxest.sv
dv/unit/cs_rxest/tb_cs_rxest_pkg.sv
dv/unit/cs_rxest/tb_cs_rxest.sv
