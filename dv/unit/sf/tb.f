rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/ras/crw_ras_pkg.sv
rtl/ras/crw_ras_err.sv
rtl/slice/crw_err_queue.sv
rtl/slice/crw_set_pipe.sv
rtl/slice/crw_sf_entry_dec.sv
rtl/slice/crw_sf_victim.sv
rtl/slice/crw_sf.sv
dv/unit/sf/tb_sf_bench.sv
dv/unit/sf/tb_sf_dup_bench.sv
dv/unit/sf/tb_sf.sv
