# ============================================================================
# Makefile : lint, test and elaboration of Yucay-WS
# ============================================================================

SHELL        := /bin/bash
BUILD        ?= build
JOBS         ?= $(shell nproc)
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
export TMPDIR ?= /tmp

VARIANTS     := single dual
PARAMS_single := -GNUM_SCHED=1 -GNUM_BANKS=4 -GBANK_ROWS=512 -GNUM_CU=8
PARAMS_dual   := -GNUM_SCHED=2 -GNUM_BANKS=8 -GBANK_ROWS=256 -GNUM_CU=16

RTL_F        := rtl/yws.f
CHK_F        := rtl/chk.f
TB_F         := dv/tb/tb.f
RTL_SRC      := $(shell cat $(RTL_F))
CHK_SRC      := $(shell cat $(CHK_F))
TB_SRC       := $(shell cat $(TB_F) 2>/dev/null)

UNITS        := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))

# The L1 is a block of its own, with its own file lists and testbench
L1_F         := rtl/l1/yws_l1.f
L1_CHK_F     := rtl/l1/chk.f
L1_TB_F      := dv/l1/tb/tb.f
L1_SRC       := $(shell cat $(L1_F))
L1_CHK_SRC   := $(shell cat $(L1_CHK_F) 2>/dev/null)
L1_TB_SRC    := $(filter-out +%,$(shell cat $(L1_TB_F) 2>/dev/null)) $(wildcard dv/l1/tests/*.svh dv/l1/model/*.sv)
L1_UNITS     := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/l1/unit/*/tb.f))))

# Every build compiles under this make, so all builds share its job slots.
# Generated files are compiled one by one, not in groups, so the compiler
# cache can reuse every file a change leaves alone.
VFLAGS_SIM   := --timing --assert -Wno-fatal --x-initial unique --x-assign unique -O2 \
                --output-groups 0

# Every simulation build carries line, branch and user coverage, so that
# make coverage reads the data files of the test runs instead of building
# and running everything a second time
COV_CONFIG   := dv/coverage/coverage.vlt
COV_FLAGS    := --coverage-line --coverage-user $(COV_CONFIG)
# Unit testbenches run briefly, so their C++ is compiled without optimization
CFLAGS_UNIT  := -CFLAGS -O0
# The point table of the top level is one setup function of some 30,000
# calls, which takes gcc half an hour at -O1, so it is split into smaller
# functions and setup code is built at -O0
CFLAGS_TOP   := --output-split-cfuncs 2000

.PHONY: all lint elab test unit top l1-lanes l1-reduced model synth mutants mutants-check formal clean help
all: lint test elab

help:
	@echo "make lint | test | elab | coverage | formal | mutants | model | synth | pnr | gls | clean"

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(VARIANTS) l1))

$(BUILD)/lint/l1.ok: $(L1_SRC) $(L1_F)
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall -f $(L1_F) --top-module yws_l1 \
	  > $(BUILD)/lint/verilator_l1.log 2>&1 || (cat $(BUILD)/lint/verilator_l1.log; false)
	$(SLANG) -f $(L1_F) --top yws_l1 \
	  > $(BUILD)/lint/slang_l1.log 2>&1 || (cat $(BUILD)/lint/slang_l1.log; false)
	@grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/lint/slang_l1.log \
	  || (cat $(BUILD)/lint/slang_l1.log; false)
	@touch $@

$(BUILD)/lint/%.ok: $(RTL_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module yws_$* \
	  > $(BUILD)/lint/verilator_$*.log 2>&1 || (cat $(BUILD)/lint/verilator_$*.log; false)
	$(SLANG) -f $(RTL_F) --top yws_$* \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || (cat $(BUILD)/lint/slang_$*.log; false)
	@grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/lint/slang_$*.log \
	  || (cat $(BUILD)/lint/slang_$*.log; false)
	@touch $@

# ============================================================================
# Elaboration
# ============================================================================

elab: $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(VARIANTS) l1))

