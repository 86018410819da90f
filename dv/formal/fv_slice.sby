[tasks]
ci
safety
reach_fill
reach_retry
reach_fwd
reach_backinv
bound
bound_tight

[options]
ci: mode bmc
ci: depth 35
safety: mode bmc
safety: depth 37
reach_fill: mode bmc
reach_fill: depth 36
reach_retry: mode bmc
reach_retry: depth 36
reach_fwd: mode bmc
reach_fwd: depth 36
reach_backinv: mode bmc
reach_backinv: depth 36
bound: mode bmc
bound: depth 38
bound_tight: mode bmc
bound_tight: depth 40

[engines]
abc bmc3

[script]
ci: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
safety: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
reach_fill: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Reach=1 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
reach_retry: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Reach=2 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
reach_fwd: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Reach=3 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
reach_backinv: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Reach=4 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
bound: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Prompt=1 -G ReqCores=1 -G ReqLines=1 -G Bound=13 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
bound_tight: read_slang --ignore-assertions -DSYNTHESIS --blackboxed-module fv_check --blackboxed-module fv_assume --blackboxed-module fv_cover -G Prompt=1 -G ReqCores=1 -G ReqLines=1 -G Bound=12 -f rtl/crw_hn.f fv_slice.sv fv_check_stub.sv fv_assume_stub.sv fv_cover_stub.sv fv_fakeregfile.sv fv_fakeregfile_32x46.sv fv_fakeregfile_64x64.sv --top fv_slice
read_verilog -formal -overwrite fv_check.v fv_assume.v fv_cover.v
hierarchy -top fv_slice
prep -top fv_slice
flatten
memory_map
opt -fast
zinit -all
async2sync
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
fv_slice.sv
fv_check.v
fv_check_stub.sv
fv_assume.v
fv_assume_stub.sv
fv_cover.v
fv_cover_stub.sv
fv_fakeregfile.sv
fv_fakeregfile_32x46.sv
fv_fakeregfile_64x64.sv
rtl ../../rtl
