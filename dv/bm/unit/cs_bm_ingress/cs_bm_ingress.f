rtl/bm/cs_bm_pkg.sv
rtl/cs_secded_enc.sv
rtl/cs_secded_dec.sv
rtl/cs_credit_fifo.sv
rtl/cs_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
rtl/bm/cs_bm_freelist.sv
rtl/bm/cs_bm_account_pkg.sv
rtl/bm/cs_bm_account_decide.sv
rtl/bm/cs_bm_account_xoff.sv
rtl/bm/cs_bm_account.sv
rtl/bm/cs_bm_ingress_pkg.sv
rtl/bm/cs_bm_ingress_arb.sv
rtl/bm/cs_bm_ingress_stall.sv
rtl/bm/cs_bm_ingress.sv
dv/bm/unit/cs_bm_ingress/tb_cs_bm_ingress_checker.sv
dv/bm/unit/cs_bm_ingress/tb_cs_bm_ingress.sv
