# =============================================================================
# config.mk : OpenROAD flow settings for synthesis and layout
# =============================================================================

BW_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BW_CONFIG ?= BW_CFG_MAX

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM         = asap7
export DESIGN_NAME     ?= bw_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES    = $(addprefix $(BW_ROOT)/,$(filter rtl/%.sv,$(shell cat $(BW_ROOT)/rtl/bw_top.f)))
export VERILOG_DEFINES  = -DBW_CONFIG=$(BW_CONFIG) -DBW_MACROS -DSYNTHESIS
export SDC_FILE         = $(BW_ROOT)/syn/bw_top.sdc

# Timing repair may add buffers up to 40 percent of the instances. The
# header window enters the parser designs' flops straight from their ports,
# 1,024 bits that each need hold buffers, and in bw_hdr_entry repair stopped
# at the stock 20 percent with 12 ps still to repair.
export BW_MAX_BUFFER_PERCENT = 40
export PRE_CTS_TCL           = $(BW_ROOT)/syn/buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(BW_ROOT)/syn/buffer_limit.tcl

# port delays of the untimed crossings of a submodule layout, sourced by
# syn/bw_top.sdc where the file exists (make boundary-delays)
export BW_PORT_DELAYS   = $(BW_ROOT)/syn/port_delays/$(BW_CONFIG)/$(DESIGN_NICKNAME).tcl

# a unit laid out alone takes the build's sizes, not its own default
export VERILOG_TOP_PARAMS = $(if $(filter bw_top,$(DESIGN_NAME)),,CFG bw_pkg::$(BW_CONFIG))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

# Resource sharing did not finish on the LPM unit within 20 minutes at
# BW_CFG_MAX, so that unit alone is synthesized without it.
ifeq ($(DESIGN_NAME),bw_lpm)
export SYNTH_ARGS          = -noabc -noshare
endif

# The error event select of the LPM unit names a bank for each of its
# sources, a loop over every bank per source, which passes the frontend's
# default unroll limit of 4,000 iterations.
export SYNTH_SLANG_ARGS    = --unroll-limit=65536

# ABC's speed script ran for 49 and 56 minutes on the ACL walk and LPM units
# at BW_CFG_MAX without finishing, so those two units and the parser, the
# other large unit, are mapped with its area script, which maps once where
# the speed script iterates five times.
ifneq ($(filter $(DESIGN_NAME),bw_lpm bw_acl_walk bw_hdr_parse),)
export ABC_AREA            = 1
endif

# Flat at BW_CFG_MAX, ABC's area script passed the 6 GB allowed for one
# synthesis run on the LPM unit (410,000 gates, after 22 minutes) and on the
# ACL walk (187,000 gates, after 4 minutes), and earlier runs of the ACL
# bucket were stopped for memory in ABC twice. These units keep their stages,
# levels or banks as modules of their own, which ABC maps one by one.
ifeq ($(DESIGN_NAME),bw_lpm)
export BW_KEEP_MODULES = bw_lpm_stage*
endif
ifeq ($(DESIGN_NAME),bw_acl_walk)
export BW_KEEP_MODULES = bw_acl_level*
endif
ifeq ($(DESIGN_NAME),bw_acl_bucket)
export BW_KEEP_MODULES = bw_tbl_bank*
endif
ifneq ($(BW_KEEP_MODULES),)
export SYNTH_CANONICALIZE_TCL = $(BW_ROOT)/syn/keep.tcl
endif

# The glue of bw_top alone: every unit instance is cut out and its pins
# become ports with the unit port delays (make synth SYNTH_UNITS=bw_top_glue).
ifeq ($(BW_GLUE),1)
export DESIGN_NICKNAME        = bw_top_glue
export SYNTH_CANONICALIZE_TCL = $(BW_ROOT)/syn/glue.tcl
endif

export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE      =

# -----------------------------------------------------------------------------
# Macros of the RAM wrappers
# -----------------------------------------------------------------------------

