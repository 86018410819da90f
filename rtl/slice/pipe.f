rtl/slice/crw_sf_entry_dec.sv
rtl/slice/crw_sf_victim.sv
rtl/slice/crw_sf.sv
rtl/slice/crw_snp_prot.sv
rtl/slice/crw_snp.sv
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
rtl/slice/crw_atom.sv
rtl/slice/crw_dat_mbuf.sv
rtl/slice/crw_slice_ingress.sv
rtl/slice/crw_port_count.sv
rtl/slice/crw_slice_egress.sv
rtl/slice/crw_slice.sv