$(BUILD)/elab/l1.ok: $(L1_SRC) $(L1_F) syn/elab.ys
	@mkdir -p $(@D)
	$(YOSYS) -p "read_slang -f $(L1_F) --top yws_l1; script syn/elab.ys" \
	  > $(BUILD)/elab/yosys_l1.log 2>&1 || (tail -40 $(BUILD)/elab/yosys_l1.log; false)
	@! grep -E "^Warning: (found logic loop|multiple conflicting drivers|Wire .* is used but has no driver|Drivers conflicting)" \
	  $(BUILD)/elab/yosys_l1.log || (echo "elab: problem found in yws_l1"; false)
	@touch $@

$(BUILD)/elab/%.ok: $(RTL_SRC) syn/elab.ys
	@mkdir -p $(@D)
	$(YOSYS) -p "read_slang -f $(RTL_F) --top yws_$*; script syn/elab.ys" \
	  > $(BUILD)/elab/yosys_$*.log 2>&1 || (tail -40 $(BUILD)/elab/yosys_$*.log; false)
	@! grep -E "^Warning: (found logic loop|multiple conflicting drivers|Wire .* is used but has no driver|Drivers conflicting)" \
	  $(BUILD)/elab/yosys_$*.log || (echo "elab: problem found in yws_$*"; false)
	@touch $@

# ============================================================================
# Tests
# ============================================================================

# The writeback and control-register testbenches run in the dual variant
# too, each as a build of its own
DUAL_UNITS   := writeback csr
PARAMS_DUAL_writeback := -GNUM_SCHED=2 -GNUM_BANKS=8 -GBANK_ROWS=256
PARAMS_DUAL_csr       := -GNUM_SCHED=2 -GNUM_BANKS=8 -GNUM_CU=16

UNIT_RESULTS := $(addprefix $(BUILD)/unit/,$(addsuffix /result,$(UNITS))) \
                $(addprefix $(BUILD)/unit/,$(addsuffix _dual/result,$(DUAL_UNITS)))
TOP_BINS     := $(addprefix $(BUILD)/top/,$(addsuffix /obj/Vtb_top,$(VARIANTS)))

# The 1R1W wrapper and the data array also run in their ASAP7 builds, on the
# macro models
L1_ASAP7_UNITS  := ram_1r1w data
L1_UNIT_RESULTS := $(addprefix $(BUILD)/l1/unit/,$(addsuffix /result,$(L1_UNITS))) \
                   $(addprefix $(BUILD)/l1/unit/,$(addsuffix _asap7/result,$(L1_ASAP7_UNITS)))
L1_TOP_BIN   := $(BUILD)/l1/top/l1/obj/Vtb_l1

# A list runs again when the list or one of its binaries changes
TOP_RUNS     := $(BUILD)/top/runs.done
L1_TOP_RUNS  := $(BUILD)/l1/top/runs.done

# Top-level builds take longest, so they are started first
test: $(L1_TOP_RUNS) $(TOP_RUNS) $(UNIT_RESULTS) $(L1_UNIT_RESULTS) l1-lanes l1-reduced
	dv/tools/regress summary $(BUILD) dv/tests/tests.list $(BUILD)/l1 dv/l1/tests/tests.list \
	  $(L1_LANES_DIR)/l1 dv/l1/tests/tests.list $(L1_REDUCED_DIR)/l1 dv/l1/tests/tests.list

# The L1 list runs a second time at the lane count of the L1 unit layouts,
# in a build folder of its own, which make coverage does not read
L1_LANES_DIR  = $(BUILD)/l1_lanes$(PNR_L1_LANES)

l1-lanes:
	+$(MAKE) BUILD=$(L1_LANES_DIR) L1_LANES=$(PNR_L1_LANES) $(L1_LANES_DIR)/l1/top/runs.done

# The L1 list, the lookup and the memory interface run a third time at the
# lane count and the sizes of the L1 unit layouts, which are read from the
# flow configuration so that the two cannot drift apart
L1_REDUCED_DIR     = $(BUILD)/l1_reduced
L1_REDUCED_UNITS  := lookup mem
PNR_L1_SETS        := $(shell sed -n 's/^YWS_L1_SETS_lookup *= *//p' syn/config.mk)
PNR_L1_PRT_ENTRIES := $(shell sed -n 's/^YWS_L1_PRT_ENTRIES_lookup *= *//p' syn/config.mk)
PNR_L1_MEM_DEPTH   := $(shell sed -n 's/^YWS_L1_MEM_DEPTH_mem *= *//p' syn/config.mk)

