rtl/cs_credit_fifo.sv
dv/unit/cs_credit_fifo/tb_cs_credit_fifo_checker.sv
dv/unit/cs_credit_fifo/tb_cs_credit_fifo.sv
