+incdir+rtl
rtl/cs_pkg.sv
rtl/cs_secded_enc.sv
rtl/cs_secded_dec.sv
rtl/cs_credit_fifo.sv
rtl/cs_ram_1r1w.sv
rtl/cs_recip.sv
rtl/cs_evq.sv
rtl/cs_ctxmem.sv
rtl/cs_rate.sv
rtl/cs_pacer.sv
rtl/cs_rxest.sv
rtl/cs_egress.sv
rtl/cs_csr.sv
rtl/cs_top.sv
