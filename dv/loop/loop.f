+incdir+dv/loop
dv/loop/cs_loop_pkg.sv
