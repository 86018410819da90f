rtl/io/crw_io_pkg.sv
rtl/io/crw_io_queue.sv
rtl/io/crw_io_rd.sv
rtl/io/crw_io_wdata.sv
rtl/io/crw_io_wr.sv
rtl/io/crw_io_issue.sv
rtl/io/crw_io.sv