BW_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
            fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(BW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and layout
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Pins go on two layers in each direction, M4 and M6 on the left and right
# edges, M5 and M7 on the top and bottom. At the placer's two-track spacing
# that is 18.2 pins per um of edge, where M4 and M5 alone gave 10.4, so a
# port-bound core is about a third of the area. The router's time and memory
# follow the area that holds cells or wires (doc/implementation.rst
# section 6).
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Units whose ports outnumber their cells' share of the edge get a core of
# about twice the perimeter that the pins need (0.055 um of edge per port),
# so that the pins do not fill the whole edge.
ifeq ($(DESIGN_NAME),bw_admit)
# 2,530 ports, 716 um2 of cells
export CORE_UTILIZATION = 15
# Hold repaired to a margin of zero before routing missed by 1.4 ps at the
# fast corner after routing.
export HOLD_SLACK_MARGIN = 20
endif
ifeq ($(DESIGN_NAME),bw_ecc)
# 2,725 ports, about 2,700 um2 of cells
export CORE_UTILIZATION = 40
endif
ifeq ($(DESIGN_NAME),bw_key_build)
# 4,852 ports, about 7,900 um2 of cells and macros
export CORE_UTILIZATION = 40
# The stock macro placer stands the three macros along the whole left core
# edge, and global routing overflowed between them and the pins of that
# edge. No pins are placed there.
export PLACE_PINS_ARGS  = -exclude left:*
endif
ifeq ($(DESIGN_NAME),bw_update)
# 3,892 ports, about 6,800 um2 of cells and macros
export CORE_UTILIZATION = 40
endif

# Detailed routing of bw_ecmp did not converge with the macro placer's
# arrangement and 2 um halos. Its macros now stand in one row, each with a
# 12 um channel on its pin side for the escapes and the cells that drive
# them (a 2048x39 macro has 92 signal pins along its 167 um edge).
ifeq ($(DESIGN_NAME),bw_ecmp)
export MACRO_PLACEMENT_TCL = $(BW_ROOT)/syn/macro_row.tcl
export BW_MACRO_CHANNEL    = 12
export CORE_UTILIZATION    = 35
endif

# -----------------------------------------------------------------------------
# Units laid out as their submodules (make pnr)
# -----------------------------------------------------------------------------

# A unit above 40,000 cells at BW_CFG_MIN is laid out as its submodules. The
# parts of the update unit and the entry and result registers of the parser
# (bw_hdr_entry, bw_hdr_result) get CFG and otherwise their own default
# values, so they are laid out under their own names. Every other submodule
# is wrapped in syn/sub/ with exactly the parameters that its unit gives it,
# and so is each unit for its glue.
ifneq ($(wildcard $(BW_ROOT)/syn/sub/$(DESIGN_NAME).sv),)
export VERILOG_FILES += $(BW_ROOT)/syn/sub/$(DESIGN_NAME).sv
endif

# Index parameter of each wrapper of several instances
BW_INDEX_PARAM.bw_hdr_parse_pnr_step  = STEP
BW_INDEX_PARAM.bw_lpm_pnr_node        = STAGE IPV6
BW_INDEX_PARAM.bw_em_pnr_flow_choice  = CHOICE
BW_INDEX_PARAM.bw_acl_walk_pnr_level  = LEVEL
BW_INDEX_PARAM.bw_acl_bucket_pnr_bank = SLOT

# Such a wrapper takes its instance from BW_INDEX (make pnr with an entry
# design:index). A wrapper with several index parameters takes their values
# in the order listed, joined by underscores (STAGE IPV6 as 4_1). The run
# keeps the wrapper's module name, and its folders and reports are named
# after the instance (bw_lpm_pnr_node_4_1).
BW_INDEX        ?=
BW_INDEX_PARAM   = $(BW_INDEX_PARAM.$(DESIGN_NAME))
BW_INDEX_VALUES  = $(subst _, ,$(BW_INDEX))
ifneq ($(BW_INDEX_PARAM),)
ifneq ($(words $(BW_INDEX_VALUES)),$(words $(BW_INDEX_PARAM)))
$(error $(DESIGN_NAME) needs BW_INDEX, the values of its parameters $(BW_INDEX_PARAM) joined by underscores)
endif
export VERILOG_TOP_PARAMS += $(subst @, ,$(join $(addsuffix @,$(BW_INDEX_PARAM)),$(BW_INDEX_VALUES)))
export DESIGN_NICKNAME     = $(DESIGN_NAME)_$(BW_INDEX)
else ifneq ($(BW_INDEX),)
$(error $(DESIGN_NAME) has no index parameter for BW_INDEX $(BW_INDEX))
endif

# The glue designs hold the logic of a unit's own file. syn/cut.tcl removes
# the submodules named here and turns their pins into ports.
ifeq ($(DESIGN_NAME),bw_hdr_parse_pnr_glue)
export BW_CUT_MODULES = bw_hdr_entry bw_hdr_step bw_hdr_result
endif
ifeq ($(DESIGN_NAME),bw_lpm_pnr_glue)
export BW_CUT_MODULES = bw_lpm_stage bw_tbl_bank bw_lpm_ret
endif
ifeq ($(DESIGN_NAME),bw_em_pnr_glue)
export BW_CUT_MODULES = bw_em_table
endif
ifeq ($(DESIGN_NAME),bw_em_pnr_flow_glue)
export BW_CUT_MODULES = bw_tbl_bank bw_em_stash bw_em_match bw_em_ret
endif
ifeq ($(DESIGN_NAME),bw_acl_walk_pnr_glue)
export BW_CUT_MODULES = bw_acl_level bw_acl_walk_ret
endif
ifeq ($(DESIGN_NAME),bw_acl_bucket_pnr_glue)
export BW_CUT_MODULES = bw_tbl_bank bw_acl_match bw_acl_bucket_key bw_acl_bucket_ret
endif
# Parser step 8 missed hold at the fast corner by 0.1 ps after routing
# with repair to a margin of zero, and the steps share their port paths.
ifeq ($(DESIGN_NAME),bw_hdr_parse_pnr_step)
export HOLD_SLACK_MARGIN = 10
endif

# Hold repaired to a margin of zero before routing missed by 4.7 ps at the
# fast corner after routing, on the reset removal checks among others.
ifeq ($(DESIGN_NAME),bw_update_exec)
export HOLD_SLACK_MARGIN = 20
endif
# Hold repaired to a margin of zero met after global routing and missed by
# 24.5 ps at the fast corner after detailed routing, from the write data
# inputs into the command queue macros.
ifeq ($(DESIGN_NAME),bw_update_axi)
export HOLD_SLACK_MARGIN = 35
endif
ifeq ($(DESIGN_NAME),bw_update_pnr_glue)
export BW_CUT_MODULES = bw_update_axi bw_update_cmd bw_update_exec
# Hold repaired to a margin of zero before routing missed by 2.8 ps at the
# fast corner after routing, and a margin of 20 ps reached the buffer limit
# of hold repair in clock tree synthesis.
export HOLD_SLACK_MARGIN = 8
endif
ifneq ($(BW_CUT_MODULES),)
export SYNTH_CANONICALIZE_TCL = $(BW_ROOT)/syn/cut.tcl
endif

# Five of the designs repaired to a hold margin of zero before routing
# missed hold at the fast corner after routing, by 0.1 to 24.5 ps. The
# designs below, with flops and no margin of their own above, are repaired
# to 10 ps.
BW_HOLD_MARGIN_10 = bw_lpm_pnr_glue bw_em_pnr_glue bw_em_pnr_flow_glue bw_em_pnr_flow_match \
                    bw_em_pnr_flow_stash bw_acl_bucket_pnr_glue bw_acl_bucket_pnr_match \
                    bw_acl_walk_pnr_glue
ifneq ($(filter $(DESIGN_NAME),$(BW_HOLD_MARGIN_10)),)
export HOLD_SLACK_MARGIN = 10
endif

# Hold into the write data of the macros is lost in detailed routing, 24.5 ps
# in bw_update_axi and 21 ps in bw_ecmp, whose run with a 10 ps margin met
# hold after global routing and ended at -11.2 ps at the fast corner. The
# designs with macros are repaired to 35 ps.
BW_HOLD_MARGIN_35 = bw_ecmp bw_csr_stats bw_lpm_pnr_result_bank bw_em_pnr_host \
                    bw_acl_bucket_pnr_bank bw_acl_walk_pnr_level bw_lpm_pnr_node bw_lpm_pnr_l0_bank
ifneq ($(filter $(DESIGN_NAME),$(BW_HOLD_MARGIN_35)),)
export HOLD_SLACK_MARGIN = 35
endif
# bw_key_build met hold to the 35 ps margin after global routing and ended
# at -5.5 ps at the fast corner, from init_i through two gates into the
# write enable of a VRF table macro, whose hold time is 50 ps.
ifeq ($(DESIGN_NAME),bw_key_build)
export HOLD_SLACK_MARGIN = 60
endif

# The same pin rule as for the units above. The cell areas are estimates
# from a Yosys count without ABC, scaled by the unit's synthesized cells and
# area per cell (doc/implementation.rst section 6.2). Below 2 percent the
# value is given to a tenth.
ifeq ($(DESIGN_NAME),bw_acl_bucket_key)
# 655 ports, about 150 um2 of cells, few enough for the default
export CORE_UTILIZATION = 40
endif
ifeq ($(DESIGN_NAME),bw_acl_bucket_pnr_glue)
# 777 ports, about 340 um2 of cells, few enough for the default
export CORE_UTILIZATION = 40
endif
ifeq ($(DESIGN_NAME),bw_hdr_parse_pnr_glue)
# 136 ports, about 130 um2 of cells, few enough for the default
export CORE_UTILIZATION = 40
endif
ifeq ($(DESIGN_NAME),bw_hdr_result)
# 2,224 ports, about 210 um2 of cells
export CORE_UTILIZATION = 6
endif
ifeq ($(DESIGN_NAME),bw_hdr_entry)
# 3,340 ports, about 360 um2 of cells
export CORE_UTILIZATION = 4
endif
ifeq ($(DESIGN_NAME),bw_em_pnr_glue)
# 2,971 ports, about 390 um2 of cells
export CORE_UTILIZATION = 6
endif
# The read return slices are wide ORs, which synthesis maps to about 60 um2
# where the estimate gave 440. At 10 percent the pin placer found room for
# 1,784 of the 2,403 pins of bw_acl_bucket_ret and asked for 308 um of die
# edge, so both slices take about twice that edge from the synthesized area.
ifeq ($(DESIGN_NAME),bw_acl_walk_ret)
# 2,670 ports, about 66 um2 of cells after synthesis (nine sources to eight)
export CORE_UTILIZATION = 0.3
endif
ifeq ($(DESIGN_NAME),bw_acl_bucket_ret)
# 2,403 ports, 58 um2 of cells after synthesis
export CORE_UTILIZATION = 0.3
endif
# The LPM slices gate every source with its valid bit, which synthesis maps
# to AO22 cells. At the pin rule from the synthesized area a slice placed
# its 2,897 pins and routed on a die of 92 um (doc/implementation.rst
# section 6).
ifeq ($(DESIGN_NAME),bw_lpm_ret)
# 2,897 ports, 242 um2 of cells after synthesis
export CORE_UTILIZATION = 3
endif
ifeq ($(DESIGN_NAME),bw_lpm_pnr_glue)
# 1,190 ports, 484 um2 of cells after synthesis, few enough for the default
export CORE_UTILIZATION = 40
endif
# The EM flow table's merge of its three returns, its entry compare and its
# glue, also from their synthesized area
ifeq ($(DESIGN_NAME),bw_em_ret)
# 3,196 ports, 162 um2 of cells after synthesis
export CORE_UTILIZATION = 2
endif
ifeq ($(DESIGN_NAME),bw_em_pnr_flow_glue)
# 1,585 ports, 318 um2 of cells after synthesis
export CORE_UTILIZATION = 16
endif
ifeq ($(DESIGN_NAME),bw_em_pnr_flow_match)
# 1,699 ports, 744 um2 of cells after synthesis
export CORE_UTILIZATION = 34
# Each of the 1,300 entry word flops takes its data straight from an input
# port. Hold repair in clock tree synthesis stopped at the
# limit of 40 percent after 2,120 buffers, 1.4 ps short of zero.
export BW_MAX_BUFFER_PERCENT = 100
endif
ifeq ($(DESIGN_NAME),bw_acl_bucket_pnr_match)
# 826 ports, about 720 um2 of cells, few enough for the default
export CORE_UTILIZATION = 40
endif
ifeq ($(DESIGN_NAME),bw_acl_walk_pnr_glue)
# 2,443 ports, about 760 um2 of cells
export CORE_UTILIZATION = 17
endif
ifeq ($(DESIGN_NAME),bw_update_cmd)
# 1,044 ports, about 970 um2 of cells
export CORE_UTILIZATION = 40
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-8)
# 2,552 ports, about 1,200 um2 of cells
export CORE_UTILIZATION = 21
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-7)
# 2,896 ports, about 1,500 um2 of cells
export CORE_UTILIZATION = 21
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-6)
# 3,136 ports, about 1,700 um2 of cells
export CORE_UTILIZATION = 21
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-5)
# 3,408 ports, about 1,900 um2 of cells
export CORE_UTILIZATION = 21
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-4)
# 3,584 ports, about 2,000 um2 of cells
export CORE_UTILIZATION = 18
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-3)
# 3,712 ports, about 2,100 um2 of cells
export CORE_UTILIZATION = 18
endif
ifeq ($(DESIGN_NAME),bw_em_pnr_flow_stash)
# 2,944 ports, about 2,900 um2 of cells
export CORE_UTILIZATION = 40
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-2)
# 3,936 ports, about 2,300 um2 of cells
export CORE_UTILIZATION = 18
endif
ifeq ($(DESIGN_NAME),bw_update_exec)
# 4,427 ports, about 2,800 um2 of cells
export CORE_UTILIZATION = 18
endif
ifeq ($(DESIGN_NAME)-$(BW_INDEX),bw_hdr_parse_pnr_step-1)
# 4,208 ports, about 2,500 um2 of cells
export CORE_UTILIZATION = 18
endif

