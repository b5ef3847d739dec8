+incdir+rtl/bm
rtl/bm/cs_bm_pkg.sv
rtl/bm/cs_bm_linkfc.sv
dv/bm/unit/cs_bm_linkfc/tb_cs_bm_linkfc_env.sv
dv/bm/unit/cs_bm_linkfc/tb_cs_bm_linkfc.sv
