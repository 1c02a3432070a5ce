# ============================================================================
# config.mk : flow configuration for the Yucay-WS tops and units on ASAP7
# ============================================================================

# FLOW_VARIANT selects the block, the single or dual variant or the L1, and
# YWS_UNIT one unit of it for a unit layout. Without YWS_UNIT the top is built.
ifeq ($(filter single dual l1,$(FLOW_VARIANT)),)
  $(error FLOW_VARIANT must be single, dual or l1, got '$(FLOW_VARIANT)')
endif

YWS_UNITS := reset_sync collector ibuf ibuf_sched1 scoreboard stack sched warp_ctrl writeback \
             csr regfile oc_alloc oc_units oc_bank_arb oc_xbar oc_dispatch oc_accept \
             oc_credit age_matrix oc_status
YWS_L1_UNITS := req coalesce lookup data mem resp csr
ifeq ($(FLOW_VARIANT),l1)
  YWS_BLOCK_UNITS := $(YWS_L1_UNITS)
else
  YWS_BLOCK_UNITS := $(YWS_UNITS)
endif
ifneq ($(YWS_UNIT),)
  ifeq ($(filter $(YWS_BLOCK_UNITS),$(YWS_UNIT)),)
    $(error YWS_UNIT must be one of $(YWS_BLOCK_UNITS), got '$(YWS_UNIT)')
  endif
endif

YWS_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# ============================================================================
# Design
# ============================================================================

# A unit laid out twice with other parameters names its module
YWS_MODULE_ibuf_sched1    = ibuf

export PLATFORM           = asap7
export DESIGN_NICKNAME    = yws
ifeq ($(YWS_UNIT),)
  export DESIGN_NAME      = yws_$(FLOW_VARIANT)
else ifeq ($(FLOW_VARIANT),l1)
  export DESIGN_NAME      = yws_l1_$(YWS_UNIT)
else
  export DESIGN_NAME      = yws_$(or $(YWS_MODULE_$(YWS_UNIT)),$(YWS_UNIT))
endif

ifeq ($(FLOW_VARIANT),l1)
  export VERILOG_FILES    = $(addprefix $(YWS_ROOT)/,$(shell cat $(YWS_ROOT)/rtl/l1/yws_l1.f))
else
  export VERILOG_FILES    = $(addprefix $(YWS_ROOT)/,$(shell cat $(YWS_ROOT)/rtl/yws.f))
endif
export VERILOG_DEFINES   += -D YWS_ASAP7
export SDC_FILE           = $(YWS_ROOT)/syn/constraints.sdc

# Reduced build for layout, set by syn/pnr.sh. The variant parameters stay
# as the top sets them.
ifneq ($(YWS_NUM_WARPS),)
  export VERILOG_DEFINES += -D YWS_NUM_WARPS=$(YWS_NUM_WARPS)
endif
ifneq ($(YWS_NUM_LANES),)
  export VERILOG_DEFINES += -D YWS_NUM_LANES=$(YWS_NUM_LANES)
endif

# The L1 memory interface holds FIFOs of line-wide requests and fills, and
# the lookup holds the tag array in flops and the PRT. None of them shrinks
# with the lane count, and at full size each unit is about 77,000 cells, more
# than this machine lays out beside other runs. Their layouts are therefore
# built with a shallower request FIFO, and with fewer sets and PRT entries,
# which gives 27,658 and 37,191 cells after synthesis at 4 lanes. YWS_L1_SIZE
# names the reduction in the layout report.
YWS_L1_MEM_DEPTH_mem      = 2
YWS_L1_SETS_lookup        = 8
YWS_L1_PRT_ENTRIES_lookup = 16
YWS_L1_SIZE              :=
ifeq ($(FLOW_VARIANT),l1)
  ifneq ($(YWS_L1_MEM_DEPTH_$(YWS_UNIT)),)
    export VERILOG_DEFINES += -D YWS_L1_MEM_DEPTH=$(YWS_L1_MEM_DEPTH_$(YWS_UNIT))
    YWS_L1_SIZE += memory request FIFO depth $(YWS_L1_MEM_DEPTH_$(YWS_UNIT))
  endif
  ifneq ($(YWS_L1_SETS_$(YWS_UNIT)),)
    export VERILOG_DEFINES += -D YWS_L1_SETS=$(YWS_L1_SETS_$(YWS_UNIT))
    YWS_L1_SIZE += $(YWS_L1_SETS_$(YWS_UNIT)) sets
  endif
  ifneq ($(YWS_L1_PRT_ENTRIES_$(YWS_UNIT)),)
    export VERILOG_DEFINES += -D YWS_L1_PRT_ENTRIES=$(YWS_L1_PRT_ENTRIES_$(YWS_UNIT))
    YWS_L1_SIZE += $(if $(YWS_L1_SIZE),and )$(YWS_L1_PRT_ENTRIES_$(YWS_UNIT)) PRT entries
  endif
