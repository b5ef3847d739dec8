# The occupancy, shared, headroom, input-shared and pool counters equal the
# cells they count, and each sop is decided by the admission rule
# (cs_bm_account). Bounded model check of depth 7 with smtbmc and bitwuzla:
# k-induction did not close within the time of a CI run (see README.rst).
[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_bm_account_dut cs_bm_pkg.sv cs_bm_account_pkg.sv cs_bm_account_decide.sv cs_bm_account_xoff.sv cs_bm_account.sv fv_bm_account_dut.sv
read_slang --top fv_bm_counters cs_bm_pkg.sv fv_bm_env.sv fv_bm_counters.sv
prep -flatten -top fv_bm_counters

[files]
../../rtl/bm/cs_bm_pkg.sv
../../rtl/bm/cs_bm_account_pkg.sv
../../rtl/bm/cs_bm_account_decide.sv
../../rtl/bm/cs_bm_account_xoff.sv
../../rtl/bm/cs_bm_account.sv
fv_bm_account_dut.sv
fv_bm_env.sv
fv_bm_counters.sv
