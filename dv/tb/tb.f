-f dv/model/model.f
-f dv/loop/loop.f
+incdir+dv/tb
dv/tb/cs_dut_if.sv
dv/tb/cs_obs_if.sv
dv/tb/cs_tb_inject.sv
dv/tb/cs_tb_pkg.sv
dv/tb/cs_tb_credit_check.sv
dv/tb/cs_tb_axi_check.sv
dv/tb/cs_tb_dut.sv
dv/tb/tb_top.sv
