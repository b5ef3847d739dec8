# m32 against the RTL, in the link flow control unit at the full size. The
# loop writes candidate before every read, so its default is never read and
# the two netlists hold the same registers. One partition holds the unit.
[gold]
read_slang --ignore-assertions -D SYNTHESIS --top cs_bm_linkfc rtl/bm/cs_bm_pkg.sv rtl/bm/cs_bm_linkfc.sv
prep -top cs_bm_linkfc

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top cs_bm_linkfc rtl/bm/cs_bm_pkg.sv build/bm/mutants/m32-equiv/rtl/bm/cs_bm_linkfc.sv
prep -top cs_bm_linkfc

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
