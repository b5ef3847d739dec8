rtl/cs_secded_enc.sv
rtl/cs_secded_dec.sv
dv/unit/cs_secded/tb_cs_secded.sv
