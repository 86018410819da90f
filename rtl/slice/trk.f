rtl/slice/crw_trk_pick.sv
rtl/slice/crw_trk_cand.sv
rtl/slice/crw_trk_alloc.sv
rtl/slice/crw_trk_cam.sv
rtl/slice/crw_trk_entry.sv
rtl/slice/crw_trk_state.sv
rtl/slice/crw_trk_vic.sv
rtl/slice/crw_trk_ackw.sv
rtl/slice/crw_trk_queue.sv
rtl/slice/crw_trk_issue.sv
rtl/slice/crw_trk.sv