endif

# Unit parameters as yws_top sets them. The module defaults are those of the
# single variant, so only a dual unit is given parameters.
YWS_DUAL_collector        = NUM_SCHED 2 NUM_BANKS 8 BANK_ROWS 256 NUM_CU 16
YWS_DUAL_writeback        = NUM_SCHED 2 NUM_BANKS 8 BANK_ROWS 256
YWS_DUAL_regfile          = NUM_BANKS 8 BANK_ROWS 256
YWS_DUAL_csr              = NUM_SCHED 2 NUM_BANKS 8 NUM_CU 16
YWS_DUAL_scoreboard       = NUM_SCHED 2 NUM_BANKS 8
YWS_DUAL_ibuf             = NUM_SCHED 2
YWS_DUAL_ibuf_sched1      = NUM_SCHED 2 SCHED_ID 1
YWS_DUAL_stack            = NUM_SCHED 2
YWS_DUAL_sched            = NUM_SCHED 2
YWS_DUAL_warp_ctrl        = NUM_SCHED 2
YWS_DUAL_oc_alloc         = NUM_SCHED 2 NUM_BANKS 8 BANK_ROWS 256 NUM_CU 16
YWS_DUAL_oc_units         = NUM_SCHED 2 NUM_BANKS 8 NUM_CU 16
YWS_DUAL_oc_bank_arb      = NUM_BANKS 8 NUM_CU 16
YWS_DUAL_oc_xbar          = NUM_BANKS 8 NUM_CU 16
YWS_DUAL_oc_dispatch      = NUM_CU 16
YWS_DUAL_oc_accept        = NUM_CU 16
YWS_DUAL_age_matrix       = N 16
YWS_DUAL_oc_status        = NUM_SCHED 2 NUM_BANKS 8 NUM_CU 16
ifneq ($(YWS_UNIT),)
  ifeq ($(FLOW_VARIANT),dual)
    export VERILOG_TOP_PARAMS = $(YWS_DUAL_$(YWS_UNIT))
  endif
endif

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Mapping the flat netlist did not finish in 76 minutes, so each module is
# mapped on its own, with the shorter area script
export SYNTH_HIERARCHICAL = 1
export ABC_AREA           = 1

# Yosys's abc hangs under a long temporary path
export TMPDIR             = /tmp

# ============================================================================
# RAM macros
# ============================================================================

export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib

# The L1 keeps its waiter records in 1R1W register-file tiles
ifeq ($(FLOW_VARIANT),l1)
  export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
  export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
endif
export GDS_ALLOW_EMPTY    = fake.*

# ============================================================================
# Corners
# ============================================================================

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Layout, reduced build only
# ============================================================================

YWS_UTILIZATION           = 35
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY      = 0.55

# Detailed routing of the collector at 35 % held 6 GB at a tenth of its first
# pass and was still growing, so the collector is packed tighter to shrink
# the routed area. Its global routing used 15 % of the tracks at 35 %.
ifeq ($(YWS_UNIT),collector)
  YWS_UTILIZATION         = 55
  export PLACE_DENSITY    = 0.70
endif

# The scheduler's 1,662 port bits need a die perimeter of about 160 um, where
# its cells at 35 % give 111 um
ifeq ($(YWS_UNIT),sched)
  YWS_UTILIZATION         = 12
endif

