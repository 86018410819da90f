rtl/slice/crw_pipe_dec.sv
rtl/slice/crw_pipe_hdr.sv
rtl/slice/crw_pipe_dwq.sv
rtl/slice/crw_pipe.sv
rtl/slice/crw_slice_ingress.sv
rtl/slice/crw_slice_egress.sv
rtl/slice/crw_slice.sv
