dv/sva/sva_credit_fifo.sv
dv/sva/sva_queues.sv
dv/sva/sva_answer_bound.sv
dv/sva/sva_pacer_order.sv
dv/sva/sva_rate_bounds.sv
dv/sva/sva_forwarding.sv
dv/sva/sva_pacer_forwarding.sv
