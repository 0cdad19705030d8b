SHELL := /bin/bash
export TMPDIR ?= /tmp

TOP := ck_icn
FILELIST := rtl/ck_icn.f
BUILD := build
TESTS ?=
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(FILELIST)
# Layout tops at reduced sizes, linted and elaborated with the block
REDUCED_TOPS := ck_inject_reduced ck_eject_reduced ck_csr_reduced ck_vcalloc_reduced

.PHONY: all lint test coverage elab formal formal-targets mutants mutants-draw model synth power pnr gate gate-test gate-reset torus clean

all: lint elab test

# LINT
# Each shipped build: the behavioural RAM models and the ASAP7 macro mapping.
lint:
	$(VERILATOR_LINT)
	$(VERILATOR_LINT) -DCK_ASAP7_MACROS -DCK_ASAP7_CELLS --bbox-unsup syn/asap7_blackbox.sv
	slang --top $(TOP) -f $(FILELIST) --error-limit 20 -Wunassigned-variable -Werror
	slang --top $(TOP) -f $(FILELIST) -DCK_ASAP7_MACROS -DCK_ASAP7_CELLS syn/asap7_blackbox.sv --error-limit 20 -Werror
	set -e; for top in $(REDUCED_TOPS); do \
	  verilator --lint-only -Wall --top-module $$top rtl/lint_waivers.vlt syn/pnr_reduced.vlt -f $(FILELIST) syn/pnr_reduced.sv; \
	  verilator --lint-only -Wall --top-module $$top rtl/lint_waivers.vlt syn/pnr_reduced.vlt -f $(FILELIST) \
	    -DCK_ASAP7_MACROS -DCK_ASAP7_CELLS --bbox-unsup syn/asap7_blackbox.sv syn/pnr_reduced.sv; \
	  slang --top $$top -f $(FILELIST) syn/pnr_reduced.sv --error-limit 20 -Wunassigned-variable -Werror; \
	  slang --top $$top -f $(FILELIST) -DCK_ASAP7_MACROS -DCK_ASAP7_CELLS syn/asap7_blackbox.sv syn/pnr_reduced.sv \
	    --error-limit 20 -Werror; \
	done

# TEST
test:
	python3 scripts/run_tests.py $(if $(TESTS),--tests '$(TESTS)')

# COVERAGE
# MERGE_ONLY=1 checks the data of the last test run.
coverage:
	python3 scripts/run_tests.py --coverage $(if $(TESTS),--tests '$(TESTS)') $(if $(MERGE_ONLY),--merge-only)

# ELAB
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	yosys -q -l $(BUILD)/elab/yosys_reduced.log -s syn/elab_reduced.ys
	@# The slang front end ties an undriven net to x, so such a tie is an undriven net.
	@! grep -nE "^  connect \\S+ .*[0-9]+'[01]*x" $(BUILD)/elab/ck_icn.il $(REDUCED_TOPS:%=$(BUILD)/elab/%.il) \
	  || (echo "elab: undriven nets above"; false)
	@echo "elab: no latch, loop, undriven or multiply driven net"

# MUTANTS
mutants:
	python3 scripts/mutants.py run

mutants-draw:
	python3 scripts/mutants.py draw

# SYNTHESIS
FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth
NETLIST := $(BUILD)/synth/results/asap7/$(TOP)/base/1_2_yosys.v

synth:
	$(FLOW) synth
	set -o pipefail; LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  NETLIST=$(NETLIST) SDC_FILE=syn/constraints.sdc PATHS_FILE=$(BUILD)/synth/paths.rpt \
	  sta -no_splash -exit syn/report.tcl | tee $(BUILD)/synth/report.txt

# LAYOUT
# One unit at full size or one reduced-size top per run, chosen by UNIT
UNIT ?= ck_pwr
PNR_FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr \
  UNIT=$(UNIT) NUM_CORES=$(or $(NUM_CORES),2)

