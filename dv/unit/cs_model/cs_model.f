rtl/cs_pkg.sv
-f dv/model/model.f
+incdir+dv/unit/cs_model
dv/unit/cs_model/tb_cs_model.sv
