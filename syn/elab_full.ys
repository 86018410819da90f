# =============================================================================
# elab_full.ys : elaborate the full-size design and check its structure
# =============================================================================

read_slang --ignore-assertions -DSYNTHESIS -f rtl/crw_hn.f syn/asap7_macros_bb.v --top crw_hn
hierarchy -check -top crw_hn
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top crw_hn
