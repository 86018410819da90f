--timescale 1ns/10ps
rtl/pkg/crw_pkg.sv
dv/models/crw_ram_fault_pkg.sv
+incdir+dv/env
dv/env/crw_tb_if.sv
dv/env/crw_tb_pkg.sv
dv/gate/crw_hn_gate.sv
dv/tb/tb_crw_hn.sv