# A fakeram7_256x32 with its halo is 24 x 54 um, taller than the stack's core
# at 35 %
ifeq ($(YWS_UNIT),stack)
  YWS_UTILIZATION         = 20
endif

# The L1's coalescer, memory interface and lookup carry 3,668, 4,314 and
# 5,611 port bits at their layout size, most of them line-wide data that does
# not shrink with the lane count, and need die sides of about 115, 135 and
# 176 um at 8 pins per um of edge, one pin layer in each direction. At 35 %
# their cells give 87, 101 and 127 um, so the coalescer and the memory
# interface are spread to about 124 and 149 um. The lookup's detailed routing
# on its 195 um die was stopped at 19.4 GB, so its pins are placed on two
# layers in each direction (YWS_PIN_LAYERS below), which gives 9,316 pin
# sites on the 129 um die of 35 %.
ifeq ($(FLOW_VARIANT),l1)
  ifeq ($(YWS_UNIT),coalesce)
    YWS_UTILIZATION       = 17
  endif
  ifeq ($(YWS_UNIT),mem)
    YWS_UTILIZATION       = 16
  endif
endif

# The dual collector is laid out module by module. Its units, dispatch,
# crossbar and bank arbiter carry 10,322, 6,318, 3,968 and 1,274 port bits
# at this size, far more than their cells' perimeter holds, so their die
# side is set from the pin count at 8 pins per um of edge. The units module
# has its pins on two layers in each direction instead (YWS_PIN_LAYERS
# below), which gives 13,000 pin sites on a 180 um die. On the 330 um die
# that one layer needs, the repair after global routing did not finish in
# four hours.
YWS_DIE_SIDE_oc_units     = 180
YWS_DIE_SIDE_oc_dispatch  = 200
YWS_DIE_SIDE_oc_xbar      = 130
YWS_DIE_SIDE_oc_bank_arb  = 70

# The reset synchronizer's two flops give a 4 um die at the default
# utilization, too small for detailed placement beside the tap cells
YWS_DIE_SIDE_reset_sync   = 10
YWS_DIE_SIDE              = $(YWS_DIE_SIDE_$(YWS_UNIT))

# Spread over the whole of its earlier 330 um die (about 4 %), the units
# module's cells gave a clock tree whose spread left port paths short of hold
# at both corners. The cells are therefore placed in a 120 um core in
# the middle of the die (31 % at floorplan), and the pins stay on the die
# edge, with the ring between left to routing.
YWS_CORE_SIDE_oc_units    = 120

# The dispatch module's 1,011 um2 of cells spread over its 200 um die put up
# to eight buffers on each credit input's way to the pipe flops, and left it
# 123 ps short of setup after the tree. Its cells are packed in a 70 um core
# in the middle of the die (about 21 %), as the units module's are, to
# shorten those wires.
YWS_CORE_SIDE_oc_dispatch = 70
YWS_CORE_SIDE             = $(YWS_CORE_SIDE_$(YWS_UNIT))

ifeq ($(YWS_DIE_SIDE),)
  export CORE_UTILIZATION = $(YWS_UTILIZATION)
else
  export DIE_AREA         = 0 0 $(YWS_DIE_SIDE) $(YWS_DIE_SIDE)
  ifeq ($(YWS_CORE_SIDE),)
    export CORE_AREA      = 2 2 $(shell expr $(YWS_DIE_SIDE) - 2) $(shell expr $(YWS_DIE_SIDE) - 2)
  else
    YWS_CORE_LOW          = $(shell expr \( $(YWS_DIE_SIDE) - $(YWS_CORE_SIDE) \) / 2)
    YWS_CORE_HIGH         = $(shell expr $(YWS_CORE_LOW) + $(YWS_CORE_SIDE))
    export CORE_AREA      = $(YWS_CORE_LOW) $(YWS_CORE_LOW) $(YWS_CORE_HIGH) $(YWS_CORE_HIGH)
  endif

  # Routability-driven placement of the collector units at 4 % utilization
  # kept reverting to its snapshot for an hour over 0.3 % of tiles at the
  # pin-dense edges, so these modules are placed for wire length only and the
  # routers resolve the edge congestion.
  export GPL_ROUTABILITY_DRIVEN = 0
