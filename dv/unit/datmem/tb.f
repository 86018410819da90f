rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/slice/datmem.f
dv/unit/datmem/tb_datmem_axi.sv
dv/unit/datmem/tb_datmem_mem.sv
dv/unit/datmem/tb_datmem_dat.sv
dv/unit/datmem/tb_datmem.sv
