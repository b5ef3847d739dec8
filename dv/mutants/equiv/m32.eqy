# m32 against the RTL. count and written differ where they are not used (no
# write, or reopen taking priority), so they and the decision they come from
# are left unmatched, and the window registers and outputs are compared.
[gold]
read_slang --ignore-assertions -D SYNTHESIS --top cs_egress_window rtl/cs_pkg.sv rtl/cs_egress_window.sv
prep -top cs_egress_window

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top cs_egress_window rtl/cs_pkg.sv build/mutants/m32-equiv/rtl/cs_egress_window.sv
prep -top cs_egress_window

[match *]
gold-nomatch count
gate-nomatch count
gold-nomatch written
gate-nomatch written
gold-nomatch reopen
gate-nomatch reopen
gold-nomatch close
gate-nomatch close
gold-nomatch fold
gate-nomatch fold

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
