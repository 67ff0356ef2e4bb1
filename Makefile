# Bzura-AWC and Bzura-GC build and checks

TOP := bza_awc_top
RTL_LIST := rtl/bza_awc.f
SYN_LIST := rtl/bza_awc_syn.f
SDC := syn/bza.sdc
LINT_WAIVERS := rtl/lint/bza_awc.vlt
MACRO_MODELS := rtl/syn/fakeregfile_128x64.v rtl/syn/fakeregfile_64x64.v rtl/syn/fakeram7_256x256.v

# The collector, built and checked beside the controller
GC_TOP := bza_gc_top
GC_RTL_LIST := rtl/bza_gc.f
GC_SYN_LIST := rtl/bza_gc_syn.f
GC_LINT_WAIVERS := rtl/lint/bza_gc.vlt

# The read-recovery block, built and checked beside the other two
RR_TOP := bza_rr_top
RR_RTL_LIST := rtl/bza_rr.f
RR_SYN_LIST := rtl/bza_rr_syn.f
RR_LINT_WAIVERS := rtl/lint/bza_rr.vlt

BUILD := build
CI_TARGETS ?= lint test elab coverage mutants formal
CI_ALONGSIDE ?= lint elab formal mutants
LINT_DIR := $(BUILD)/lint
ELAB_DIR := $(BUILD)/elab
SYNTH_DIR := $(BUILD)/synth
GC_SYNTH_DIR := $(BUILD)/synth_gc
RR_SYNTH_DIR := $(BUILD)/synth_rr
PNR_DIR = $(abspath $(BUILD)/pnr)

