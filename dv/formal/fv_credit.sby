[tasks]
depth2
depth4
depth7

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --ignore-assertions --blackboxed-module fv_check -G Depth=2 --top fv_credit crw_credit.sv crw_credit_init.sv fv_credit.sv fv_check_stub.sv
depth4: read_slang --ignore-assertions --blackboxed-module fv_check -G Depth=4 --top fv_credit crw_credit.sv crw_credit_init.sv fv_credit.sv fv_check_stub.sv
depth7: read_slang --ignore-assertions --blackboxed-module fv_check -G Depth=7 --top fv_credit crw_credit.sv crw_credit_init.sv fv_credit.sv fv_check_stub.sv
read_verilog -formal -overwrite fv_check.v
hierarchy -top fv_credit
prep -top fv_credit
async2sync

[files]
../../rtl/common/crw_credit.sv
../../rtl/common/crw_credit_init.sv
fv_credit.sv
fv_check.v
fv_check_stub.sv
