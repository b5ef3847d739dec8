# No cell address is lost or handed out twice. Task top: the shadow owner of
# every address on cs_bm_top_formal with the control unit cut, a bounded model
# check of depth 20. Task freelist: cs_bm_freelist alone, k-induction of
# depth 2. Both with smtbmc and bitwuzla.
[tasks]
top
freelist

[options]
top: mode bmc
top: depth 20
freelist: mode prove
freelist: depth 2

[engines]
smtbmc bitwuzla

[script]
top: read_slang --ignore-assertions --top fv_bm_top_dut cs_bm_pkg.sv cs_secded_enc.sv cs_credit_fifo.sv cs_ram_1r1w.sv cs_bm_freelist.sv cs_bm_account_pkg.sv cs_bm_account_decide.sv cs_bm_account_xoff.sv cs_bm_account.sv cs_bm_ingress_pkg.sv cs_bm_ingress_arb.sv cs_bm_ingress_stall.sv cs_bm_ingress.sv cs_bm_queue.sv cs_bm_pause.sv cs_bm_egress.sv cs_bm_linkfc.sv cs_bm_csr_counter.sv cs_bm_csr_axi.sv cs_bm_csr_cmd.sv cs_bm_csr_config.sv cs_bm_csr_stats.sv cs_bm_csr_log.sv cs_bm_csr.sv cs_bm_top.sv cs_bm_top_formal.sv fv_secded_dec.sv fv_bm_top_dut.sv
top: cutpoint fv_bm_top_dut/w:u_bm.u_top.conf fv_bm_top_dut/w:u_bm.u_top.input_enable
top: cutpoint fv_bm_top_dut/w:u_bm.u_top.soft_reset fv_bm_top_dut/w:u_bm.u_top.init_done
# Pauses only choose which queue starts, so any pause state will do.
top: cutpoint fv_bm_top_dut/w:u_bm.u_top.u_egress.paused
top: read_slang --top fv_bm_addresses cs_bm_pkg.sv fv_bm_env.sv fv_bm_addresses.sv
top: prep -flatten -top fv_bm_addresses
# The RAMs as flops make the unrolled steps cheaper for the solver.
top: memory_map
top: opt -fast
freelist: read_slang --ignore-assertions --top fv_bm_freelist_dut cs_bm_pkg.sv cs_secded_enc.sv cs_ram_1r1w.sv cs_bm_freelist.sv fv_secded_dec.sv fv_bm_freelist_dut.sv
freelist: read_slang --top fv_bm_addresses_freelist cs_bm_pkg.sv fv_bm_addresses_freelist.sv
freelist: prep -flatten -top fv_bm_addresses_freelist
freelist: memory_map
freelist: opt -fast

[files]
../../rtl/bm/cs_bm_pkg.sv
../../rtl/cs_secded_enc.sv
../../rtl/cs_credit_fifo.sv
../../rtl/cs_ram_1r1w.sv
../../rtl/bm/cs_bm_freelist.sv
../../rtl/bm/cs_bm_account_pkg.sv
../../rtl/bm/cs_bm_account_decide.sv
../../rtl/bm/cs_bm_account_xoff.sv
../../rtl/bm/cs_bm_account.sv
../../rtl/bm/cs_bm_ingress_pkg.sv
../../rtl/bm/cs_bm_ingress_arb.sv
../../rtl/bm/cs_bm_ingress_stall.sv
../../rtl/bm/cs_bm_ingress.sv
../../rtl/bm/cs_bm_queue.sv
../../rtl/bm/cs_bm_pause.sv
../../rtl/bm/cs_bm_egress.sv
../../rtl/bm/cs_bm_linkfc.sv
../../rtl/bm/cs_bm_csr_counter.sv
../../rtl/bm/cs_bm_csr_axi.sv
../../rtl/bm/cs_bm_csr_cmd.sv
../../rtl/bm/cs_bm_csr_config.sv
../../rtl/bm/cs_bm_csr_stats.sv
../../rtl/bm/cs_bm_csr_log.sv
../../rtl/bm/cs_bm_csr.sv
../../rtl/bm/cs_bm_top.sv
../../rtl/bm/cs_bm_top_formal.sv
fv_secded_dec.sv
fv_bm_env.sv
top: fv_bm_top_dut.sv
top: fv_bm_addresses.sv
freelist: fv_bm_freelist_dut.sv
freelist: fv_bm_addresses_freelist.sv
