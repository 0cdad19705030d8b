SHELL := /bin/bash
export TMPDIR ?= /tmp

TOP := ck_icn
FILELIST := rtl/ck_icn.f
BUILD := build
TESTS ?=
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(FILELIST)

.PHONY: all lint test coverage elab formal mutants mutants-draw model synth power pnr gate torus clean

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

# COVERAGE
# The test benches are built with coverage, so MERGE_ONLY=1 checks the data of the last test run.
coverage:
	python3 scripts/run_tests.py --coverage $(if $(TESTS),--tests '$(TESTS)') $(if $(MERGE_ONLY),--merge-only)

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

# SYNTHESIS
# The stock flow synthesizes the full-size design for ASAP7, then OpenSTA times it at the slow corner.
FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth
NETLIST := $(BUILD)/synth/results/asap7/$(TOP)/base/1_2_yosys.v

synth:
	$(FLOW) synth
	set -o pipefail; LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  NETLIST=$(NETLIST) SDC_FILE=syn/constraints.sdc PATHS_FILE=$(BUILD)/synth/paths.rpt \
	  sta -no_splash -exit syn/report.tcl | tee $(BUILD)/synth/report.txt

# LAYOUT
# The block is far past the size the flow can lay out here, so each run takes one unit at full
# size, chosen by UNIT. doc/flow.rst lists the units that are laid out.
UNIT ?= ck_pwr
PNR_FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr \
  UNIT=$(UNIT) NUM_CORES=$(or $(NUM_CORES),2)

pnr:
	$(PNR_FLOW) finish
	$(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=7_pnr_report run

# POWER
# Activity of node 4 of a 2 x 2 x 2 torus, where all six links of a node are connected: uniform
# traffic at 40 % offered load, and no traffic with PWR_IDLE programmed, so that every port is
# in low power before the dump starts.
POWER := $(BUILD)/power
POWER_SOURCE := torus testbench, 2 x 2 x 2, node 4
POWER_TOP := ck_torus_tb
POWER_FILES := -f dv/torus/tb_power.f
POWER_SCOPE := ck_torus_tb/g_node[4]/u_node/u_dut/u_icn
POWER_RUN := +test=power +x=2 +y=2 +z=2 +seed=7 +dump_node=4 +dump_start=6000 +dump_cycles=10000
POWER_load := $(POWER_RUN) +load_pct=40
POWER_idle := $(POWER_RUN) +load_pct=0
POWER_SOURCES := $(wildcard rtl/*/*.sv dv/common/*.sv dv/common/*.svh dv/torus/*)

power: $(POWER)/load.act $(POWER)/idle.act
	$(FLOW) $(abspath $(NETLIST))
	set -o pipefail; LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  NETLIST=$(NETLIST) SDC_FILE=syn/constraints.sdc SOURCE="$(POWER_SOURCE)" \
	  ACTIVITY="load $(POWER)/load.act idle $(POWER)/idle.act" \
	  sta -no_splash -exit syn/power.tcl | tee $(POWER)/report.txt

# A run that does not pass leaves no activity, so the power of a broken run is never reported.
$(POWER)/%.act: $(POWER)/sim/sim
	$(POWER)/sim/sim $(POWER_$*) +dump=$(POWER)/$*.saif > $(POWER)/$*.log 2>&1 \
	  && grep -q "TEST PASSED" $(POWER)/$*.log || (tail -20 $(POWER)/$*.log; false)
	python3 scripts/saif_activity.py $(POWER)/$*.saif $@ '$(POWER_SCOPE)'

# The build is flat, because a hierarchical build leaves the signals of the node out of the SAIF.
# Its C++ is about 400 MB, so each file is compiled alone and without optimization. The two
# grouped files of a default -O2 build were still compiling after 25 minutes.
$(POWER)/sim/sim: $(POWER_SOURCES)
	mkdir -p $(POWER)
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --trace-underscore -j 2 --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  --top-module $(POWER_TOP) $(POWER_FILES) --Mdir $(POWER)/sim -o sim \
	  > $(POWER)/build.log 2>&1 || (tail -20 $(POWER)/build.log; false)

# FORMAL
# The proofs of dv/formal, three at a time, each task named file.task, and the equivalence of
# planted fault M21 by k-induction with a cover that shows the two copies differ. A task passes
# only when sby reports PASS, so a failed, undecided or broken proof fails the target.
FORMAL_TASKS := ck_link.bmc ck_link.cover ck_eject.bmc ck_eject.cover ck_ibuf.slots ck_ibuf.flits \
  ck_ibuf.cover ck_swalloc.prove ck_swalloc.cover ck_vcalloc.bmc ck_vcalloc.cover \
  ck_escape_ring.prove ck_escape_ring.cover
FORMAL_JOBS ?= 3

formal:
	mkdir -p $(BUILD)/formal
	$(MAKE) --no-print-directory -j $(FORMAL_JOBS) -k $(addprefix formal-,$(FORMAL_TASKS) nak_reset)

formal-nak_reset:
	set -o pipefail; sby -f --prefix $(BUILD)/formal/nak_reset dv/link_unit/nak_reset.sby \
	  | grep -E 'summary|DONE'

# Each task has a folder of its own, because tasks that share a prefix also share one status
# database, which two runs can find locked.
formal-%:
	set -o pipefail; sby -f -d $(BUILD)/formal/$* dv/formal/$(basename $*).sby \
	  $(subst .,,$(suffix $*)) | grep -E 'summary|DONE'

# TORUS
torus:
	python3 scripts/run_tests.py --list dv/torus/long.list $(if $(TESTS),--tests '$(TESTS)')

# MODEL
# Runs outside CI.
model:
	$(MAKE) -C dv/model

clean:
	rm -rf $(BUILD)
