rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
rtl/slice/crw_port_count.sv
rtl/slice/crw_slice_egress.sv
dv/unit/egress/tb_egress.sv
