rtl/pkg/crw_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/slice/crw_pipe_pkg.sv
rtl/slice/crw_pipe_coh.sv
rtl/slice/crw_pipe_coh_io.sv
rtl/slice/crw_pipe_dec.sv
rtl/slice/crw_pipe_hdr.sv
rtl/slice/crw_pipe_dwq.sv
rtl/slice/crw_mnt_dec.sv
rtl/slice/crw_pipe_p4.sv
rtl/slice/crw_pipe_mrd.sv
rtl/slice/crw_pipe_dlv.sv
rtl/slice/crw_pipe.sv
dv/unit/pipe/tb_pipe_pkg.sv
dv/unit/pipe/tb_pipe_tag.sv
dv/unit/pipe/tb_pipe_dat.sv
dv/unit/pipe/tb_pipe_mem.sv
dv/unit/pipe/tb_pipe.sv
