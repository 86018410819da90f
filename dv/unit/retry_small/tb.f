rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/xbar/crw_xbar_pick.sv
rtl/xbar/crw_xbar_retry_store.sv
rtl/xbar/crw_xbar_retry_pool.sv
rtl/xbar/crw_xbar_retry_pass.sv
rtl/xbar/crw_xbar_retry.sv
rtl/slice/crw_trk_alloc.sv
dv/unit/retry/tb_retry.sv
dv/unit/retry_small/tb_retry_small.sv
