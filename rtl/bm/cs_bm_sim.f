-f rtl/bm/cs_bm.f
rtl/sim/fakeregfile_128x64.sv