# The stock macro placer clustered the eight 256x256 macros of the ACL
# bucket bank, and three wire buffers that repair put over the cluster after
# global routing found no legal site. In rows with the 12 um channels of
# bw_ecmp, global routing of that bank then ended with overflow beside the
# macro pins, because a 256x256 macro has about 530 signal pins on its 84 um
# edge, where a 2048x39 macro has 92 on 167 um. The LPM node stages and
# level-0 bank, the EM tables, the ACL levels and the ACL bucket banks
# therefore take rows with 30 um channels, beside every macro and between
# the rows, at 25 percent utilization so that the rows fit the core.
ifneq ($(filter $(DESIGN_NAME),bw_lpm_pnr_node bw_lpm_pnr_l0_bank bw_em_pnr_host bw_em_pnr_flow_choice bw_acl_walk_pnr_level bw_acl_bucket_pnr_bank),)
export MACRO_PLACEMENT_TCL = $(BW_ROOT)/syn/macro_row.tcl
export BW_MACRO_CHANNEL    = 30
export CORE_UTILIZATION    = 25
endif

# The flow choice bank at 2,777 ps ended global routing with 355 overflows
# in the channel left of the third macro of the lower row, after hold repair
# had added 13,857 buffers. The choice and bucket banks, each with eight
# 256x256 macros, therefore take 45 um channels at 20 percent, which still
# fits four macros in a row.
ifneq ($(filter $(DESIGN_NAME),bw_em_pnr_flow_choice bw_acl_bucket_pnr_bank),)
export BW_MACRO_CHANNEL    = 45
export CORE_UTILIZATION    = 20
endif