# List the sources of each build
list_sources = $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*+/d' -e '/^[[:space:]]*$$/d' $(1))
RTL_SOURCES = $(call list_sources,$(RTL_LIST))
SYN_SOURCES = $(call list_sources,$(SYN_LIST))
CHECKERS = $(wildcard rtl/checkers/*.sv)
GC_RTL_SOURCES = $(call list_sources,$(GC_RTL_LIST))
GC_SYN_SOURCES = $(call list_sources,$(GC_SYN_LIST))
RR_RTL_SOURCES = $(call list_sources,$(RR_RTL_LIST))
RR_SYN_SOURCES = $(call list_sources,$(RR_SYN_LIST))

# Give each block the checkers of its own modules
# The register slice is shared, so both builds bind its checker.
GC_CHECKERS = $(wildcard rtl/checkers/bza_gc_*.sv) rtl/checkers/bza_reg_slice_chk.sv
RR_CHECKERS = $(wildcard rtl/checkers/bza_rr_*.sv) rtl/checkers/bza_reg_slice_chk.sv
AWC_CHECKERS = $(filter-out rtl/checkers/bza_gc_% rtl/checkers/bza_rr_%,$(CHECKERS))
FORMAT_SOURCES = $(wildcard rtl/*.v rtl/syn/*.v) $(CHECKERS)

# Point at the ASAP7 slow corner
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
CELL_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeram7_256x256
MACRO_LIBS := $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(MACROS)))
MACRO_LEFS := $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(MACROS)))
TECH_LEF := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
CELL_LEF := $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_EFFORT ?= 2
NUM_CORES ?= $(shell nproc)
TEST_JOBS ?= $(NUM_CORES)

# Share the cores between the layouts that run at once
PNR_JOBS ?= 2
PNR_CORES = $(shell cores=$$(( $(NUM_CORES) / $(PNR_JOBS) )); echo $$(( cores > 0 ? cores : 1 )))

include tools/tools.mk
include syn/units.mk

.PHONY: coverage mutants ci tools-check tool-versions syn-list lint lint-lists lint-format lint-sim lint-syn test elab synth \
	synth-awc synth-gc synth-rr lint-rr elab-rr test-rr-long \
	model formal pnr pnr-units clean

# Run the per-landing checks
# Every step runs even after a failure, so one report shows them all. The
# steps in CI_ALONGSIDE run beside the others, because every step leaves cores
# idle for long stretches at its end, and their output is printed when they
# end. The proofs and the mutants' tests then share the cores, so a proof gets
# 2,400 s, where the mover's cover task took 576 s on a partly loaded machine,
# and a mutant's test twice its usual limit.
ci:
	@mkdir -p $(BUILD)/ci; passed=0; failed=0; \
	for target in $(filter $(CI_ALONGSIDE),$(CI_TARGETS)); do \
	  echo "==== make $$target starts alongside the other steps"; \
	  ( FORMAL_TIME_LIMIT=2400 MUTANT_TIMEOUT=1800 $(MAKE) --no-print-directory $$target \
	      > $(BUILD)/ci/$$target.log 2>&1; \
	    echo $$? > $(BUILD)/ci/$$target.rc ) & \
	done; \
	for target in $(filter-out $(CI_ALONGSIDE),$(CI_TARGETS)); do \
	  echo "==== make $$target"; \
	  if $(MAKE) --no-print-directory $$target; then \
	    echo "==== $$target passed"; passed=$$((passed + 1)); \
	  else \
	    echo "==== $$target FAILED"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	wait; \
	for target in $(filter $(CI_ALONGSIDE),$(CI_TARGETS)); do \
	  echo "==== make $$target"; \
	  cat $(BUILD)/ci/$$target.log; \
	  if [ "$$(cat $(BUILD)/ci/$$target.rc 2>/dev/null)" = 0 ]; then \
	    echo "==== $$target passed"; passed=$$((passed + 1)); \
	  else \
	    echo "==== $$target FAILED"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Check that every tool CI needs is installed
tools-check:
	@status=0; \
	for tool in verilator slang verible-verilog-format $(CI_TOOL_COMMANDS); do \
	  if command -v $$tool >/dev/null 2>&1; then \
	    echo "tools: found $$tool"; \
	  else \
	    echo "tools: $$tool is required but not installed"; status=1; \
	  fi; \
	done; \
	exit $$status

# Print the tool versions
tool-versions:
	@verilator --version
	@slang --version
	@echo "verible-verilog-format $$(verible-verilog-format --version | tr "\t\n" "  ")"
	@$(TOOL_VERSIONS)

# Lint the shipped builds of the three blocks
lint:
	@status=0; \
	for check in lint-lists lint-format lint-sim lint-syn lint-rr; do \
	  $(MAKE) --no-print-directory $$check || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "lint: passed"; else echo "lint: FAILED"; fi; \
	exit $$status

# Check that each block's two file lists differ only in the RAM wrapper
check_lists = echo "lint: comparing $(1) and $(2)"; \
	sed -e 's|^rtl/syn/bza_ram_1r1w.v$$|rtl/bza_ram_1r1w.v|' -e 's|^rtl/syn/bza_ram_1rw.v$$|rtl/bza_ram_1rw.v|' $(2) \
	  | diff -u $(1) - \
	  || { echo "lint: $(2) is out of date, run make syn-list"; exit 1; }; \
	for file in $(call list_sources,$(1)) $(call list_sources,$(2)); do \
	  test -f $$file || { echo "lint: listed file $$file is missing"; exit 1; }; \
	done

lint-lists:
	@$(call check_lists,$(RTL_LIST),$(SYN_LIST))
	@$(call check_lists,$(GC_RTL_LIST),$(GC_SYN_LIST))

# Write the synthesis lists from the simulation lists
syn-list:
	sed 's|^rtl/bza_ram_1r1w.v$$|rtl/syn/bza_ram_1r1w.v|' $(RTL_LIST) > $(SYN_LIST)
	sed 's|^rtl/bza_ram_1r1w.v$$|rtl/syn/bza_ram_1r1w.v|' $(GC_RTL_LIST) > $(GC_SYN_LIST)
	sed -e 's|^rtl/bza_ram_1r1w.v$$|rtl/syn/bza_ram_1r1w.v|' -e 's|^rtl/bza_ram_1rw.v$$|rtl/syn/bza_ram_1rw.v|' \
	  $(RR_RTL_LIST) > $(RR_SYN_LIST)

# Check the formatting
lint-format:
	@echo "lint: checking the format of $(words $(FORMAT_SOURCES)) files"
	@failed=0; \
	for file in $(FORMAT_SOURCES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 \
	    || { echo "lint: $$file is not formatted"; failed=1; }; \
	done; \
	exit $$failed

# Lint the simulation build with its checkers
lint-sim:
	@mkdir -p $(LINT_DIR)
	@echo "lint: Verilator on the simulation build with its checkers"
	verilator --lint-only -Wall --assert --Mdir $(LINT_DIR)/verilator_sim $(LINT_WAIVERS) \
	  -f $(RTL_LIST) $(AWC_CHECKERS) --top-module $(TOP)
	@echo "lint: slang on the simulation build with its checkers"
	slang -Wextra -Werror -Irtl/include $(RTL_SOURCES) $(AWC_CHECKERS) --top $(TOP)
	@echo "lint: Verilator on the collector's simulation build with its checkers"
	verilator --lint-only -Wall --assert --Mdir $(LINT_DIR)/verilator_gc_sim $(GC_LINT_WAIVERS) \
	  -f $(GC_RTL_LIST) $(GC_CHECKERS) --top-module $(GC_TOP)
	@echo "lint: slang on the collector's simulation build with its checkers"
	slang -Wextra -Werror -Irtl/include $(GC_RTL_SOURCES) $(GC_CHECKERS) --top $(GC_TOP)

# Lint the synthesis build with the macro models
lint-syn:
	@mkdir -p $(LINT_DIR)
	@echo "lint: Verilator on the synthesis build"
	verilator --lint-only -Wall --Mdir $(LINT_DIR)/verilator_syn $(LINT_WAIVERS) \
	  -f $(SYN_LIST) $(MACRO_MODELS) --top-module $(TOP)
	@echo "lint: slang on the synthesis build"
	slang -Wextra -Werror -Irtl/include $(SYN_SOURCES) $(MACRO_MODELS) --top $(TOP)
	@echo "lint: Verilator on the collector's synthesis build"
	verilator --lint-only -Wall --Mdir $(LINT_DIR)/verilator_gc_syn $(GC_LINT_WAIVERS) \
	  -f $(GC_SYN_LIST) $(MACRO_MODELS) --top-module $(GC_TOP)
	@echo "lint: slang on the collector's synthesis build"
	slang -Wextra -Werror -Irtl/include $(GC_SYN_SOURCES) $(MACRO_MODELS) --top $(GC_TOP)

# Lint the read-recovery block's two builds
lint-rr:
	@mkdir -p $(LINT_DIR)
	@$(call check_lists,$(RR_RTL_LIST),$(RR_SYN_LIST))
	@echo "lint: Verilator on the read-recovery simulation build with its checkers"
	verilator --lint-only -Wall --assert --Mdir $(LINT_DIR)/verilator_rr_sim $(RR_LINT_WAIVERS) \
	  -f $(RR_RTL_LIST) $(RR_CHECKERS) --top-module $(RR_TOP)
	@echo "lint: slang on the read-recovery simulation build with its checkers"
	slang -Wextra -Werror -Irtl/include $(RR_RTL_SOURCES) $(RR_CHECKERS) --top $(RR_TOP)
	@echo "lint: Verilator on the read-recovery synthesis build"
	verilator --lint-only -Wall --Mdir $(LINT_DIR)/verilator_rr_syn $(RR_LINT_WAIVERS) \
	  -f $(RR_SYN_LIST) $(MACRO_MODELS) --top-module $(RR_TOP)
	@echo "lint: slang on the read-recovery synthesis build"
	slang -Wextra -Werror -Irtl/include $(RR_SYN_SOURCES) $(MACRO_MODELS) --top $(RR_TOP)

# Run the top-level testbench and the unit tests
# A missing script is a failure, because a check that cannot run has not passed.
# The unit tests build with the testbench simulator, as the top-level tests do.
test:
	@status=0; \
	units=$$(ls -d dv/unit/*/ 2>/dev/null); \
	if [ -z "$$units" ]; then \
	  echo "test: no unit test folders under dv/unit"; status=1; \
	fi; \
	mkdir -p $(BUILD)/unit; \
	echo "test: running the unit tests in parallel, logs in $(BUILD)/unit"; \
	for folder in $$units; do \
	  unit=$$(basename $$folder); \
	  script=dv/unit/$$unit/run.sh; \
	  if [ ! -x $$script ]; then \
	    echo "test: $$script is missing or not executable" > $(BUILD)/unit/$$unit.log; \
	    echo 1 > $(BUILD)/unit/$$unit.rc; \
	  else \
	    ( VERILATE="$(VERILATE_COMMAND)" $$script $(BUILD)/unit/$$unit > $(BUILD)/unit/$$unit.log 2>&1; \
	      echo $$? > $(BUILD)/unit/$$unit.rc ) & \
	  fi; \
	done; \
	if [ -x dv/tb/run_tests.sh ]; then \
	  echo "test: dv/tb/run_tests.sh"; \
	  VERILATE="$(VERILATE_COMMAND)" dv/tb/run_tests.sh $(BUILD)/tb || status=1; \
	else \
	  echo "test: dv/tb/run_tests.sh is missing or not executable"; status=1; \
	fi; \
	for script in dv/gc_tb/run_tests.sh dv/gc_awc_tb/run.sh dv/sys_tb/run.sh dv/gc_model/selftest/run.sh \
	  dv/rr_tb/run_tests.sh dv/rr_model/run_selftest.sh; do \
	  if [ -x $$script ]; then \
	    echo "test: $$script"; \
	    JOBS=$(TEST_JOBS) VERILATE="$(VERILATE_COMMAND)" $$script $(BUILD)/$$(dirname $$script | sed -e 's|^dv/||' -e 's|/|_|g') \
	      || status=1; \
	  else \
	    echo "test: $$script is missing or not executable"; status=1; \
	  fi; \
	done; \
	wait; \
	failed_units=""; \
	for folder in $$units; do \
	  unit=$$(basename $$folder); \
	  if [ "$$(cat $(BUILD)/unit/$$unit.rc 2>/dev/null)" = 0 ]; then \
	    echo "test: unit $$unit passed"; \
	  else \
	    echo "test: unit $$unit FAILED"; tail -n 20 $(BUILD)/unit/$$unit.log; \
	    failed_units="$$failed_units $$unit"; \
	  fi; \
	done; \
	if [ -n "$$failed_units" ]; then echo "test: failed units:$$failed_units"; status=1; fi; \
	exit $$status

