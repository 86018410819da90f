rtl/slice/crw_beat_enc.sv
rtl/slice/crw_beat_dec.sv
rtl/slice/crw_dat_row_enc.sv
rtl/slice/crw_dat_row_dec.sv
rtl/slice/crw_dat_ibuf.sv
rtl/slice/crw_dat_egr.sv
rtl/slice/crw_dat_corr.sv
rtl/slice/crw_dat_err.sv
rtl/slice/crw_dat_arr.sv
rtl/slice/crw_dat_buf.sv
rtl/slice/crw_dat.sv
rtl/slice/crw_mem_cam.sv
rtl/slice/crw_mem_wr.sv
rtl/slice/crw_mem_tab.sv
rtl/slice/crw_mem_rd.sv
rtl/slice/crw_mem.sv
