# Every accepted event is answered or logged within the bound
# k-induction of depth 4 on cs_evq with smtbmc and bitwuzla
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_evq_dut cs_pkg.sv cs_credit_fifo.sv cs_evq_accept.sv cs_evq_credit.sv cs_evq_hold.sv cs_evq_order.sv cs_evq_scrub.sv cs_evq_s_lane.sv cs_evq_r_lane.sv cs_evq.sv fv_evq_dut.sv
read_slang -D FV_BOUND --top fv_evq cs_pkg.sv fv_evq.sv
prep -flatten -top fv_evq

[files]
../rtl/cs_pkg.sv
../rtl/cs_credit_fifo.sv
../rtl/cs_evq_accept.sv
../rtl/cs_evq_credit.sv
../rtl/cs_evq_hold.sv
../rtl/cs_evq_order.sv
../rtl/cs_evq_scrub.sv
../rtl/cs_evq_s_lane.sv
../rtl/cs_evq_r_lane.sv
../rtl/cs_evq.sv
fv_evq_dut.sv
fv_evq.sv
