-f dv/bm/model/model.f
+incdir+dv/bm/tb
dv/bm/tb/cs_bm_tb_ram_tap.sv
dv/bm/tb/cs_bm_dut_if.sv
dv/bm/tb/cs_bm_tb_pkg.sv
dv/bm/tb/cs_bm_tb_dut.sv
dv/bm/tb/tb_bm.sv
