rtl/cs_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
dv/unit/cs_ram_1r1w/tb_cs_ram_1r1w_checker.sv
dv/unit/cs_ram_1r1w/tb_cs_ram_1r1w.sv
