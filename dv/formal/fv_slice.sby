[tasks]
ci
safety
cover
bound
bound_tight

[options]
ci: mode bmc
ci: depth 20
safety: mode bmc
safety: depth 30
cover: mode cover
cover: depth 45
bound: mode bmc
bound: depth 36
bound_tight: mode bmc
bound_tight: depth 36

[engines]
smtbmc yices

[script]
ci: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
safety: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
cover: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
bound: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Prompt=1 -G Bound=26 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
bound_tight: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Prompt=1 -G Bound=25 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
read_verilog -formal -overwrite fv_check.v fv_assume.v fv_cover.v
hierarchy -top fv_slice
prep -top fv_slice
flatten
memory_map
opt -fast
zinit -all
async2sync
opt -fast

[files]
fv_slice.sv
fv_check.v
fv_check_stub.sv
fv_assume.v
fv_assume_stub.sv
fv_cover.v
fv_cover_stub.sv
fv_fakeregfile_32x46.sv
fv_fakeregfile_64x64.sv
rtl ../../rtl