# Run the read-recovery correction targets over 2,000 codewords, outside CI
test-rr-long:
	TEST_LIST=dv/tests/cases/rr_long.txt TEST_TIMEOUT=3600 JOBS=$(TEST_JOBS) VERILATE="$(VERILATE_COMMAND)" \
	  dv/rr_tb/run_tests.sh $(BUILD)/rr_long

# Check the elaborated design for latches, loops and bad drivers
elab:
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	echo "elab: simulation build"; \
	$(call ELAB_CHECK,sim,$(TOP)) -f $(RTL_LIST) || status=1; \
	echo "elab: synthesis build, macros from their models"; \
	$(call ELAB_CHECK,syn,$(TOP)) $(addprefix $(ELAB_TRUSTED) ,$(MACRO_MODELS)) -f $(SYN_LIST) \
	  || status=1; \
	echo "elab: collector simulation build"; \
	$(call ELAB_CHECK,gc_sim,$(GC_TOP)) -f $(GC_RTL_LIST) || status=1; \
	echo "elab: collector synthesis build, macros from their models"; \
	$(call ELAB_CHECK,gc_syn,$(GC_TOP)) $(addprefix $(ELAB_TRUSTED) ,$(MACRO_MODELS)) -f $(GC_SYN_LIST) \
	  || status=1; \
	$(MAKE) --no-print-directory elab-rr || status=1; \
	if [ $$status -eq 0 ]; then echo "elab: passed"; else echo "elab: FAILED"; fi; \
	exit $$status

