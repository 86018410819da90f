rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f rtl/xbar/xbar.f
-f rtl/slice/tag.f
-f rtl/slice/datmem.f
-f rtl/slice/trk.f
-f rtl/slice/pipe.f
-f rtl/ras/ras.f
rtl/top/crw_hn.sv
