# Forwarded updates equal serial updates for the rate loop fields (r, m_prev,
# r_bkt, t_bkt) on cs_rate. k-induction of depth 3 with smtbmc and bitwuzla.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_rate_dut cs_pkg.sv cs_rate_step.sv cs_rate.sv fv_rate_dut.sv
# The step is an unknown function here: its results are free values and its
# products drop out. What enters it at stage 6 is compared.
cutpoint fv_rate_dut/w:u_rate.step_r_in fv_rate_dut/w:u_rate.step_r fv_rate_dut/w:u_rate.step_m_prev
cutpoint fv_rate_dut/w:u_rate.step_r_bkt fv_rate_dut/w:u_rate.step_t_bkt
# The decisions to step are taken as given, and the capacity decode and floor
# mean only feed r_min, so they are free values too.
cutpoint fv_rate_dut/w:u_rate.cap_target fv_rate_dut/w:u_rate.floor_sum
cutpoint fv_rate_dut/w:u_rate.step_due fv_rate_dut/w:u_rate.idle_gap
read_slang -D FV_LOOP --top fv_forwarding cs_pkg.sv fv_forwarding.sv
prep -flatten -top fv_forwarding

[files]
../rtl/cs_pkg.sv
../rtl/cs_rate_step.sv
../rtl/cs_rate.sv
fv_rate_dut.sv
fv_forwarding.sv
