# Queues lose, duplicate and reorder nothing
# k-induction of depth 4 on cs_credit_fifo and on cs_evq with smtbmc and bitwuzla
[tasks]
credit_fifo
evq

[options]
mode prove
credit_fifo: depth 4
evq: depth 4

[engines]
smtbmc bitwuzla

[script]
credit_fifo: read_slang --ignore-assertions --top fv_credit_fifo_dut cs_pkg.sv cs_credit_fifo.sv fv_credit_fifo_dut.sv
credit_fifo: read_slang --top fv_credit_fifo cs_pkg.sv fv_credit_fifo.sv
credit_fifo: prep -flatten -top fv_credit_fifo
evq: read_slang --ignore-assertions --top fv_evq_dut cs_pkg.sv cs_credit_fifo.sv cs_evq_accept.sv cs_evq_credit.sv cs_evq_hold.sv cs_evq_order.sv cs_evq_scrub.sv cs_evq_s_lane.sv cs_evq_r_lane.sv cs_evq.sv fv_evq_dut.sv
evq: read_slang -D FV_ORDER --top fv_evq cs_pkg.sv fv_evq.sv
evq: prep -flatten -top fv_evq

[files]
../rtl/cs_pkg.sv
../rtl/cs_credit_fifo.sv
credit_fifo: fv_credit_fifo.sv
credit_fifo: fv_credit_fifo_dut.sv
evq: ../rtl/cs_evq_accept.sv
evq: ../rtl/cs_evq_credit.sv
evq: ../rtl/cs_evq_hold.sv
evq: ../rtl/cs_evq_order.sv
evq: ../rtl/cs_evq_scrub.sv
evq: ../rtl/cs_evq_s_lane.sv
evq: ../rtl/cs_evq_r_lane.sv
evq: ../rtl/cs_evq.sv
evq: fv_evq_dut.sv
evq: fv_evq.sv