# Check the read-recovery block for latches, loops and bad drivers
elab-rr:
	@mkdir -p $(ELAB_DIR)
	@status=0; \
	echo "elab: read-recovery simulation build"; \
	$(call ELAB_CHECK,rr_sim,$(RR_TOP)) -f $(RR_RTL_LIST) || status=1; \
	echo "elab: read-recovery synthesis build, macros from their models"; \
	$(call ELAB_CHECK,rr_syn,$(RR_TOP)) $(addprefix $(ELAB_TRUSTED) ,$(MACRO_MODELS)) -f $(RR_SYN_LIST) \
	  || status=1; \
	if [ $$status -eq 0 ]; then echo "elab: read-recovery passed"; else echo "elab: read-recovery FAILED"; fi; \
	exit $$status

# Synthesize one block at 425 MHz, slow corner
# $(1) is the top, $(2) its sources and $(3) the result folder.
define synthesize_block
@test -n "$(FLOW_HOME)" || { echo "synth: set FLOW_HOME to the flow folder of OpenROAD-flow-scripts"; exit 1; }
@rm -rf $(3) && mkdir -p $(3)
@echo "synth: $(1) into $(3)"
SYN_TOP=$(1) SYN_RESET=rst_n SYN_INCLUDE=rtl/include SYN_FILES="$(2)" \
SYN_SDC=$(SDC) SYN_OUT=$(3) \
SYN_LIBS="$(CELL_LIBS) $(MACRO_LIBS)" SYN_DONT_USE="$(DONT_USE)" \
SYN_TECH_LEF=$(TECH_LEF) SYN_LEFS="$(CELL_LEF) $(MACRO_LEFS)" \
SYN_WIRE_RC=$(PLATFORM_DIR)/setRC.tcl \
SYN_TIE_HIGH="TIEHIx1_ASAP7_75t_R H" SYN_TIE_LOW="TIELOx1_ASAP7_75t_R L" \
SYN_PORT_BUFFER=BUFx2_ASAP7_75t_R \
SYN_EFFORT=$(SYNTH_EFFORT) SYN_THREADS=$(NUM_CORES) \
$(call SYNTHESIZE,$(3)) > $(3)/synth.log 2>&1 \
  || { tail -n 40 $(3)/synth.log; echo "synth: FAILED, see $(3)/synth.log"; exit 1; }
