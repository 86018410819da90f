[tasks]
depth2
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --ignore-assertions --blackboxed-module fv_check -G Depth=2 --top fv_fifo crw_fifo.sv crw_ram_flop.sv fv_fifo.sv fv_check_stub.sv
depth4: read_slang --ignore-assertions --blackboxed-module fv_check -G Depth=4 --top fv_fifo crw_fifo.sv crw_ram_flop.sv fv_fifo.sv fv_check_stub.sv
depth3: read_slang --ignore-assertions --blackboxed-module fv_check -G Depth=3 --top fv_fifo crw_fifo.sv crw_ram_flop.sv fv_fifo.sv fv_check_stub.sv
read_verilog -formal -overwrite fv_check.v
hierarchy -top fv_fifo
prep -top fv_fifo
async2sync

[files]
../../rtl/common/crw_fifo.sv
../../rtl/common/crw_ram_flop.sv
fv_fifo.sv
fv_check.v
fv_check_stub.sv
