+incdir+rtl
rtl/cs_recip.sv
dv/unit/cs_recip/cs_recip_lane.sv
dv/unit/cs_recip/tb_cs_recip.sv
