rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
rtl/slice/crw_slice_ingress.sv
dv/unit/ingress/tb_ingress.sv
