+incdir+rtl
rtl/cs_pkg.sv
rtl/cs_secded_enc.sv
rtl/cs_secded_dec.sv
rtl/cs_credit_fifo.sv
rtl/cs_ram_1r1w.sv
rtl/cs_recip.sv
rtl/cs_evq_accept.sv
rtl/cs_evq_credit.sv
rtl/cs_evq_hold.sv
rtl/cs_evq_order.sv
rtl/cs_evq_scrub.sv
rtl/cs_evq_s_lane.sv
rtl/cs_evq_r_lane.sv
rtl/cs_evq.sv
rtl/cs_ctxmem_store.sv
rtl/cs_ctxmem.sv
rtl/cs_rate_step.sv
rtl/cs_rate.sv
rtl/cs_pacer.sv
rtl/cs_rxest_mean.sv
rtl/cs_rxest_resize.sv
rtl/cs_rxest.sv
rtl/cs_egress_rate.sv
rtl/cs_egress_window.sv
rtl/cs_egress.sv
rtl/cs_csr_axi.sv
rtl/cs_csr_cmd.sv
rtl/cs_csr_counter.sv
rtl/cs_csr_div.sv
rtl/cs_csr_log.sv
rtl/cs_csr_mul.sv
rtl/cs_csr_param.sv
rtl/cs_csr_stats.sv
rtl/cs_csr.sv
rtl/cs_top.sv
rtl/cs_top_layout.sv
rtl/cs_top_formal.sv
