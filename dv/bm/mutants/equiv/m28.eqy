# m28 against the RTL, in the top level at the formal size, where the egress
# scheduler drives pick_o above its two ports. The queue unit is the only
# reader of the picks. The pick nets are left unmatched, so the proof goes
# through the queue unit to its registers and outputs. The units that never
# see a pick are black boxes, whose inputs are still compared, and so is the
# SECDED decoder, which read_slang cannot elaborate ($onehot). One partition
# holds the rest.
[gold]
read_slang --ignore-assertions -D SYNTHESIS --blackboxed-module cs_secded_dec --blackboxed-module cs_bm_csr --blackboxed-module cs_bm_account --blackboxed-module cs_bm_freelist --blackboxed-module cs_bm_linkfc --top cs_bm_top_formal rtl/bm/cs_bm_pkg.sv rtl/cs_secded_enc.sv rtl/cs_secded_dec.sv rtl/cs_credit_fifo.sv rtl/cs_ram_1r1w.sv rtl/bm/cs_bm_freelist.sv rtl/bm/cs_bm_account_pkg.sv rtl/bm/cs_bm_account_decide.sv rtl/bm/cs_bm_account_xoff.sv rtl/bm/cs_bm_account.sv rtl/bm/cs_bm_ingress_pkg.sv rtl/bm/cs_bm_ingress_arb.sv rtl/bm/cs_bm_ingress_stall.sv rtl/bm/cs_bm_ingress.sv rtl/bm/cs_bm_queue.sv rtl/bm/cs_bm_pause.sv rtl/bm/cs_bm_egress.sv rtl/bm/cs_bm_linkfc.sv rtl/bm/cs_bm_csr_counter.sv rtl/bm/cs_bm_csr_axi.sv rtl/bm/cs_bm_csr_cmd.sv rtl/bm/cs_bm_csr_config.sv rtl/bm/cs_bm_csr_stats.sv rtl/bm/cs_bm_csr_log.sv rtl/bm/cs_bm_csr.sv rtl/bm/cs_bm_top.sv rtl/bm/cs_bm_top_formal.sv
prep -top cs_bm_top_formal

[gate]
read_slang --ignore-assertions -D SYNTHESIS --blackboxed-module cs_secded_dec --blackboxed-module cs_bm_csr --blackboxed-module cs_bm_account --blackboxed-module cs_bm_freelist --blackboxed-module cs_bm_linkfc --top cs_bm_top_formal rtl/bm/cs_bm_pkg.sv rtl/cs_secded_enc.sv rtl/cs_secded_dec.sv rtl/cs_credit_fifo.sv rtl/cs_ram_1r1w.sv rtl/bm/cs_bm_freelist.sv rtl/bm/cs_bm_account_pkg.sv rtl/bm/cs_bm_account_decide.sv rtl/bm/cs_bm_account_xoff.sv rtl/bm/cs_bm_account.sv rtl/bm/cs_bm_ingress_pkg.sv rtl/bm/cs_bm_ingress_arb.sv rtl/bm/cs_bm_ingress_stall.sv rtl/bm/cs_bm_ingress.sv rtl/bm/cs_bm_queue.sv rtl/bm/cs_bm_pause.sv build/bm/mutants/m28-equiv/rtl/bm/cs_bm_egress.sv rtl/bm/cs_bm_linkfc.sv rtl/bm/cs_bm_csr_counter.sv rtl/bm/cs_bm_csr_axi.sv rtl/bm/cs_bm_csr_cmd.sv rtl/bm/cs_bm_csr_config.sv rtl/bm/cs_bm_csr_stats.sv rtl/bm/cs_bm_csr_log.sv rtl/bm/cs_bm_csr.sv rtl/bm/cs_bm_top.sv rtl/bm/cs_bm_top_formal.sv
prep -top cs_bm_top_formal

[match *]
gold-nomatch u_top.walk_pick
gate-nomatch u_top.walk_pick
gold-nomatch u_top.u_egress.pick_o
gate-nomatch u_top.u_egress.pick_o
gold-nomatch u_top.u_queue.pick_i
gate-nomatch u_top.u_queue.pick_i

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
