+incdir+rtl
rtl/cs_pkg.sv
rtl/cs_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
rtl/cs_csr_counter.sv
rtl/cs_csr_mul.sv
rtl/cs_csr_div.sv
rtl/cs_csr_axi.sv
rtl/cs_csr_cmd.sv
rtl/cs_csr_param.sv
rtl/cs_csr_stats.sv
rtl/cs_csr_log.sv
rtl/cs_csr.sv
dv/unit/cs_csr/tb_cs_csr_pkg.sv
dv/unit/cs_csr/tb_cs_csr_env.sv
dv/unit/cs_csr/tb_cs_csr.sv
