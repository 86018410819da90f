rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/slice/crw_snp.sv
rtl/slice/crw_snp_prot.sv
dv/unit/snp/tb_snp.sv
