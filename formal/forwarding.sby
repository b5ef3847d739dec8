# Forwarded updates equal serial updates, one task per field group: stage4 (the
# stage-4 fields of the sender row) on cs_rate, pacer (V with the idle credit,
# F and the binding, last deadline) on cs_pacer. The rate loop fields are in
# forwarding_loop.sby. k-induction with smtbmc and bitwuzla.
[tasks]
stage4
pacer

[options]
mode prove
stage4: depth 3
pacer: depth 3

[engines]
smtbmc bitwuzla

[script]
stage4: read_slang --ignore-assertions --top fv_rate_dut cs_pkg.sv cs_rate_step.sv cs_rate.sv fv_rate_dut.sv
# The control step is not compared, so its results are free values and its
# products drop out.
stage4: cutpoint fv_rate_dut/w:u_rate.step_r_in fv_rate_dut/w:u_rate.step_r fv_rate_dut/w:u_rate.step_m_prev
stage4: cutpoint fv_rate_dut/w:u_rate.step_r_bkt fv_rate_dut/w:u_rate.step_t_bkt
stage4: read_slang --top fv_forwarding cs_pkg.sv fv_forwarding.sv
stage4: prep -flatten -top fv_forwarding
# Every product and the stage-10 product trees (as carry-save pairs) are cut,
# so the increments, V + increment and the wait are free
# values, and only the selects and the forwarding stay exact.
pacer: read_slang --ignore-assertions --top fv_pacer_dut cs_pkg.sv cs_recip.sv cs_pacer.sv fv_pacer_dut.sv
pacer: cutpoint fv_pacer_dut/t:$mul
pacer: cutpoint fv_pacer_dut/w:u_pacer.increment_save fv_pacer_dut/w:u_pacer.service_save
pacer: read_slang --top fv_pacer_forwarding cs_pkg.sv fv_pacer_forwarding.sv
pacer: prep -flatten -top fv_pacer_forwarding

[files]
../rtl/cs_pkg.sv
../rtl/cs_rate_step.sv
../rtl/cs_rate.sv
../rtl/cs_recip.sv
../rtl/cs_recip_seed.svh
../rtl/cs_pacer.sv
fv_rate_dut.sv
fv_forwarding.sv
fv_pacer_dut.sv
fv_pacer_forwarding.sv
