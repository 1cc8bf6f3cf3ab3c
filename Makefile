# Fairlead-TOE build, lint and test targets.
SHELL := /bin/bash
MAKEFLAGS += --no-print-directory
BUILDS := 100g 4x25g
JOBS ?= $(shell nproc)
UNIT_DIRS := $(sort $(patsubst %/runs.txt,%,$(wildcard dv/unit/*/runs.txt)))
CI_CHECKS := lint elab test coverage formal mutants
CHECK_TARGET_coverage := coverage-report
export TMPDIR ?= /tmp
# Verilator compiles its runtime once per testbench build; ccache shares those objects
export OBJCACHE ?= $(if $(shell command -v ccache),ccache,)

.PHONY: all ci lint lint-header test elab model coverage coverage-report formal mutants mutants-draw synth pnr clean \
  $(addprefix test-,$(notdir $(UNIT_DIRS))) $(addprefix check-,$(CI_CHECKS))

all: lint test elab

# CI
# The checks run side by side, each one's output kept together, and the report ends the run with one line a
# check. A check that left no verdict did not run, and the report fails it. The top-level bench's builds and
# runs are the longest chain, so every other bench and every mutant yields the CPU to them.
ci: export YIELD_NICE := 10
ci: export BUILD_LOCKS ?= $(CURDIR)/build
ci:
	rm -rf build/report
	-$(MAKE) -k -j$(words $(CI_CHECKS)) --output-sync=recurse $(addprefix check-,$(CI_CHECKS))
	scripts/ci_report.sh $(CI_CHECKS)

# The coverage report reads the data of the test target's top-level runs
check-coverage: check-test

$(addprefix check-,$(CI_CHECKS)): check-%:
	@mkdir -p build/report
	@set -o pipefail; if $(MAKE) $(or $(CHECK_TARGET_$*),$*) 2>&1 | tee build/report/$*.log; \
	  then echo PASS > build/report/$*.status; else echo FAIL > build/report/$*.status; fi

# LINT
lint: $(addprefix lint-,$(BUILDS)) lint-header

lint-header:
	gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only -x c sw/flt_regs.h

lint-%:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/flt_$*.f --top-module flt_toe
	slang --quiet -f rtl/flt_$*.f --top flt_toe

# TESTS
test:
	scripts/run_tests.sh $(JOBS) $(UNIT_DIRS)

# Phony targets skip implicit rules, so each testbench gets a static pattern rule
$(addprefix test-,$(notdir $(UNIT_DIRS))): test-%:
	scripts/unit_test.sh dv/unit/$*

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p build/elab
	yosys -q -l build/elab/$*.log -p "read_slang -f rtl/flt_$*.f --top flt_toe --ignore-assertions; \
	  hierarchy -check -top flt_toe; proc; flatten; opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# PROTOCOL MODELS (outside CI)
model: model-check

include model/Makefile.inc

# SYNTHESIS (outside CI)
# Full-size units in the ASAP7 flow, three runs at a time, one thread each. Units
# whose RTL reads the port fields of the configuration also run in the 4 x 25G
# build. The others give the same netlist in both builds. The flt_toe run takes
# the rest of the design with every other unit top emptied.
SYNTH_UNITS ?= flt_conn flt_bufmgr flt_ackgen flt_lookup flt_rx_parse flt_egress flt_axi \
  flt_ctrl_regs flt_ctrl_cmd flt_place flt_ooo flt_frag flt_tso flt_tso_retx flt_rtx flt_sched flt_toe
SYNTH_PORT_UNITS := flt_rx_parse flt_bufmgr flt_egress flt_ctrl_regs flt_place flt_sched flt_toe
SYNTH_RUNS ?= $(addsuffix -100g,$(SYNTH_UNITS)) $(addsuffix -4x25g,$(filter $(SYNTH_PORT_UNITS),$(SYNTH_UNITS)))
SYNTH_JOBS ?= 3
SYNTH_OUT ?= $(CURDIR)/build/synth
SYNTH_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  UNIT=$(firstword $(subst -, ,$*)) BUILD=$(lastword $(subst -, ,$*)) SIZE=full NUM_CORES=1

synth:
	-$(MAKE) -k -j$(SYNTH_JOBS) $(addprefix synth-,$(SYNTH_RUNS))
	python3 syn/summary.py $(SYNTH_OUT) $(SYNTH_RUNS)

$(addprefix synth-,$(SYNTH_RUNS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_OUT)/$* && mkdir -p $(SYNTH_OUT)/$*
	cd $(SYNTH_OUT)/$* && $(SYNTH_FLOW) synth >flow.log 2>&1 && \
	  $(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing >>flow.log 2>&1

# LAYOUT (outside CI)
# Every run of the synthesis list goes through the whole ASAP7 flow at 1/16
# size, PNR_JOBS runs at a time with PNR_CORES threads each. A run fails on an
# unrouted net, a router DRC violation, or negative setup or hold slack at
# either corner after extraction. The flow's steps must run one at a time, so
# its make gets -j1 whatever the outer one has, and syn/flow_rules.mk names
# the steps that write two of its timing constraint files.
PNR_RUNS ?= $(SYNTH_RUNS)
PNR_JOBS ?= 1
PNR_CORES ?= 4
PNR_OUT ?= $(CURDIR)/build/pnr
PNR_FLOW = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile -f $(CURDIR)/syn/flow_rules.mk DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  UNIT=$(firstword $(subst -, ,$*)) BUILD=$(lastword $(subst -, ,$*)) SIZE=small NUM_CORES=$(PNR_CORES)

# The gate-level checks below run on the netlists of these runs, and any
# failure of them or of a layout fails the target.
pnr:
	-$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_RUNS))
	status=0; \
	  $(MAKE) -k -j$(GATE_JOBS) $(addprefix gate-x-,$(GATE_X_RUNS)) || status=1; \
	  $(MAKE) -k $(addprefix gate-top-,$(BUILDS)) || status=1; \
	  python3 syn/pnr_summary.py $(PNR_OUT) $(PNR_RUNS) || status=1; \
	  exit $$status

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*
	cd $(PNR_OUT)/$* && $(PNR_FLOW) finish >flow.log 2>&1 && \
	  $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check >>flow.log 2>&1

# GATE-LEVEL CHECKS (outside CI)
# The synthesized netlist of each layout run starts from X in Icarus with the
# ASAP7 cell models and the macro models, and every control output must be
# known after reset. The gate-x targets read the netlists that the pnr targets
# left in PNR_OUT.
include syn/units.mk
unit_top = $(or $(UNIT_TOP_$(1)),$(1))
GATE_OUT ?= $(CURDIR)/build/gate
GATE_JOBS ?= 2
GATE_X_RUNS ?= $(PNR_RUNS)
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v $(wildcard $(CURDIR)/syn/models/*.v)
gate_netlist = $(PNR_OUT)/$(1)/results/asap7/$(subst -,_,$(1))_small/base/1_2_yosys.v

.PHONY: gate-x $(addprefix gate-x-,$(GATE_X_RUNS))

gate-x:
	$(MAKE) -k -j$(GATE_JOBS) $(addprefix gate-x-,$(GATE_X_RUNS))

$(addprefix gate-x-,$(GATE_X_RUNS)): gate-x-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(GATE_OUT)/x/$*
	python3 syn/gate/x_check.py --netlist $(call gate_netlist,$*) --top $(call unit_top,$(firstword $(subst -, ,$*))) \
	  --out $(GATE_OUT)/x/$* --cells $(GATE_MODELS)

# The netlist of the whole design is the flt_toe run's netlist with every
# emptied unit filled from its own run, the 4 x 25G build taking the 100G run
# of a unit that has no run of its own. One receive run of the top-level
# testbench then runs on it in Verilator at 1/16 size.
GATE_TOP_BUILD_100g := 2
GATE_TOP_BUILD_4x25g := 3
GATE_TOP_CFG_100g := flt_pkg::CFG_100G_SMALL
GATE_TOP_CFG_4x25g := flt_pkg::CFG_4X25G_SMALL
# The 1/16 port FIFOs hold 1,024 bytes, so the run takes 200 frames of 64 bytes
GATE_TOP_RUN_100g ?= b100_rx_small1
GATE_TOP_RUN_4x25g ?= b4x25_rx_rate1
GATE_TOP_ARGS_100g ?= +frames=200
GATE_TOP_ARGS_4x25g ?= +frames=200 +rate_length=64
gate_unit_run = $(if $(filter $(1)-$(2),$(PNR_RUNS)),$(1)-$(2),$(1)-100g)

.PHONY: $(addprefix gate-top-,$(BUILDS))

$(addprefix gate-top-,$(BUILDS)): gate-top-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(GATE_OUT)/top/$*
	python3 syn/gate/assemble.py --glue $(call gate_netlist,flt_toe-$*) --cfg $(GATE_TOP_CFG_$*) \
	  --build $(GATE_TOP_BUILD_$*) --out $(GATE_OUT)/top/$*/flt_toe_gate.v \
	  $(foreach unit,$(filter-out flt_toe,$(SYNTH_UNITS)),--unit $(unit)=$(call gate_netlist,$(call gate_unit_run,$(unit),$*)) \
	    --top $(unit)=$(call unit_top,$(unit)) --params "$(unit)=$(UNIT_PARAMS_$(unit))")
	GATE_TOP_PLUSARGS='$(GATE_TOP_ARGS_$*)' syn/gate/top_test.sh $(GATE_OUT)/top/$* $(GATE_TOP_BUILD_$*) $(GATE_TOP_RUN_$*) \
	  syn/gate/flt_gate_probe.sv $(GATE_MODELS) $(GATE_OUT)/top/$*/flt_toe_gate.v

# COVERAGE
# Line, branch and cover-point figures of each RTL unit over the top-level testbench's runs. That bench's
# builds always count them, so the test target's runs leave the data and CI only reads it. Runs that fail
# still give their data; the test target judges them.
COVERAGE_OUT = $(or $(TEST_OUT),$(CURDIR)/build/test)/toe

coverage:
	-scripts/unit_test.sh dv/unit/toe
	$(MAKE) coverage-report

coverage-report:
	python3 scripts/coverage_report.py dv/unit/toe $(COVERAGE_OUT)

# FORMAL
# The FIFO harness is proved in full for the flop FIFO (abc pdr) and to a depth of 20 cycles for the RAM
# FIFO (smtbmc). The same properties run as assertions in the fifo_proof testbench.
FORMAL_TASKS := flops ram

formal: $(addprefix formal-fifo-,$(FORMAL_TASKS))

formal-fifo-%:
	mkdir -p build/formal
	cd dv/formal && sby -f -d $(CURDIR)/build/formal/fifo_$* fifo.sby $* >/dev/null
	@grep -E 'DONE|failed assertion' build/formal/fifo_$*/logfile.txt

# MUTANTS
mutants:
	scripts/mutants.sh run

# UNIT names the rows; FILES defaults to the unit's own file
mutants-draw:
	scripts/mutants.sh draw $(UNIT) $(or $(FILES),$(wildcard rtl/*/flt_$(UNIT).sv))

clean:
	rm -rf build
