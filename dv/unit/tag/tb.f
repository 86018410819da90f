rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/slice/tag.f
dv/unit/tag/tb_tag_bench.sv
dv/unit/tag/tb_tag.sv