l1-reduced:
	@if [[ -z "$(PNR_L1_SETS)" || -z "$(PNR_L1_PRT_ENTRIES)" || -z "$(PNR_L1_MEM_DEPTH)" ]]; then \
	  echo "l1-reduced: layout sizes of the lookup and memory interface not found in syn/config.mk" >&2; \
	  exit 1; \
	fi
	+$(MAKE) BUILD=$(L1_REDUCED_DIR) L1_LANES=$(PNR_L1_LANES) L1_SETS=$(PNR_L1_SETS) \
	  L1_PRT_ENTRIES=$(PNR_L1_PRT_ENTRIES) L1_MEM_DEPTH=$(PNR_L1_MEM_DEPTH) \
	  $(L1_REDUCED_DIR)/l1/top/runs.done \
	  $(addprefix $(L1_REDUCED_DIR)/l1/unit/,$(addsuffix /result,$(L1_REDUCED_UNITS)))

$(TOP_RUNS): $(TOP_BINS) dv/tests/tests.list dv/tools/regress
	@rm -f $(BUILD)/top/*/*.result $(BUILD)/top/*/*.dat
	dv/tools/regress top $(BUILD)/top dv/tests/tests.list $(JOBS)
	@touch $@

$(L1_TOP_RUNS): $(L1_TOP_BIN) dv/l1/tests/tests.list dv/tools/regress
	@rm -f $(BUILD)/l1/top/*/*.result $(BUILD)/l1/top/*/*.dat
	dv/tools/regress top $(BUILD)/l1/top dv/l1/tests/tests.list $(JOBS)
	@touch $@

# Unit testbenches, one per folder under dv/unit
unit: $(UNIT_RESULTS)

# Every unit build depends on every testbench file, because a pattern
# cannot name the files of its own folder in a plain prerequisite list
UNIT_SRC     := $(wildcard dv/unit/*/*.sv dv/model/*.sv)

$(BUILD)/unit/%/result: dv/unit/%/tb.f $(RTL_SRC) $(CHK_SRC) $(UNIT_SRC) $(COV_CONFIG)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/coverage.dat
	+@if $(VERILATOR) --main --exe $(VFLAGS_SIM) $(COV_FLAGS) $(CFLAGS_UNIT) -Mdir $(@D)/obj -f $< \
	     --top-module tb_$* > $(@D)/build.log 2>&1 \
	   && $(MAKE) -C $(@D)/obj -f Vtb_$*.mk >> $(@D)/build.log 2>&1; then \
	   $(@D)/obj/Vtb_$* +verilator+seed+1 +verilator+rand+reset+2 \
	     +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/run.log 2>&1; \
	   dv/tools/regress verdict $(@D)/run.log unit_$* $$? > $@; \
	 else echo "FAIL unit_$* build" > $@; fi
	@cat $@

$(BUILD)/unit/%_dual/result: dv/unit/%/tb.f $(RTL_SRC) $(CHK_SRC) $(UNIT_SRC) $(COV_CONFIG)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/coverage.dat
	+@if $(VERILATOR) --main --exe $(VFLAGS_SIM) $(COV_FLAGS) $(CFLAGS_UNIT) $(PARAMS_DUAL_$*) -Mdir $(@D)/obj -f $< \
	     --top-module tb_$* > $(@D)/build.log 2>&1 \
	   && $(MAKE) -C $(@D)/obj -f Vtb_$*.mk >> $(@D)/build.log 2>&1; then \
	   $(@D)/obj/Vtb_$* +verilator+seed+1 +verilator+rand+reset+2 \
	     +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/run.log 2>&1; \
	   dv/tools/regress verdict $(@D)/run.log unit_$*_dual $$? > $@; \
	 else echo "FAIL unit_$*_dual build" > $@; fi
	@cat $@

# L1 unit testbenches, one per folder under dv/l1/unit
L1_UNIT_SRC  := $(wildcard dv/l1/unit/*/*.sv)

