-f rtl/crw_hn.f
-f dv/models/models.f
+incdir+dv/env
dv/env/crw_tb_if.sv
dv/env/crw_tb_pkg.sv
dv/tb/tb_crw_hn.sv
