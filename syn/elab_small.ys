# =============================================================================
# elab_small.ys : flatten the small build and check for loops
# =============================================================================

read_slang --ignore-assertions -DSYNTHESIS -f rtl/crw_hn.f syn/asap7_macros_bb.v syn/crw_hn_small.sv --top crw_hn_small
hierarchy -check -top crw_hn_small
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
