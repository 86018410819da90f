[tasks]
n3
n4
n16

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang --ignore-assertions --blackboxed-module fv_check -G N=3 --top fv_rr_arb crw_rr_arb.sv fv_rr_arb.sv fv_check_stub.sv
n4: read_slang --ignore-assertions --blackboxed-module fv_check -G N=4 --top fv_rr_arb crw_rr_arb.sv fv_rr_arb.sv fv_check_stub.sv
n16: read_slang --ignore-assertions --blackboxed-module fv_check -G N=16 --top fv_rr_arb crw_rr_arb.sv fv_rr_arb.sv fv_check_stub.sv
read_verilog -formal -overwrite fv_check.v
hierarchy -top fv_rr_arb
prep -top fv_rr_arb
async2sync

[files]
../../rtl/common/crw_rr_arb.sv
fv_rr_arb.sv
fv_check.v
fv_check_stub.sv
