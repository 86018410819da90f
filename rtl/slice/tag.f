rtl/slice/crw_tag_entry_dec.sv
rtl/slice/crw_tag_victim.sv
rtl/slice/crw_err_queue.sv
rtl/slice/crw_set_pipe.sv
rtl/slice/crw_tag.sv
rtl/slice/crw_mnt_cmd.sv
rtl/slice/crw_mnt_scrub.sv
rtl/slice/crw_mnt.sv
