+define+CRW_TB_SELFTEST
rtl/pkg/crw_pkg.sv
dv/models/crw_ram_fault_pkg.sv
+incdir+dv/env
dv/env/crw_tb_if.sv
dv/env/crw_tb_pkg.sv
dv/env/crw_tb_home.sv
dv/tb/tb_crw_hn.sv
