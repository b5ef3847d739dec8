rtl/bm/cs_bm_pkg.sv
rtl/bm/cs_bm_account_pkg.sv
rtl/bm/cs_bm_account_decide.sv
rtl/bm/cs_bm_account_xoff.sv
rtl/bm/cs_bm_account.sv
dv/bm/unit/cs_bm_account/tb_cs_bm_account_checker.sv
dv/bm/unit/cs_bm_account/tb_cs_bm_account.sv
