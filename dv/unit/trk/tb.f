rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/slice/trk.f
+incdir+dv/unit/trk
dv/unit/trk/tb_trk_env.sv
dv/unit/trk/tb_trk.sv