$(BUILD)/l1/unit/%/result: dv/l1/unit/%/tb.f $(L1_SRC) $(L1_CHK_SRC) $(L1_UNIT_SRC) $(COV_CONFIG)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/coverage.dat
	+@if $(VERILATOR) --main --exe $(VFLAGS_SIM) $(COV_FLAGS) $(CFLAGS_UNIT)$(L1_LANES_FLAG)$(L1_SIZE_FLAG) -Mdir $(@D)/obj -f $< \
	     --top-module tb_l1_$* > $(@D)/build.log 2>&1 \
	   && $(MAKE) -C $(@D)/obj -f Vtb_l1_$*.mk >> $(@D)/build.log 2>&1; then \
	   $(@D)/obj/Vtb_l1_$* +verilator+seed+1 +verilator+rand+reset+2 \
	     +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/run.log 2>&1; \
	   dv/tools/regress verdict $(@D)/run.log l1_unit_$* $$? > $@; \
	 else echo "FAIL l1_unit_$* build" > $@; fi
	@cat $@

$(BUILD)/l1/unit/%_asap7/result: dv/l1/unit/%/tb.f $(L1_SRC) $(L1_CHK_SRC) $(L1_UNIT_SRC) $(COV_CONFIG)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/coverage.dat
	+@if $(VERILATOR) --main --exe $(VFLAGS_SIM) $(COV_FLAGS) $(CFLAGS_UNIT) -DYWS_ASAP7 -Mdir $(@D)/obj -f $< \
	     --top-module tb_l1_$* > $(@D)/build.log 2>&1 \
	   && $(MAKE) -C $(@D)/obj -f Vtb_l1_$*.mk >> $(@D)/build.log 2>&1; then \
	   $(@D)/obj/Vtb_l1_$* +verilator+seed+1 +verilator+rand+reset+2 \
	     +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/run.log 2>&1; \
	   dv/tools/regress verdict $(@D)/run.log l1_unit_$*_asap7 $$? > $@; \
	 else echo "FAIL l1_unit_$*_asap7 build" > $@; fi
	@cat $@

# L1 top-level tests, listed in dv/l1/tests/tests.list
# The test tasks compile to a few large coroutine functions that gcc took
# over 20 minutes on at -O1, so the L1 top is compiled at -O0 in small pieces
CFLAGS_L1_TOP := -CFLAGS -O0 --output-split-cfuncs 500

# The L1 top can be built at another lane count, each in a build folder of
# its own (make BUILD=build/l1_lanes4 L1_LANES=4 build/l1_lanes4/l1/top/runs.done).
# At the default of 32 the build command is unchanged.
L1_LANES      ?= 32
L1_LANES_FLAG := $(if $(filter-out 32,$(L1_LANES)), -DYWS_NUM_LANES=$(L1_LANES))

# The set count, the PRT entries and the memory request FIFO depth can be
# changed in the same way, for the top and the L1 unit testbenches. An empty
# value keeps the package default and the build command.
L1_SETS        ?=
L1_PRT_ENTRIES ?=
L1_MEM_DEPTH   ?=
L1_SIZE_FLAG   := $(if $(L1_SETS), -DYWS_L1_SETS=$(L1_SETS))
L1_SIZE_FLAG   := $(L1_SIZE_FLAG)$(if $(L1_PRT_ENTRIES), -DYWS_L1_PRT_ENTRIES=$(L1_PRT_ENTRIES))
L1_SIZE_FLAG   := $(L1_SIZE_FLAG)$(if $(L1_MEM_DEPTH), -DYWS_L1_MEM_DEPTH=$(L1_MEM_DEPTH))

