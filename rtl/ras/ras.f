rtl/ras/crw_ras_pkg.sv
rtl/ras/crw_ras_apb.sv
rtl/ras/crw_ras_err.sv
rtl/ras/crw_ras.sv
