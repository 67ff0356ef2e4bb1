# Team tool commands

# Check the elaboration
# The chip rules refuse undriven and multiply driven nets and logic loops, and
# --no-latches refuses every latch. The run record makes a run that could not
# decide exit non-zero rather than pass.
# $(1) names the run and $(2) is the top.
ELAB_CHECK = gatesyn --run-record $(ELAB_DIR)/$(1).run.json lint --top $(2) \
	--rules chip --no-latches --lists $(ELAB_DIR)/$(1)_
ELAB_TRUSTED = --ours

# Synthesize a block or a layout unit into folder $(1)
SYNTHESIZE = gatesyn --run-record $(1)/run.json tools/synth.tcl

# Summarize the synthesis run in folder $(1)
# The report slack takes ideal clocks and fan-out wires before repair. The
# layout estimate (FLOW-040) adds wires, the clock tree and port buffers.
SYNTH_SUMMARY = \
	sed -n -e 's/^cells /synth: cells /p' -e 's/^registers /synth: registers /p' \
	  -e 's/^area /synth: area (um2) /p' \
	  -e 's/^worst slack /synth: worst setup slack, ideal clock (ps) /p' \
	  -e 's/^total negative slack /synth: total negative slack, ideal clock (ps) /p' \
	  $(1)/results.txt; \
	sed -n -e 's/.*\[FLOW-040\] /synth: layout estimate: /p' \
	  -e 's/.*\[FLOW-046\] the latest path runs /synth: latest estimated path runs /p' \
	  $(1)/synth.log; \
	awk '$$1 ~ /^fake/ { print "synth: macros " $$2 " x" $$1 }' $(1)/cells.txt; \
	awk '/slack -/ && shown < 10 { sub(/^Endpoint /, ""); print "synth: failing " $$0; shown++ }' \
	  $(1)/endpoints.txt

# Choose the testbench simulator
# The team simulator takes Verilator's options and C++ harnesses, and make test
# and make mutants build every test with it. Give TEST_SIMULATOR=verilator to
# build the tests with Verilator instead, which coverage needs.
TEST_SIMULATOR ?= team
ifeq ($(TEST_SIMULATOR),team)
VERILATE_COMMAND = poppy verilate
else
VERILATE_COMMAND = verilator
endif

# Simulate the synthesized netlist
# The harness is built with the testbench simulator, as make test does. The
# four-state run turns off the cells' specify blocks, so it has no timing.
GLS_VERILATE = $(VERILATE_COMMAND)
GLS_SIMULATE = poppy sim -nospecify

# List the commands CI needs
CI_TOOL_COMMANDS = gatesyn poppy

# Print the versions
TOOL_VERSIONS = for tool in gatesyn laypnr poppy eqcheck; do \
	printf '%-8s ' $$tool; $$tool --version 2>&1 | head -n 1; done

# Run the stock layout flow with the router
# The router takes OpenROAD's command line and Tcl, so it stands in for
# openroad under the flow's own scripts.
ROUTER_FLOW_VARS = OPENROAD_EXE=$(shell command -v laypnr)

# Write the equivalence job for unit $(1) and libraries $(2)
# The reference, netlist and stages lie in in/, one folder below the folder
# the check runs in, because the checker refuses inputs in its own folder.
# Macros are compared at their pins, as the reference boxes them.
EQUIV_BUDGET_S ?= 1800
equiv_comma := ,
equiv_space := $(subst ,, )
equiv_list = $(subst $(equiv_space),$(equiv_comma)$(equiv_space),$(strip $(foreach item,$(1),'$(item)')))
EQUIV_JOB = printf '%s\n' \
	"input_paths:" \
	"  - ['in/reference.v', 'in/reference.v.boxes']" \
	"  - ['in/$(1).v', 'in/reference.v.boxes']" \
	"verilog_design1_top: '$(1)'" \
	"verilog_design2_top: '$(1)'" \
	"liberty_files: [$(call equiv_list,$(2))]" \
	"mode: replace" \
	"golden_x: free" \
	"coarse_cells: true" \
	"clock: ['clk']" \
	"hints: ['in/stages']" \
	"report_json: report.json" \
	"budget_wall_s: $(EQUIV_BUDGET_S)"

# Check equivalence from the job file in the current folder
# Only exit 0 is a proof. 1 is a difference and 2 or more no answer.
EQUIV_CHECK = eqcheck --config job.yaml
