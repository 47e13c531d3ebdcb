# =============================================================================
# cut.tcl : unit glue with its submodules cut out as ports
# =============================================================================

set top $::env(DESIGN_NAME)

# Unit flattened into its wrapper, cut submodules kept whole
foreach pattern $::env(BW_CUT_MODULES) {
  setattr -mod -set keep_hierarchy 1 ${pattern}*
}
flatten

# Cut submodules removed, their pins become ports
foreach pattern $::env(BW_CUT_MODULES) {
  expose -evert -sep __ $top/t:${pattern}*
}
hierarchy -top $top
opt_clean -purge

# A net between two cut submodules, or between a unit port and a cut
# submodule, would pass through the glue from one port to another. Each
# output bit driven straight from an input bit is made an internal wire, and
# every input bit that then drives nothing is dropped, so those nets run
# between the blocks and not through the glue layout. The ports are split
# into bits first because a port can mix such bits with glue logic.
splitnets -ports $top/x:*
insbuf $top
select -set from_input $top/i:* %co1:+\$_BUF_\[A\] $top/t:\$_BUF_ %i
select -set through $top/o:* %ci1:+\$_BUF_\[Y\] @from_input %i
select -set through_out @through %co1:+\$_BUF_\[Y\] $top/o:* %i
delete -output @through_out
opt_clean -purge

select -set loaded $top/t:* %ci1 $top/i:* %i
delete -input $top/i:* @loaded %d $top/w:clk $top/w:rst_n %u %d
opt_clean -purge
select -clear

# Port bits get plain names (slot_i[3] becomes slot_i_3_), because a name
# with brackets inside it is not a bus bit to the layout tools.
yosys rename -unescape $top/x:*