@cp $(SDC) $(3)/$(1).sdc
@$(call SYNTH_SUMMARY,$(3))
endef

# Synthesize the three blocks at full size
synth: synth-awc synth-gc synth-rr

synth-awc:
	$(call synthesize_block,$(TOP),$(SYN_SOURCES),$(SYNTH_DIR))

synth-gc:
	$(call synthesize_block,$(GC_TOP),$(GC_SYN_SOURCES),$(GC_SYNTH_DIR))

synth-rr:
	$(call synthesize_block,$(RR_TOP),$(RR_SYN_SOURCES),$(RR_SYNTH_DIR))

# Lay out the units of the blocks and prove each routed netlist equal to its RTL, outside CI
# Every unit runs even after another fails, so one table shows them all.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: set FLOW_HOME to the flow folder of OpenROAD-flow-scripts"; exit 1; }
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) pnr-units || status=1; \
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	echo "pnr: finished in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ]; then echo "pnr: passed"; else echo "pnr: FAILED"; fi; \
	exit $$status

pnr-units: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/done)

# Lay out each block before the unit it is placed in
PNR_BLOCKS = $(sort $(foreach unit,$(PNR_UNITS),$($(unit)_BLOCKS)))
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
pnr_block_files = $(foreach block,$($(1)_BLOCKS),$(call pnr_results,$(block))/$(block)$(2))
$(foreach unit,$(PNR_UNITS),$(eval \
  $(PNR_DIR)/$(unit)/done: $(foreach block,$($(unit)_BLOCKS),$(PNR_DIR)/$(block)/done)))

# Give the flow one unit and the blocks placed in it
# The flow runs its steps one at a time, so it gets none of the flags of this
# make, whose -j and -k would break its order.
pnr_flow_vars = DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) \
	WORK_HOME=$(PNR_DIR)/$(1)/flow SYNTH_NETLIST_FILES=$(PNR_DIR)/$(1)/synth/$(1).v \
	UNIT_SYN_LIST=$($(1)_SYN_LIST) \
	NUM_CORES=$(PNR_CORES) $(ROUTER_FLOW_VARS) \
	UNIT_IS_BLOCK=$(if $(filter $(1),$(PNR_BLOCKS)),1,0) \
	UNIT_BLOCK_LEFS="$(call pnr_block_files,$(1),.lef)" \
	UNIT_BLOCK_WC_LIBS="$(call pnr_block_files,$(1),_WC.lib)" \
	UNIT_BLOCK_BC_LIBS="$(call pnr_block_files,$(1),_BC.lib)" \
	UNIT_BLOCK_GDS="$(foreach block,$($(1)_BLOCKS),$(call pnr_results,$(block))/6_final.gds)"

