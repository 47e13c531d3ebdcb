# =============================================================================
# elab.ys : whole-design structural checks with Yosys
# =============================================================================

read_slang -DSYNTHESIS -f rtl/bw_top.f --top bw_top
hierarchy -check -top bw_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
tee -o build/elab/stat.txt stat
