SHELL := /bin/bash
export TMPDIR ?= /tmp

TOP := ck_icn
FILELIST := rtl/ck_icn.f
BUILD := build
TESTS ?=
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(FILELIST)

.PHONY: all lint test elab mutants mutants-draw model clean

all: lint elab test

# LINT
# Each shipped build: the behavioural RAM models and the ASAP7 macro mapping.
lint:
	$(VERILATOR_LINT)
	$(VERILATOR_LINT) -DCK_ASAP7_MACROS -DCK_ASAP7_CELLS --bbox-unsup syn/asap7_blackbox.sv
	slang --top $(TOP) -f $(FILELIST) --error-limit 20 -Wunassigned-variable -Werror
	slang --top $(TOP) -f $(FILELIST) -DCK_ASAP7_MACROS -DCK_ASAP7_CELLS syn/asap7_blackbox.sv --error-limit 20 -Werror

# TEST
test:
	python3 scripts/run_tests.py $(if $(TESTS),--tests '$(TESTS)')

# ELAB
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@# The slang front end ties an undriven net to x, so such a tie is an undriven net.
	@! grep -nE "^  connect \\S+ .*[0-9]+'[01]*x" $(BUILD)/elab/ck_icn.il || (echo "elab: undriven nets above"; false)
	@echo "elab: no latch, loop, undriven or multiply driven net"

# MUTANTS
mutants:
	python3 scripts/mutants.py run

mutants-draw:
	python3 scripts/mutants.py draw

# MODEL
# Runs outside CI.
model:
	$(MAKE) -C dv/model

clean:
	rm -rf $(BUILD)
