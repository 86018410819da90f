dv/models/crw_ram_fault_pkg.sv
dv/models/crw_ram_1r1w_model.sv