# The flow choice bank passed setup after routing but missed hold at the
# fast corner by 16 ps, from the operation FIFO into the macro data inputs,
# after repair to a margin of zero before routing, and by 4.8 ps after
# repair to a margin of 40 ps. Its write data now leave the head register
# of the operation queue, one copy beside each macro column
# (rtl/ecc/bw_tbl_bank.sv), and the margin stays.
ifeq ($(DESIGN_NAME),bw_em_pnr_flow_choice)
export HOLD_SLACK_MARGIN = 40
endif

# The rows of the LPM designs leave a free strip of about 130 um above them.
# With every pin on that edge, the port registers and their hold buffers
# are placed together there, on one part of the clock tree, where stage 1
# at 2,780 ps found no legal site for 747 of its 889 hold buffers. Stopped
# runs keep the tree and its hold figures before repair.
ifneq ($(filter $(DESIGN_NAME),bw_lpm_pnr_node bw_lpm_pnr_l0_bank),)
export PLACE_PINS_ARGS  = -exclude bottom:* -exclude left:* -exclude right:*
export CTS_SNAPSHOTS    = 1
export DETAILED_METRICS = 1
endif
# About 830 input bits of the level-0 bank need hold buffers of their own
ifeq ($(DESIGN_NAME),bw_lpm_pnr_l0_bank)
export BW_MAX_BUFFER_PERCENT = 100
endif