# Synthesize one unit, lay it out and check its routed netlist
$(PNR_DIR)/%/done:
	@test -n "$($*_SYN_LIST)" || { echo "pnr: $*: syn/units.mk gives it no synthesis list"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)/synth $(@D)/flow $(@D)/equiv/in
	@echo "pnr: $*: synthesis from $($*_SYN_LIST)$(if $($*_PARAMS), with $($*_PARAMS))"
	@SYN_TOP=$* SYN_PARAMS="$($*_PARAMS)" SYN_BLACKBOXES="$($*_BLOCKS)" \
	SYN_RESET=rst_n SYN_INCLUDE=rtl/include \
	SYN_FILES="$(call list_sources,$($*_SYN_LIST))" SYN_SDC=$(SDC) SYN_OUT=$(@D)/synth \
	SYN_REFERENCE=$(@D)/synth/reference.v \
	SYN_LIBS="$(CELL_LIBS) $(MACRO_LIBS) $(call pnr_block_files,$*,_WC.lib)" \
	SYN_DONT_USE="$(DONT_USE)" SYN_TECH_LEF=$(TECH_LEF) \
	SYN_LEFS="$(CELL_LEF) $(MACRO_LEFS) $(call pnr_block_files,$*,.lef)" \
	SYN_WIRE_RC=$(PLATFORM_DIR)/setRC.tcl \
	SYN_TIE_HIGH="TIEHIx1_ASAP7_75t_R H" SYN_TIE_LOW="TIELOx1_ASAP7_75t_R L" \
	SYN_PORT_BUFFER=BUFx2_ASAP7_75t_R \
	SYN_EFFORT=$(SYNTH_EFFORT) SYN_THREADS=$(PNR_CORES) \
	$(call SYNTHESIZE,$(@D)/synth) > $(@D)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(@D)/synth/synth.log; echo "pnr: $*: synthesis FAILED"; exit 1; }
	@echo "pnr: $*: place and route"
	@MAKEFLAGS= $(MAKE) --no-print-directory -C $(@D)/flow -f $(FLOW_HOME)/Makefile \
	  $(call pnr_flow_vars,$*) finish $(if $(filter $*,$(PNR_BLOCKS)),generate_abstract) \
	  > $(@D)/flow.log 2>&1 \
	  || { tail -n 20 $(@D)/flow.log; echo "pnr: $*: place and route FAILED"; exit 1; }
	@echo "pnr: $*: equivalence of the routed netlist"
	@cp $(@D)/synth/reference.v $(@D)/synth/reference.v.boxes $(@D)/equiv/in/
	@cp -r $(@D)/synth/stages $(@D)/equiv/in/stages
	@cp $(@D)/flow/results/asap7/$*/base/6_final.v $(@D)/equiv/in/$*.v
	@$(call EQUIV_JOB,$*,$(CELL_LIBS) $(MACRO_LIBS) $(call pnr_block_files,$*,_WC.lib)) \
	  > $(@D)/equiv/job.yaml
	@cd $$(cd $(@D)/equiv && pwd -P) && $(EQUIV_CHECK) > check.log 2>&1; \
	rc=$$?; echo $$rc > $(@D)/equiv/exit_code; \
	if [ $$rc -ne 0 ]; then tail -n 20 $(@D)/equiv/check.log; echo "pnr: $*: equivalence FAILED"; exit 1; fi
	@echo "pnr: $*: done"
	@touch $@

# Run the protocol models, outside CI
model:
	@test -x dv/protocol/run.sh || { echo "model: dv/protocol/run.sh is missing"; exit 1; }
	dv/protocol/run.sh $(BUILD)/model

