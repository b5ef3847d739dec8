rtl/cs_pkg.sv
rtl/cs_secded_enc.sv
rtl/cs_secded_dec.sv
rtl/cs_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
rtl/cs_ctxmem_store.sv
rtl/cs_ctxmem.sv
dv/unit/cs_ctxmem/tb_cs_ctxmem.sv