# -----------------------------------------------------------------------------
# LPM banks placed alone (make lpm-stage)
# -----------------------------------------------------------------------------

# bw_lpm_pnr_stage holds a node stage with the node bank of the build (576
# macros at BW_CFG_MAX, 36 at BW_CFG_MIN), fed by the decode of a stage with a
# two-row bank. bw_lpm_pnr_l0 holds the level-0 bank with its 256 macros,
# addressed from key registers, which is the same in every build. Both are
# synthesized with the settings of bw_lpm. The macros are placed by
# syn/macro_grid.tcl, one block per column slice, and the core is sized to
# the blocks. A 2048x39 macro with its channel and halos takes 32.33 by
# 170.6 um.
ifneq ($(filter $(DESIGN_NAME),bw_lpm_pnr_stage bw_lpm_pnr_l0),)
export VERILOG_FILES      += $(BW_ROOT)/syn/lpm/$(DESIGN_NAME).sv
export SYNTH_ARGS          = -noabc -noshare
export ABC_AREA            = 1
export MACRO_PLACEMENT_TCL = $(BW_ROOT)/syn/macro_grid.tcl
export BW_MACRO_CHANNEL    = 12
export BW_MACRO_GAP        = 20
export CORE_UTILIZATION    =
# Before placement every address bit drives its macros from one gate, so
# timing repair in the floorplan step would size cells against loads that
# placement buffers. The synthesis buffers are removed there instead.
export REMOVE_ABC_BUFFERS  = 1
# No routing follows in these runs. The stock power grid spent about 15
# minutes on the grids of the 576 macros, and neither placement nor the
# placement parasitics see it, so only the cell rails are built.
export GPL_ROUTABILITY_DRIVEN = 0
export PDN_TCL                = $(BW_ROOT)/syn/pdn_rails.tcl
# The cells fill about 1 percent of the core, so the placer's own bin count
# (2,048 by 2,048) made each iteration take seconds. A coarser grid suffices.
export GLOBAL_PLACEMENT_ARGS  = -bin_grid_count 256
# Timing-driven placement buffers every macro net again at each of its
# timing iterations, and its first one ran for more than five minutes.
# Placement is therefore driven by wirelength, and the nets are buffered
# once, after placement.
export GPL_TIMING_DRIVEN      = 0
export SKIP_REPORT_METRICS    = 1
endif
ifeq ($(DESIGN_NAME)-$(BW_CONFIG),bw_lpm_pnr_stage-BW_CFG_MAX)
# 18 slices of 32 macros, 6 by 3 blocks of 8 by 4
export BW_MACRO_BLOCK = 8
export CORE_AREA      = 10 10 1680 2110
export DIE_AREA       = 0 0 1690 2120
else ifeq ($(DESIGN_NAME)-$(BW_CONFIG),bw_lpm_pnr_stage-BW_CFG_MIN)
# 18 slices of 2 macros, 6 by 3 blocks of 2 by 1
export BW_MACRO_BLOCK = 2
export CORE_AREA      = 10 10 510 575
export DIE_AREA       = 0 0 520 585
else ifeq ($(DESIGN_NAME),bw_lpm_pnr_stage)
$(error bw_lpm_pnr_stage has no floorplan at $(BW_CONFIG))
endif
ifeq ($(DESIGN_NAME),bw_lpm_pnr_l0)
# 2 slices of 128 macros, 2 blocks of 16 by 8
export BW_MACRO_BLOCK = 16
export CORE_AREA      = 10 10 1080 1390
export DIE_AREA       = 0 0 1090 1400
endif

