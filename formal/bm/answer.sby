# Every taken cell is answered three cycles after its take, and every cell
# presented is taken within (in_depth + 1) * num_input cycles (cs_bm_ingress)
# k-induction of depth 4 with smtbmc and bitwuzla
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_bm_ingress_dut cs_bm_pkg.sv cs_credit_fifo.sv cs_bm_ingress_pkg.sv cs_bm_ingress_arb.sv cs_bm_ingress_stall.sv cs_bm_ingress.sv fv_bm_ingress_dut.sv
read_slang --top fv_bm_answer cs_bm_pkg.sv fv_bm_env.sv fv_bm_answer.sv
prep -flatten -top fv_bm_answer

[files]
../../rtl/bm/cs_bm_pkg.sv
../../rtl/cs_credit_fifo.sv
../../rtl/bm/cs_bm_ingress_pkg.sv
../../rtl/bm/cs_bm_ingress_arb.sv
../../rtl/bm/cs_bm_ingress_stall.sv
../../rtl/bm/cs_bm_ingress.sv
fv_bm_ingress_dut.sv
fv_bm_env.sv
fv_bm_answer.sv
