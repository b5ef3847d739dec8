+incdir+rtl/bm
rtl/bm/cs_bm_pkg.sv
rtl/bm/cs_bm_csr_counter.sv
rtl/bm/cs_bm_csr_axi.sv
rtl/bm/cs_bm_csr_cmd.sv
rtl/bm/cs_bm_csr_config.sv
rtl/bm/cs_bm_csr_stats.sv
rtl/bm/cs_bm_csr_log.sv
rtl/bm/cs_bm_csr.sv
dv/bm/unit/cs_bm_csr/tb_cs_bm_csr_env.sv
dv/bm/unit/cs_bm_csr/tb_cs_bm_csr.sv
