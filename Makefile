SHELL := /bin/bash
export TMPDIR ?= /tmp

TOP := ck_icn
FILELIST := rtl/ck_icn.f
BUILD := build
TESTS ?=
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(FILELIST)

.PHONY: all lint test elab mutants mutants-draw model synth power torus clean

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

# SYNTHESIS
# The stock flow synthesizes the full-size design for ASAP7, then OpenSTA times it at the slow corner.
FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth
NETLIST := $(BUILD)/synth/results/asap7/$(TOP)/base/1_2_yosys.v

synth:
	$(FLOW) synth
	set -o pipefail; LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  NETLIST=$(NETLIST) SDC_FILE=syn/constraints.sdc PATHS_FILE=$(BUILD)/synth/paths.rpt \
	  sta -no_splash -exit syn/report.tcl | tee $(BUILD)/synth/report.txt

# POWER
# Activity of node 0 comes from the two-node top testbench, with traffic and nearly idle.
POWER := $(BUILD)/power
POWER_SOURCE := two-node top testbench, node 0
POWER_TOP := ck_top_tb
POWER_FILES := -f dv/top/tb.f syn/ck_power_dump.sv
POWER_SCOPE := ck_top_tb/u_node0/u_dut
POWER_load := +test=traffic +conns=12 +messages=200 +max_bytes=8192 +seed=7 +dump_start=3000
POWER_idle := +test=latency +seed=27 +dump_start=2200
POWER_SOURCES := $(wildcard rtl/*/*.sv dv/common/*.sv dv/top/*.sv syn/ck_power_dump.sv)

power: $(POWER)/load.act $(POWER)/idle.act
	$(FLOW) $(CURDIR)/$(NETLIST)
	set -o pipefail; LIB_FILES="$$($(FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  NETLIST=$(NETLIST) SDC_FILE=syn/constraints.sdc SOURCE="$(POWER_SOURCE)" \
	  ACTIVITY="load $(POWER)/load.act idle $(POWER)/idle.act" \
	  sta -no_splash -exit syn/power.tcl | tee $(POWER)/report.txt

$(POWER)/%.act: $(POWER)/sim/sim
	$(POWER)/sim/sim $(POWER_$*) +dump=$(POWER)/$*.saif > $(POWER)/$*.log
	python3 scripts/saif_activity.py $(POWER)/$*.saif $@ '$(POWER_SCOPE)'

$(POWER)/sim/sim: $(POWER_SOURCES)
	mkdir -p $(POWER)
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
	  --x-initial unique --trace-saif --trace-underscore -j 2 \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --top-module $(POWER_TOP) \
	  $(POWER_FILES) --Mdir $(POWER)/sim -o sim > $(POWER)/build.log 2>&1 || (tail -20 $(POWER)/build.log; false)

# TORUS
torus:
	python3 scripts/run_tests.py --list dv/torus/long.list $(if $(TESTS),--tests '$(TESTS)')

# MODEL
# Runs outside CI.
model:
	$(MAKE) -C dv/model

clean:
	rm -rf $(BUILD)
