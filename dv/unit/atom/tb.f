rtl/pkg/crw_pkg.sv
-f rtl/slice/atom.f
dv/unit/atom/tb_atom.sv