$(L1_TOP_BIN): $(L1_SRC) $(L1_CHK_SRC) $(L1_TB_SRC) $(L1_F) $(L1_CHK_F) $(L1_TB_F) $(COV_CONFIG)
	@mkdir -p $(BUILD)/l1/top/l1
	$(VERILATOR) --main --exe $(VFLAGS_SIM) $(COV_FLAGS) $(CFLAGS_L1_TOP)$(L1_LANES_FLAG)$(L1_SIZE_FLAG) -Mdir $(@D) \
	  -f $(L1_F) -f $(L1_CHK_F) -f $(L1_TB_F) --top-module tb_l1 \
	  > $(BUILD)/l1/top/l1/build.log 2>&1 || (tail -40 $(BUILD)/l1/top/l1/build.log; false)
	+$(MAKE) -C $(@D) -f Vtb_l1.mk >> $(BUILD)/l1/top/l1/build.log 2>&1 \
	  || (tail -40 $(BUILD)/l1/top/l1/build.log; false)

# Top-level tests, listed in dv/tests/tests.list
top: $(TOP_RUNS)

# The test program is one coroutine of some 125,000 lines, which gcc takes
# over twenty minutes on at -O1. The files of the testbench's initial blocks
# are moved to the setup list, so they are compiled at -O0 against the
# matching precompiled header, and the design stays at -O1.
$(BUILD)/top/%/obj/Vtb_top: $(RTL_SRC) $(CHK_SRC) $(TB_SRC) $(RTL_F) $(CHK_F) $(TB_F) $(COV_CONFIG)
	@mkdir -p $(BUILD)/top/$*
	$(VERILATOR) --main --exe $(VFLAGS_SIM) $(COV_FLAGS) $(CFLAGS_TOP) $(PARAMS_$*) -Mdir $(@D) \
	  -f $(RTL_F) -f $(CHK_F) -f $(TB_F) --top-module tb_top \
	  > $(BUILD)/top/$*/build.log 2>&1 || (tail -40 $(BUILD)/top/$*/build.log; false)
	@for file in $$(grep -l '^VlCoroutine Vtb_top_tb_top___eval_initial__' $(@D)/Vtb_top_tb_top__*.cpp); do \
	   class=$$(basename $$file .cpp); \
	   sed -i "/^  $$class \\\\$$/d" $(@D)/Vtb_top_classes.mk; \
	   echo "VM_CLASSES_SLOW += $$class" >> $(@D)/Vtb_top_classes.mk; \
	 done
	+$(MAKE) -C $(@D) -f Vtb_top.mk OPT_FAST=-O1 OPT_SLOW=-O0 >> $(BUILD)/top/$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/top/$*/build.log; false)

# ============================================================================
# Synthesis and timing, full size, run outside CI
# ============================================================================

SYNTH_ALL    := single dual l1
SYNTH_TOPS   ?= $(SYNTH_ALL)
SYNTH_NARROW  = $(filter-out $(SYNTH_TOPS),$(SYNTH_ALL))

# Each top prints its report when it ends, so make -j runs them side by side
.PHONY: $(addprefix synth-,$(SYNTH_ALL))
synth: $(addprefix synth-,$(SYNTH_TOPS))
	@if [ -n "$(strip $(SYNTH_NARROW))" ]; then \
	  echo "synth: not a full run, $(strip $(SYNTH_NARROW)) left out, FAIL"; exit 1; \
	fi

$(addprefix synth-,$(SYNTH_ALL)): synth-%:
	@mkdir -p $(BUILD)/syn
	@syn/synth.sh $* > $(BUILD)/syn/$*.log 2>&1; status=$$?; cat $(BUILD)/syn/$*.log; exit $$status

# ============================================================================
# Layout and gate-level runs at reduced size, run outside CI
# ============================================================================

# Layout size. At four warps and two lanes the single variant is about 68,000
# cells, too large to route on this machine, so each unit is laid out as its
# own top (PNR_UNITS), and every dual unit whose parameters differ is added
# (PNR_DUAL_UNITS). The dual collector is about 111,000 cells at this size,
# four times the single one, whose routing already peaks at 8.5 GB, so it is
# laid out module by module.
# The second scheduler's instruction buffer differs by its scheduler number
# (ibuf_sched1), and the reset synchronizer of the tops is laid out once.
PNR_SINGLE_ALL := reset_sync collector ibuf scoreboard stack sched warp_ctrl writeback csr \
                  regfile
PNR_DUAL_ALL   := ibuf ibuf_sched1 scoreboard stack sched warp_ctrl writeback csr regfile \
                  oc_alloc oc_units oc_bank_arb oc_xbar oc_dispatch oc_accept oc_credit \
                  age_matrix oc_status
