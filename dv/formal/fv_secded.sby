[tasks]
data64
data33
data12

[options]
mode prove

[engines]
abc pdr

[script]
data64: read_slang --ignore-assertions --blackboxed-module fv_check -G DataWidth=64 --top fv_secded crw_ecc_pkg.sv crw_secded_enc.sv crw_secded_dec.sv fv_secded.sv fv_check_stub.sv
data33: read_slang --ignore-assertions --blackboxed-module fv_check -G DataWidth=33 --top fv_secded crw_ecc_pkg.sv crw_secded_enc.sv crw_secded_dec.sv fv_secded.sv fv_check_stub.sv
data12: read_slang --ignore-assertions --blackboxed-module fv_check -G DataWidth=12 --top fv_secded crw_ecc_pkg.sv crw_secded_enc.sv crw_secded_dec.sv fv_secded.sv fv_check_stub.sv
read_verilog -formal -overwrite fv_check.v
hierarchy -top fv_secded
prep -top fv_secded

[files]
../../rtl/common/crw_ecc_pkg.sv
../../rtl/common/crw_secded_enc.sv
../../rtl/common/crw_secded_dec.sv
fv_secded.sv
fv_check.v
fv_check_stub.sv
