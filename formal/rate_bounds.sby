# The rate stays in bounds and no single cut exceeds r/2
# k-induction of depth 3 (clamp) and 4 (cut) on cs_rate with smtbmc and bitwuzla
[tasks]
clamp
cut

[options]
mode prove
clamp: depth 3
cut: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_rate_dut cs_pkg.sv cs_rate_step.sv cs_rate.sv fv_rate_dut.sv
# The clamp holds whatever r1 is, whichever floor is chosen and whichever
# level is selected, so r1, the defaults flag and the staleness tests are free
# values and the products behind them drop out.
clamp: cutpoint fv_rate_dut/w:u_rate.u_step.s9_r1 fv_rate_dut/w:u_rate.u_step.s8_defaults
clamp: cutpoint fv_rate_dut/w:u_rate.u_step.fb_stale fv_rate_dut/w:u_rate.u_step.loc_stale
# The cut is checked on its coefficient, so the products of r_in are free
# values, as are the staleness tests, which only widens the cases.
cut: cutpoint fv_rate_dut/w:u_rate.u_step.ece_cut fv_rate_dut/w:u_rate.u_step.loc_cut
cut: cutpoint fv_rate_dut/w:u_rate.u_step.increase_save fv_rate_dut/w:u_rate.u_step.s9_r1
cut: cutpoint fv_rate_dut/w:u_rate.u_step.fb_stale fv_rate_dut/w:u_rate.u_step.loc_stale
cut: cutpoint fv_rate_dut/w:u_rate.u_step.s8_defaults
clamp: read_slang --top fv_rate_bounds cs_pkg.sv fv_rate_bounds.sv
cut: read_slang -D FV_CUT --top fv_rate_bounds cs_pkg.sv fv_rate_bounds.sv
prep -flatten -top fv_rate_bounds

[files]
../rtl/cs_pkg.sv
../rtl/cs_rate_step.sv
../rtl/cs_rate.sv
fv_rate_dut.sv
fv_rate_bounds.sv