pnr:
	$(PNR_FLOW) finish
	$(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=7_pnr_report run

# GATE-LEVEL SIMULATION
GATE := $(BUILD)/gate
GATE_UNITS ?= ck_pwr ck_obuf ck_xbar ck_swalloc ck_ibuf ck_link ck_csr ck_vcalloc ck_eject ck_inject
GATE_UNIT ?=
GATE_LIST = $(or $(GATE_UNIT),$(GATE_UNITS))
GATE_NETLIST ?= $(NETLIST)
GATE_RUN := +test=single +bytes=8192 +seed=6
GATE_BUILD_LIMIT ?= 2400
GATE_RUN_LIMIT ?= 1200
ASAP7_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
SRAM_MODELS := $(wildcard dv/gate/fakeram7_*.v)
GATE_CELL_MODELS := $(filter-out %_SEQ_RVT_TT_220101.v,$(ASAP7_MODELS)) dv/gate/asap7_seq_cells.v
GATE_RTL = $(filter-out %/$*.sv,$(shell cat $(FILELIST))) $(shell grep -v '^[-+]' dv/top/tb.f)
GATE_SOURCES = $(if $(wildcard dv/gate/$*.sv),$(GATE)/$*/$*_rtl.sv dv/gate/$*.sv) $(GATE)/$*/netlist.v

gate: gate-test gate-reset

# The netlist is also the layout's synthesis result, so make must not delete it as an
# intermediate file after the test.
$(BUILD)/pnr/results/asap7/%/base/1_2_yosys.v:
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr \
	  UNIT=$* NUM_CORES=$(or $(NUM_CORES),2) synth

.PRECIOUS: $(BUILD)/pnr/results/asap7/%/base/1_2_yosys.v

# A unit passes only with a pass line of its own, and a unit without any line failed before its
# build, in the synthesis or the copy of its netlist.
gate-test:
	mkdir -p $(GATE)
	rm -f $(GATE)/results.txt
	$(MAKE) --no-print-directory -k $(addprefix gate-test-,$(GATE_LIST)) || true
	@touch $(GATE)/results.txt; status=0; \
	for unit in $(GATE_LIST); do \
	  grep -q "^$$unit " $(GATE)/results.txt || echo "$$unit - - no netlist, fail" >> $(GATE)/results.txt; \
	  grep -q "^$$unit .* pass$$" $(GATE)/results.txt || status=1; \
	done; \
	echo "gate-test results (unit, build s, run s, result):"; cat $(GATE)/results.txt; exit $$status

# The platform's flop and clock gate models are replaced by dv/gate/asap7_seq_cells.v. The C++
# is built at -O0 without tracing. Gate dedupe is off, as in the top bench's own build, because
# the pass spends most of the verilation walking the test block. A build or run stopped at its
# wall-clock limit fails.
gate-test-%: $(BUILD)/pnr/results/asap7/%/base/1_2_yosys.v
	rm -rf $(GATE)/$*
	mkdir -p $(GATE)/$*
	if [ -f dv/gate/$*.sv ]; then \
	  sed 's/^module $*(/module $*_gate(/' $< > $(GATE)/$*/netlist.v && \
	  sed 's/^module $*$$/module $*_rtl/' $(filter %/$*.sv,$(shell cat $(FILELIST))) > $(GATE)/$*/$*_rtl.sv && \
	  grep -q '^module $*_gate(' $(GATE)/$*/netlist.v && grep -q '^module $*_rtl$$' $(GATE)/$*/$*_rtl.sv; \
	else \
	  cp $< $(GATE)/$*/netlist.v; \
	fi
	start=$$(date +%s); \
	timeout $(GATE_BUILD_LIMIT) verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -Werror-MODDUP +define+CK_GATE_$* --timescale 1ns/1ps --x-assign unique --x-initial unique -j 2 \
	  -fno-dedup -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --top-module ck_top_tb +incdir+dv/common \
	  dv/gate/gate_test.vlt $(GATE_RTL) $(GATE_SOURCES) $(SRAM_MODELS) $(GATE_CELL_MODELS) --Mdir $(GATE)/$*/obj -o sim \
	  > $(GATE)/$*/build.log 2>&1; status=$$?; build=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ]; then \
	  tail -20 $(GATE)/$*/build.log; [ $$status -eq 124 ] && result="build stopped at limit" || result="build failed"; \
	  echo "$* $$build - $$result, fail" >> $(GATE)/results.txt; exit 1; \
	fi; \
	start=$$(date +%s); \
	timeout $(GATE_RUN_LIMIT) $(GATE)/$*/obj/sim +verilator+seed+1 +verilator+rand+reset+2 $(GATE_RUN) \
	  > $(GATE)/$*/run.log 2>&1; status=$$?; run=$$(( $$(date +%s) - start )); \
	tail -5 $(GATE)/$*/run.log; \
	if [ $$status -eq 0 ] && grep -q "TEST PASSED" $(GATE)/$*/run.log; then \
	  echo "$* $$build $$run pass" >> $(GATE)/results.txt; \
	else \
	  echo "$* $$build $$run fail" >> $(GATE)/results.txt; exit 1; \
	fi

