rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
dv/unit/common/tb_secded_check.sv
dv/unit/common/tb_common.sv