# -----------------------------------------------------------------------------
# Table banks placed alone (make bank-place)
# -----------------------------------------------------------------------------

# bw_bank_pnr holds table bank BW_BANK (an index of bw_pkg::bw_bank_e) at the
# geometry of the build, between input and output registers. It takes the
# settings of the LPM designs above, for the same reasons. The macros are
# placed by syn/macro_grid.tcl, and syn/bank_floorplan.py sizes the blocks
# and the core from the bank's macro map and the macro LEF, so that no bank
# needs a floorplan of its own (doc/implementation.rst section 6.1.3).
ifeq ($(DESIGN_NAME),bw_bank_pnr)
ifeq ($(BW_BANK),)
$(error bw_bank_pnr needs BW_BANK, an index of bw_pkg::bw_bank_e)
endif
# BW_BANK_WIDTH, where set, replaces the bank's data width, so that a table
# of a planned word can be placed at the rows of an existing bank.
# BW_BANK_ABC_AREA=0 maps the bank with ABC's speed script, as the walk
# loops below are mapped.
BW_BANK_WIDTH    ?=
BW_BANK_ABC_AREA ?= 1
export VERILOG_FILES         += $(BW_ROOT)/syn/bank/bw_bank_pnr.sv
export VERILOG_TOP_PARAMS    += BANK $(BW_BANK) $(if $(BW_BANK_WIDTH),DATA_W $(BW_BANK_WIDTH))
export SYNTH_ARGS             = -noabc -noshare
export ABC_AREA               = $(BW_BANK_ABC_AREA)
export MACRO_PLACEMENT_TCL    = $(BW_ROOT)/syn/macro_grid.tcl
export BW_MACRO_CHANNEL       = 12
export BW_MACRO_GAP           = 20
export CORE_UTILIZATION       =
export REMOVE_ABC_BUFFERS     = 1
export GPL_ROUTABILITY_DRIVEN = 0
export PDN_TCL                = $(BW_ROOT)/syn/pdn_rails.tcl
export GLOBAL_PLACEMENT_ARGS  = -bin_grid_count 256
export GPL_TIMING_DRIVEN      = 0
export SKIP_REPORT_METRICS    = 1