endif

# A second pin layer in each direction gives a pin-bound unit about 1.75
# times the pin sites per um of edge (about 18 in all), so its die side, and
# with it the die that the detailed router holds in memory, can shrink to
# about 57 %. The other units keep the platform's M4 and M5.
YWS_PIN_LAYERS            = dual-oc_units l1-lookup
ifneq ($(filter $(FLOW_VARIANT)-$(YWS_UNIT),$(YWS_PIN_LAYERS)),)
  export IO_PLACER_H      = M4 M6
  export IO_PLACER_V      = M5 M7
endif

# Macros packed halo to halo leave no row near the pins in the middle of a
# group, where clock tree and repair buffers then cannot be legalized. The
# wide placement halo spaces the macros. Rows are cut back from a macro by the
# platform's 2 um row halo only, as the flow computes a blockage width from
# MACRO_BLOCKAGE_HALO and never uses it.
export MACRO_PLACE_HALO    = 8 6

# The detailed router's memory grows with the die. The register file's 16
# macros at 18 % with the halos above gave a 184 um die, whose routing was
# stopped by this machine's 24 GB at a third of its first pass, so its macros
# are packed with narrow halos into a die of about 115 um.
ifeq ($(YWS_UNIT),regfile)
  YWS_UTILIZATION          = 45
  export MACRO_PLACE_HALO    = 2 2
endif

# In the dual register file each bank flop drives the write-data pins of one
# macro with no cell between. Those paths met hold after the tree with 99
# buffers and then lost 9.7 ps in routing, so hold is repaired with a margin
# at the tree and after global routing. The L1 lookup's flops drive the
# write-data pins of its waiter-record tile in the same way, and met hold
# after global routing but missed it by 8.9 ps at BC after detailed routing,
# so it gets a wider margin.
ifeq ($(FLOW_VARIANT)-$(YWS_UNIT),dual-regfile)
  export HOLD_SLACK_MARGIN   = 15
endif
ifeq ($(FLOW_VARIANT)-$(YWS_UNIT),l1-lookup)
  export HOLD_SLACK_MARGIN   = 25
endif

# The L1 data array's 64 macros take 22,470 um2. Packed by the macro placer
# into a 231 um core, they stood in rows against the core edge, its 2,856
# hold buffers on the write-data inputs were placed at the pins on that edge,
# and global routing overflowed 300 edges. The macros are therefore placed in
# a 228 x 200 um array in the middle of the 262 um core that 35 % gives, which
# leaves bands of rows 31 um deep above and below it and 17 um beside it, and
# the pins are kept to the top and bottom edges. The write-data paths from
# those pins then meet hold after the tree without buffers.
ifeq ($(FLOW_VARIANT),l1)
  ifeq ($(YWS_UNIT),data)
    YWS_UTILIZATION           = 35
    export MACRO_PLACEMENT_TCL = $(YWS_ROOT)/syn/l1_data_macros.tcl
    export MACRO_PLACE_HALO    = 2 2
    export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
  endif
endif

# Placement buffers macro pins from on top of macros that stand at the core
# edge, so the nearest free row can be about 30 um away. The legalizer's
# default search stops short of that.
YWS_DISPLACEMENT          = 60

# The L1 data array's legalizer searches 150 um, the reach that its hold
# buffers needed when its macros stood in rows against the core edge.
ifeq ($(FLOW_VARIANT)-$(YWS_UNIT),l1-data)
  YWS_DISPLACEMENT        = 150
endif
export DETAIL_PLACEMENT_ARGS = -max_displacement {$(YWS_DISPLACEMENT) $(YWS_DISPLACEMENT)}
export YWS_LEGALIZE_ARGS     = $(DETAIL_PLACEMENT_ARGS)

# Port delays are budgeted against the built clock tree in every layout, and
# the tops also time their synchronized reset from clock tree synthesis on
export PRE_CTS_TCL        = $(YWS_ROOT)/syn/pre_cts.tcl

# The repairs after global routing legalize their buffers as far as
# placement does
export PRE_GLOBAL_ROUTE_TCL = $(YWS_ROOT)/syn/legalize.tcl
