rtl/pkg/crw_pkg.sv
-f rtl/ras/ras.f
dv/unit/ras/tb_ras_model.sv
dv/unit/ras/tb_ras.sv
