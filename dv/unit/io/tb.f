rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/io/io.f
dv/unit/io/tb_io.sv
