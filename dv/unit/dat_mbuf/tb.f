rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/slice/crw_beat_enc.sv
rtl/slice/crw_beat_dec.sv
rtl/slice/crw_atom.sv
rtl/slice/crw_dat_mbuf.sv
dv/unit/dat_mbuf/tb_dat_mbuf.sv