# The platform folder is not yet set when the flow reads this file, and the
# flow runs in its own folder, so the LEF path is taken from there.
BW_BANK_PLAN := $(shell python3 $(BW_ROOT)/syn/bank_floorplan.py --make --config $(BW_CONFIG) \
  --bank $(BW_BANK) $(if $(BW_BANK_WIDTH),--param DATA_W=$(BW_BANK_WIDTH)) \
  --lef-dir $(or $(FLOW_HOME),$(CURDIR))/platforms/$(PLATFORM)/lef \
  --channel $(BW_MACRO_CHANNEL) --gap $(BW_MACRO_GAP) --halo $(lastword $(MACRO_PLACE_HALO)))
ifneq ($(words $(BW_BANK_PLAN)),9)
$(error bw_bank_pnr has no floorplan for bank $(BW_BANK) at $(BW_CONFIG))
endif
export BW_MACRO_BLOCK = $(word 1,$(BW_BANK_PLAN))
export CORE_AREA      = $(wordlist 2,5,$(BW_BANK_PLAN))
export DIE_AREA       = $(wordlist 6,9,$(BW_BANK_PLAN))
endif

# -----------------------------------------------------------------------------
# Trie walk loops placed alone (make walk-place)
# -----------------------------------------------------------------------------

# bw_lpm_pnr_walk holds the walk array of one trie level with the decode that
# addresses it again, in BW_WALK_CYCLES (2 to 5) cycles a level. BW_WALK_LEVEL is 0
# for the level-0 geometry, 1 for node stages 1 to 3 and 4 for stages 4 to
# 15, and BW_WALK_LOCAL=1 moves the rank add beside each tile group, where
# BW_WALK_RAW_CHILD=0 takes the child bit from the corrected word instead of
# the raw bitmap and its syndrome. The settings and the floorplan rule are
# those of bw_bank_pnr.
ifeq ($(DESIGN_NAME),bw_lpm_pnr_walk)
ifeq ($(and $(BW_WALK_LEVEL),$(BW_WALK_CYCLES)),)
$(error bw_lpm_pnr_walk needs BW_WALK_LEVEL and BW_WALK_CYCLES)
endif
BW_WALK_LOCAL ?= 0
BW_WALK_RAW_CHILD ?= 1
export VERILOG_FILES         += $(BW_ROOT)/syn/lpm/bw_lpm_pnr_walk.sv
export VERILOG_TOP_PARAMS    += LEVEL $(BW_WALK_LEVEL) CYCLES $(BW_WALK_CYCLES) \
                                LOCAL_RANK $(BW_WALK_LOCAL) RAW_CHILD $(BW_WALK_RAW_CHILD)
