+incdir+rtl/bm
rtl/bm/cs_bm_pkg.sv
rtl/cs_secded_enc.sv
rtl/cs_secded_dec.sv
rtl/cs_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
rtl/bm/cs_bm_queue.sv
rtl/bm/cs_bm_pause.sv
rtl/bm/cs_bm_egress.sv
dv/bm/unit/cs_bm_queue/tb_cs_bm_queue_pkg.sv
dv/bm/unit/cs_bm_queue/tb_cs_bm_queue_env.sv
dv/bm/unit/cs_bm_queue/tb_cs_bm_queue.sv