PNR_WARPS      ?= 4
PNR_LANES      ?= 2
PNR_UNITS      ?= $(PNR_SINGLE_ALL)
PNR_DUAL_UNITS ?= $(PNR_DUAL_ALL)
PNR_CORES      ?= 2
PNR_PARALLEL   ?= 2
PNR_MODE       ?= run
PNR_HOME       := $(abspath $(BUILD))/pnr

# The L1 is laid out by its own units at a lane count of its own. At 4 lanes
# the units whose size follows the lane count stay below 20,000 cells (the
# request intake 17,421 and the coalescer 18,420), half of what routes here
# beside other runs. The memory interface (76,788) and the lookup (78,413)
# hold line-wide FIFOs, the tag array and the PRT, which do not follow the
# lane count, so their layouts are also built with a shallower request FIFO
# and with fewer sets and PRT entries, at 27,658 and 37,191 cells. The units
# are listed from the smallest expected layout up.
PNR_L1_ALL     := resp csr req coalesce data mem lookup
PNR_L1_LANES   ?= 4
PNR_L1_UNITS   ?= $(PNR_L1_ALL)

# PNR_VARIANTS selects the blocks laid out, any of single, dual and l1
PNR_VARIANTS   ?= single dual l1
PNR_SIZE       := YWS_NUM_WARPS=$(PNR_WARPS) YWS_NUM_LANES=$(PNR_LANES) \
                  YWS_L1_NUM_LANES=$(PNR_L1_LANES)
PNR_RUNS       := $(if $(filter single,$(PNR_VARIANTS)),$(addprefix single/,$(PNR_UNITS))) \
                  $(if $(filter dual,$(PNR_VARIANTS)),$(addprefix dual/,$(PNR_DUAL_UNITS))) \
                  $(if $(filter l1,$(PNR_VARIANTS)),$(addprefix l1/,$(PNR_L1_UNITS)))

# The largest layouts run one at a time, before the others run in pairs,
# because the detailed routing of the collector alone takes about 8.5 GB and
# that of the lookup and the dual units module over 12 GB
PNR_ALONE      ?= collector data mem lookup oc_units
PNR_RUNS_ALONE := $(foreach run,$(PNR_RUNS),$(if $(filter $(notdir $(run)),$(PNR_ALONE)),$(run)))
PNR_RUNS_PAIRS := $(filter-out $(PNR_RUNS_ALONE),$(PNR_RUNS))
PNR_UNIT_RUN    = $(PNR_SIZE) NUM_CORES=$(PNR_CORES) PNR_HOME=$(PNR_HOME) xargs -r -P $(1) -I {} \
                  bash -c 'syn/pnr.sh $${0%/*} $${0\#*/} $(PNR_MODE) || true' {}

# PNR_MODE=report judges the existing unit layouts again without running the
# flow, and PNR_MODE=synth or floorplan stops each unit after that step and
# lists its cells and macros
PNR_EARLY      := $(filter synth floorplan,$(PNR_MODE))

# Only every unit of every block, laid out at the layout size, passes. A
# narrower run still prints its table, and fails.
PNR_ALL_RUNS   := $(addprefix single/,$(PNR_SINGLE_ALL)) $(addprefix dual/,$(PNR_DUAL_ALL)) \
                  $(addprefix l1/,$(PNR_L1_ALL))
PNR_LEFT_OUT    = $(filter-out $(PNR_RUNS),$(PNR_ALL_RUNS)) $(filter-out $(PNR_ALL_RUNS),$(PNR_RUNS))
PNR_NARROW      = $(if $(filter-out run report,$(PNR_MODE)),No layout step (PNR_MODE=$(PNR_MODE)).,) \
                  $(if $(strip $(PNR_LEFT_OUT)),Runs left out or added: $(strip $(PNR_LEFT_OUT)).,) \
                  $(if $(filter 4-2-4,$(PNR_WARPS)-$(PNR_LANES)-$(PNR_L1_LANES)),,Not at 4 warps, 2 lanes and 4 L1 lanes.)

