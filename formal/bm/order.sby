# Each queue sends its packets in append order and each packet's cells in the
# order they were taken (cs_bm_top_formal, control unit cut). Bounded model
# check of depth 22 with smtbmc and bitwuzla.
[options]
mode bmc
depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_bm_top_dut cs_bm_pkg.sv cs_secded_enc.sv cs_credit_fifo.sv cs_ram_1r1w.sv cs_bm_freelist.sv cs_bm_account_pkg.sv cs_bm_account_decide.sv cs_bm_account_xoff.sv cs_bm_account.sv cs_bm_ingress_pkg.sv cs_bm_ingress_arb.sv cs_bm_ingress_stall.sv cs_bm_ingress.sv cs_bm_queue.sv cs_bm_pause.sv cs_bm_egress.sv cs_bm_linkfc.sv cs_bm_csr_counter.sv cs_bm_csr_axi.sv cs_bm_csr_cmd.sv cs_bm_csr_config.sv cs_bm_csr_stats.sv cs_bm_csr_log.sv cs_bm_csr.sv cs_bm_top.sv cs_bm_top_formal.sv fv_secded_dec.sv fv_bm_top_dut.sv
cutpoint fv_bm_top_dut/w:u_bm.u_top.conf fv_bm_top_dut/w:u_bm.u_top.input_enable
cutpoint fv_bm_top_dut/w:u_bm.u_top.soft_reset fv_bm_top_dut/w:u_bm.u_top.init_done
# Pauses only choose which queue starts, so any pause state will do.
cutpoint fv_bm_top_dut/w:u_bm.u_top.u_egress.paused
read_slang --top fv_bm_order cs_bm_pkg.sv fv_bm_env.sv fv_bm_order.sv
prep -flatten -top fv_bm_order
# The RAMs as flops make the unrolled steps cheaper for the solver.
memory_map
opt -fast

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
fv_bm_top_dut.sv
fv_bm_env.sv
fv_bm_order.sv
