rtl/pkg/crw_pkg.sv
rtl/slice/crw_port_count.sv
dv/unit/count/tb_count_bench.sv
dv/unit/count/tb_count.sv
