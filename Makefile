# Fairlead-TOE build, lint and test targets.
SHELL := /bin/bash
MAKEFLAGS += --no-print-directory
BUILDS := 100g 4x25g
JOBS ?= $(shell nproc)
UNIT_DIRS := $(sort $(patsubst %/runs.txt,%,$(wildcard dv/unit/*/runs.txt)))
export TMPDIR ?= /tmp
# Verilator compiles its runtime once per testbench build; ccache shares those objects
export OBJCACHE ?= $(if $(shell command -v ccache),ccache,)

.PHONY: all ci lint lint-header test elab model mutants mutants-draw clean $(addprefix test-,$(notdir $(UNIT_DIRS)))

all: lint test elab

# CI runs every check in turn and ends with the test totals
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) mutants
	$(MAKE) test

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

# MUTANTS
mutants:
	scripts/mutants.sh run

mutants-draw:
	scripts/mutants.sh draw $(UNIT)

clean:
	rm -rf build