gate-reset:
	mkdir -p $(GATE)
	iverilog -g2012 -s ck_gate_reset_tb -o $(GATE)/reset.vvp dv/gate/ck_gate_reset_tb.sv \
	  $(SRAM_MODELS) $(ASAP7_MODELS) $(GATE_NETLIST)
	set -o pipefail; vvp -n $(GATE)/reset.vvp | tee $(GATE)/reset.log
	grep -q "TEST PASSED" $(GATE)/reset.log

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

# A run that does not pass leaves no SAIF, so the power of a broken run is never reported.
$(POWER)/%.saif: $(POWER)/sim/sim
	$(POWER)/sim/sim $(POWER_$*) +dump=$@ > $(POWER)/$*.log 2>&1 \
	  && grep -q "TEST PASSED" $(POWER)/$*.log || (rm -f $@; tail -20 $(POWER)/$*.log; false)

$(POWER)/%.act: $(POWER)/%.saif scripts/saif_activity.py
	python3 scripts/saif_activity.py $< $@ '$(POWER_SCOPE)'

.PRECIOUS: $(POWER)/%.saif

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
# The proofs of dv/formal, one per core, each task named file.task, and the equivalence of
# planted faults M21 (k-induction, with a cover that shows the two copies differ) and M06. A task passes
# only when sby reports PASS, so a failed, undecided or broken proof fails the target. The
# longest tasks come first, so that the last to finish are short.
FORMAL_TASKS := ck_swalloc_bound.prove ck_link.bmc ck_swalloc.cover ck_swalloc.prove ck_eject.cover \
  ck_eject.bmc ck_link.cover ck_vcalloc.bmc ck_swalloc_bound.cover ck_vcalloc.cover ck_ibuf.flits \
  ck_ibuf.slots ck_ibuf.cover ck_escape_ring.prove ck_escape_ring.cover
FORMAL_TARGETS := $(addprefix formal-,$(word 1,$(FORMAL_TASKS)) esc_enter $(wordlist 2,99,$(FORMAL_TASKS)) nak_reset)
FORMAL_JOBS ?= $(or $(JOBS),$(shell nproc))

formal:
	mkdir -p $(BUILD)/formal
	$(MAKE) --no-print-directory -j $(FORMAL_JOBS) -k $(FORMAL_TARGETS)

# The task targets, longest first, for a runner that schedules them itself
formal-targets:
	@echo $(FORMAL_TARGETS)

formal-nak_reset:
	set -o pipefail; sby -f --prefix $(BUILD)/formal/nak_reset dv/link_unit/nak_reset.sby \
	  | grep -E 'summary|DONE'

# Planted fault M06 against the original, on a copy with the fault applied.
formal-esc_enter:
	rm -rf $(BUILD)/formal/M06
	python3 scripts/mutants.py apply M06 $(BUILD)/formal/M06
	set -o pipefail; sby -f --prefix $(BUILD)/formal/esc_enter dv/mutants/esc_enter.sby \
	  | grep -E 'summary|DONE'

# Each task has a folder of its own, because tasks that share a prefix also share one status
# database, which two runs can find locked.
formal-%:
	set -o pipefail; sby -f -d $(BUILD)/formal/$* dv/formal/$(basename $*).sby \
	  $(subst .,,$(suffix $*)) | grep -E 'summary|DONE'

# TORUS
# A 200,000-cycle row runs for about an hour, far past the runner's default limit of 900 s.
torus:
	python3 scripts/run_tests.py --list dv/torus/long.list --timeout 10800 $(if $(TESTS),--tests '$(TESTS)')

# MODEL
# Runs outside CI.
model:
	$(MAKE) -C dv/model

clean:
	rm -rf $(BUILD)
