+incdir+rtl/bm
rtl/bm/cs_bm_pkg.sv
rtl/cs_secded_enc.sv
rtl/cs_secded_dec.sv
rtl/cs_credit_fifo.sv
rtl/cs_ram_1r1w.sv
rtl/bm/cs_bm_freelist.sv
rtl/bm/cs_bm_account_pkg.sv
rtl/bm/cs_bm_account_decide.sv
rtl/bm/cs_bm_account_xoff.sv
rtl/bm/cs_bm_account.sv
rtl/bm/cs_bm_ingress_pkg.sv
rtl/bm/cs_bm_ingress_arb.sv
rtl/bm/cs_bm_ingress_stall.sv
rtl/bm/cs_bm_ingress.sv
rtl/bm/cs_bm_queue.sv
rtl/bm/cs_bm_pause.sv
rtl/bm/cs_bm_egress.sv
rtl/bm/cs_bm_linkfc.sv
rtl/bm/cs_bm_csr_counter.sv
rtl/bm/cs_bm_csr_axi.sv
rtl/bm/cs_bm_csr_cmd.sv
rtl/bm/cs_bm_csr_config.sv
rtl/bm/cs_bm_csr_stats.sv
rtl/bm/cs_bm_csr_log.sv
rtl/bm/cs_bm_csr.sv
rtl/bm/cs_bm_top.sv
rtl/bm/cs_bm_top_layout.sv
rtl/bm/cs_bm_top_formal.sv