# The loop is a few thousand gates, so ABC maps it with its speed script. The
# area script, kept for the large LPM designs, left 47 gates, most of them of
# single drive, on the worst path of the first deep loop run.
export SYNTH_ARGS             = -noabc -noshare
export ABC_AREA               = 0
export MACRO_PLACEMENT_TCL    = $(BW_ROOT)/syn/macro_grid.tcl
export BW_MACRO_CHANNEL       = 12
export BW_MACRO_GAP           = 20
export CORE_UTILIZATION       =
export REMOVE_ABC_BUFFERS     = 1
export GPL_ROUTABILITY_DRIVEN = 0
export PDN_TCL                = $(BW_ROOT)/syn/pdn_rails.tcl
export GLOBAL_PLACEMENT_ARGS  = -bin_grid_count 256
export GPL_TIMING_DRIVEN      = 0
export SKIP_REPORT_METRICS    = 1

BW_WALK_PLAN := $(shell python3 $(BW_ROOT)/syn/bank_floorplan.py --make --config $(BW_CONFIG) \
  --design bw_lpm_pnr_walk --param LEVEL=$(BW_WALK_LEVEL) --param CYCLES=$(BW_WALK_CYCLES) \
  --param LOCAL_RANK=$(BW_WALK_LOCAL) \
  --lef-dir $(or $(FLOW_HOME),$(CURDIR))/platforms/$(PLATFORM)/lef \
  --channel $(BW_MACRO_CHANNEL) --gap $(BW_MACRO_GAP) --halo $(lastword $(MACRO_PLACE_HALO)))
ifneq ($(words $(BW_WALK_PLAN)),9)
$(error bw_lpm_pnr_walk has no floorplan for level $(BW_WALK_LEVEL) at $(BW_CONFIG))
endif
export BW_MACRO_BLOCK = $(word 1,$(BW_WALK_PLAN))
export CORE_AREA      = $(wordlist 2,5,$(BW_WALK_PLAN))
export DIE_AREA       = $(wordlist 6,9,$(BW_WALK_PLAN))
endif

# -----------------------------------------------------------------------------
# ACL level loop placed alone (make lpm-stage)
# -----------------------------------------------------------------------------

# bw_acl_pnr_loop holds one ACL level whose child select addresses the level
# again, between input and output registers. It is synthesized with the
# settings of bw_acl_walk, its banks are placed in rows as in the layout of
# bw_acl_walk_pnr_level, and the placement settings are those of the LPM
# designs above.
ifeq ($(DESIGN_NAME),bw_acl_pnr_loop)
export VERILOG_FILES         += $(BW_ROOT)/syn/acl/bw_acl_pnr_loop.sv
export ABC_AREA               = 1
export MACRO_PLACEMENT_TCL    = $(BW_ROOT)/syn/macro_row.tcl
export BW_MACRO_CHANNEL       = 30
export CORE_UTILIZATION       = 25
export REMOVE_ABC_BUFFERS     = 1
export GPL_ROUTABILITY_DRIVEN = 0
export PDN_TCL                = $(BW_ROOT)/syn/pdn_rails.tcl
export GLOBAL_PLACEMENT_ARGS  = -bin_grid_count 256
export GPL_TIMING_DRIVEN      = 0
export SKIP_REPORT_METRICS    = 1
endif