.PHONY: pnr gls
pnr:
	@rm -f $(foreach run,$(PNR_RUNS),$(PNR_HOME)/units/$(run)/result $(PNR_HOME)/units/$(run)/early_result)
	@printf '%s\n' $(PNR_RUNS_ALONE) | $(call PNR_UNIT_RUN,1)
	@printf '%s\n' $(PNR_RUNS_PAIRS) | $(call PNR_UNIT_RUN,$(PNR_PARALLEL))
	@status=0; \
	 python3 syn/pnr_report.py $(if $(PNR_EARLY),early-summary,summary) \
	   $(addprefix $(PNR_HOME)/units/,$(addsuffix /$(if $(PNR_EARLY),early_result,result),$(PNR_RUNS))) \
	   || status=1; \
	 if [ -n "$(strip $(PNR_NARROW))" ]; then echo "pnr: not a full layout run, FAIL. $(strip $(PNR_NARROW))"; status=1; fi; \
	 exit $$status

# Gate-level runs synthesize their own netlist with the flow's synthesis step
# and the layout configuration, so they need no layout run
GLS_BLOCKS   ?= engine l1
GLS_WARPS    ?= 4
GLS_LANES    ?= 2
GLS_VARIANTS ?= single
GLS_CORES    ?= 2

# The L1 is reduced by its lane count alone, and its line-wide queues, tag
# array and PRT do not shrink with it. Its gate-level run was measured with
# ops_each, from before the tests ran at any lane count.
GLS_L1_LANES ?= 2
GLS_L1_TEST  ?= ops_each

# Only the whole run at the recorded sizes stands for make gls. A narrower
# run still prints its steps, and fails.
GLS_SETTINGS  = $(strip $(sort $(GLS_BLOCKS))/$(GLS_VARIANTS)/$(GLS_WARPS)/$(GLS_LANES)/$(GLS_L1_LANES)/$(GLS_L1_TEST))
GLS_DEFAULT  := engine l1/single/4/2/2/ops_each

# Each block prints its steps when it ends, so make -j runs them side by side
.PHONY: gls-engine gls-l1
gls: $(addprefix gls-,$(GLS_BLOCKS))
	@if [[ "$(GLS_SETTINGS)" != "$(GLS_DEFAULT)" ]]; then \
	  echo "gls: not the full run ($(GLS_SETTINGS), full run $(GLS_DEFAULT)), FAIL"; exit 1; \
	fi

gls-engine:
	@mkdir -p $(BUILD)/gls
	@status=0; \
	for variant in $(GLS_VARIANTS); do \
	  YWS_NUM_WARPS=$(GLS_WARPS) YWS_NUM_LANES=$(GLS_LANES) NUM_CORES=$(GLS_CORES) \
	    dv/gls/run.sh $$variant > $(BUILD)/gls/$$variant.log 2>&1 || status=1; \
	  cat $(BUILD)/gls/$$variant.log; \
	  [ $$status -eq 0 ] || break; \
	done; \
	exit $$status

gls-l1:
	@mkdir -p $(BUILD)/gls
	@YWS_NUM_LANES=$(GLS_L1_LANES) NUM_CORES=$(GLS_CORES) GLS_L1_TEST=$(GLS_L1_TEST) \
	  dv/gls/run_l1.sh > $(BUILD)/gls/l1.log 2>&1; status=$$?; cat $(BUILD)/gls/l1.log; exit $$status

# ============================================================================
# Mutation tests
# ============================================================================

# Every row runs and its result is written back into doc/mutants.rst
mutants:
	dv/tools/mutants run --jobs 3
	dv/tools/mutants --block l1 run --jobs 3

# Rows recorded as killed must still be killed; the table is not touched.
# The rows of both tables share one pool of jobs.
mutants-check:
	dv/tools/mutants --block all run --check --jobs $(JOBS)

# ============================================================================
# Coverage
# ============================================================================

# Merged over the unit runs and the top-level runs of make test, each block
# on its own against its own file list, exclusions and cover labels
COV            := $(BUILD)/cov
COV_EXCLUDE    := dv/coverage/exclusions.txt
COV_EXCLUDE_L1 := dv/coverage/l1_exclusions.txt
COV_COVERS     := --covers 'rtl/chk/*.sv' --covers 'dv/tb/*.sv'
COV_COVERS_L1  := --covers 'rtl/l1/chk/*.sv' --covers 'dv/l1/tb/*.sv'

