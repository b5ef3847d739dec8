dv/bm/sva/sva_bm_answer.sv
dv/bm/sva/sva_bm_order.sv
dv/bm/sva/sva_bm_addresses.sv
dv/bm/sva/sva_bm_counters.sv