# Measure line and branch coverage of the three blocks over their top-level tests
# Coverage needs Verilator's own build, so this target never uses the team
# simulator. A block fails below 90% of its lines or branches or on a failed
# test, and the collector and Bzura-RR also fail on a cover point of their
# plans that no test reached. Bzura-RR adds its decoder's unit cases, whose
# shuffled code makes reads wait on pending columns. Every block runs even
# after one fails, and the last line gives one verdict. Bzura-AWC's power-cut
# campaign runs in make test only, because under Verilator's coverage build it
# would take most of the CI time while adding little coverage to the directed
# power tests. The collector runs its whole list, cut campaign included, and
# its test with a real Bzura-AWC runs in make test only, in a harness of its own.
coverage:
	@status=0; \
	COVERAGE_MIN=90 TEST_EXCLUDE='^power_cut_campaign$$' dv/tb/coverage.sh $(BUILD)/coverage || status=1; \
	COVERAGE_MIN=90 JOBS=$(TEST_JOBS) dv/gc_tb/coverage.sh $(BUILD)/coverage_gc || status=1; \
	COVERAGE_MIN=90 JOBS=$(TEST_JOBS) dv/rr_tb/coverage.sh $(BUILD)/coverage_rr || status=1; \
	if [ $$status -eq 0 ]; then echo "coverage: passed"; else echo "coverage: FAILED"; fi; \
	exit $$status

# Run the mutants of the mutant table against their tests
# The tests build with the testbench simulator, as in make test.
mutants:
	@test -x dv/mutants/run.sh || { echo "mutants: dv/mutants/run.sh is missing"; exit 1; }
	VERILATE="$(VERILATE_COMMAND)" dv/mutants/run.sh $(BUILD)/mutants

# Run the formal proofs
formal:
	@test -x dv/formal/run.sh || { echo "formal: dv/formal/run.sh is missing"; exit 1; }
	dv/formal/run.sh $(BUILD)/formal

# Run the four-shard system test with more power cuts, outside CI
.PHONY: system-long
system-long:
	@test -x dv/sys_tb/run.sh || { echo "system-long: dv/sys_tb/run.sh is missing"; exit 1; }
	JOBS=$(TEST_JOBS) VERILATE="$(VERILATE_COMMAND)" TEST_LIST=dv/tests/cases/sys_long_tests.txt \
	  dv/sys_tb/run.sh $(BUILD)/sys_tb_long

# Simulate the synthesized netlists, outside CI
# Each block's netlist runs top-level tests in its harness, then leaves reset
# from unknown state in the four-state simulator, with the platform's RVT cell
# models and the register-file models. Every block runs even after another
# fails, and the last line gives one verdict.
GLS_DIR := $(BUILD)/gls
GLS_BLOCKS ?= awc gc rr
GLS_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_NETLIST_awc = $(SYNTH_DIR)/$(TOP).v
GLS_NETLIST_gc = $(GC_SYNTH_DIR)/$(GC_TOP).v
GLS_NETLIST_rr = $(RR_SYNTH_DIR)/$(RR_TOP).v

.PHONY: gls
gls: $(addprefix synth-,$(filter awc gc rr,$(GLS_BLOCKS)))
	@test -x dv/gls/run.sh || { echo "gls: dv/gls/run.sh is missing"; exit 1; }
	@test -n "$(strip $(GLS_BLOCKS))" || { echo "gls: GLS_BLOCKS names no block"; exit 1; }
	@status=0; \
	$(foreach block,$(GLS_BLOCKS),echo "gls: block $(block)"; \
	GLS_VERILATE="$(GLS_VERILATE)" GLS_SIMULATE="$(GLS_SIMULATE)" CELL_MODELS="$(GLS_CELL_MODELS)" \
	  dv/gls/run.sh $(block) $(GLS_DIR)/$(block) $(GLS_NETLIST_$(block)) $(MACRO_MODELS) || status=1;) \
	if [ $$status -eq 0 ]; then echo "gls: passed"; else echo "gls: FAILED"; fi; \
	exit $$status

# Remove the build products
clean:
	rm -rf $(BUILD)