.PHONY: coverage
coverage: $(UNIT_RESULTS) $(TOP_RUNS) $(L1_UNIT_RESULTS) $(L1_TOP_RUNS)
	@mkdir -p $(COV)
	@rm -f $(COV)/*.dat $(COV)/*.txt
	@status=0; \
	 dv/tools/regress summary $(BUILD) dv/tests/tests.list $(BUILD)/l1 dv/l1/tests/tests.list || status=1; \
	 dv/tools/coverage merge $(BUILD) $(COV)/engine.dat || status=1; \
	 dv/tools/coverage report $(COV)/engine.dat $(RTL_F) $(COV_EXCLUDE) --block engine \
	   $(COV_COVERS) > $(COV)/engine.txt || status=1; \
	 cat $(COV)/engine.txt; \
	 dv/tools/coverage merge $(BUILD)/l1 $(COV)/l1.dat || status=1; \
	 dv/tools/coverage report $(COV)/l1.dat $(L1_F) $(COV_EXCLUDE_L1) --block l1 \
	   $(COV_COVERS_L1) > $(COV)/l1.txt || status=1; \
	 cat $(COV)/l1.txt; \
	 exit $$status

# ============================================================================
# Formal proofs
# ============================================================================

# SymbiYosys proofs at reduced sizes, listed in dv/formal/proofs.list
FORMAL_JOBS  ?= 2

formal:
	dv/formal/run $(BUILD)/formal $(FORMAL_JOBS)

# ============================================================================
# Protocol models, run outside CI
# ============================================================================

# The L1 pipeline model also runs in the configurations below, each a copy
# of the model in the build folder with the constants listed changed. The
# timed ones hold memory and resends to the terms of the acceptance bound,
# with the hold limit one above the bound B of the freed resources. The
# latency and one_waiter runs fail that bound, which is a known disagreement
# with the specification, so make model fails until it is resolved.
L1_MODEL_DIR             = $(BUILD)/l1model
L1_PIPELINE             := dv/l1/murphi/yws_l1_pipeline.m
L1_PIPELINE_CONFIGS     := timed latency one_waiter three_warps
L1_PIPELINE_timed       := TIMED=true HOLD_LIMIT=12
L1_PIPELINE_latency     := TIMED=true HOLD_LIMIT=13 READ_LATENCY=2
L1_PIPELINE_one_waiter  := TIMED=true HOLD_LIMIT=10 RECORDS=1
L1_PIPELINE_three_warps := WARPS=3 RECORDS=1
L1_PIPELINE_COPIES       = $(patsubst %,$(L1_MODEL_DIR)/yws_l1_pipeline_%.m,$(L1_PIPELINE_CONFIGS))

# A constant missing from the model stops the copy
$(L1_MODEL_DIR)/yws_l1_pipeline_%.m: $(L1_PIPELINE) Makefile
	@mkdir -p $(@D)
	@cp $< $@.tmp
	@for setting in $(L1_PIPELINE_$*); do \
	   name=$${setting%%=*}; \
	   if ! grep -qE "^  $$name +: " $@.tmp; then \
	     echo "model: no constant $$name in $<" >&2; rm -f $@.tmp; exit 1; \
	   fi; \
	   sed -i -E "s/^(  $$name +: )[^;]*;/\1$${setting#*=};/" $@.tmp; \
	 done
	@mv $@.tmp $@

# The three-warp configuration takes about five minutes on one core
model: $(L1_PIPELINE_COPIES)
	@status=0; \
	 dv/murphi/run_models.sh $(BUILD)/model || status=1; \
	 MODEL_TIME_LIMIT=900 dv/murphi/run_models.sh $(L1_MODEL_DIR) dv/l1/murphi/yws_l1_messages.m \
	   $(L1_PIPELINE) $(L1_PIPELINE_COPIES) || status=1; \
	 exit $$status

clean:
	rm -rf $(BUILD)
