# Per-flow deadlines never decrease
# k-induction of depth 12 on cs_pacer with smtbmc and bitwuzla
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_pacer_dut cs_pkg.sv cs_recip.sv cs_pacer.sv fv_pacer_dut.sv
# Every product, and the stage-10 product trees as their carry-save pairs, is
# cut to a free value, so V, F and the unclamped deadline
# are unconstrained and only the binding check, the clamp and the
# forwarding of the last deadline stay exact.
cutpoint fv_pacer_dut/t:$mul
cutpoint fv_pacer_dut/w:u_pacer.increment_save fv_pacer_dut/w:u_pacer.service_save
read_slang --top fv_pacer_order cs_pkg.sv fv_pacer_order.sv
prep -flatten -top fv_pacer_order

[files]
../rtl/cs_pkg.sv
../rtl/cs_recip.sv
../rtl/cs_recip_seed.svh
../rtl/cs_pacer.sv
fv_pacer_dut.sv
fv_pacer_order.sv
