rtl/pkg/crw_pkg.sv
rtl/slice/crw_mnt_cmd.sv
rtl/slice/crw_mnt_scrub.sv
rtl/slice/crw_mnt.sv
dv/unit/mnt/tb_mnt.sv
