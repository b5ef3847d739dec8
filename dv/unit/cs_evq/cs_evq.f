rtl/cs_pkg.sv
rtl/cs_credit_fifo.sv
rtl/cs_evq_credit.sv
rtl/cs_evq_order.sv
rtl/cs_evq_hold.sv
rtl/cs_evq_accept.sv
rtl/cs_evq_scrub.sv
rtl/cs_evq_s_lane.sv
rtl/cs_evq_r_lane.sv
rtl/cs_evq.sv
dv/unit/cs_evq/tb_cs_evq.sv
