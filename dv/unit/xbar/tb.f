rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f rtl/xbar/xbar.f
dv/unit/xbar/tb_xbar.sv
