rtl/xbar/crw_xbar_pick.sv
rtl/xbar/crw_xbar_in.sv
rtl/xbar/crw_xbar_in_single.sv
rtl/xbar/crw_xbar_out.sv
rtl/xbar/crw_xbar_out_single.sv
rtl/xbar/crw_xbar_snp_in.sv
rtl/xbar/crw_xbar_retry_store.sv
rtl/xbar/crw_xbar_retry_pool.sv
rtl/xbar/crw_xbar_retry_pass.sv
rtl/xbar/crw_xbar_retry.sv
rtl/xbar/crw_xbar_port.sv
rtl/xbar/crw_xbar_link.sv
rtl/xbar/crw_xbar.sv
