SHELL := /bin/bash
BUILD ?= build
override BUILD := $(abspath $(BUILD))
export BUILD

include tools/tools.mk

INC := -Irtl/include
RTL := -f rtl/macros.f -f rtl/aeg.f
SIM ?= team
ifeq ($(SIM),verilator)
SIM_SCRIPT := dv/sim_verilator.sh
else
SIM_SCRIPT := $(SIM_TEAM)
endif
TESTS ?= dv/tests/tests.txt

.PHONY: all ci lint test elab coverage formal formal_faults mutants mutant_proofs planted model latency throughput snoop_ratio mode_stop clean synth pnr gates xreset equiv

all: ci

ci: lint test elab coverage formal mutants planted

# lint of the shipped design and of its bound checkers, elaboration of every bench, and the
# register header against the map
lint:
	verilator --lint-only -Wall $(INC) $(RTL) --top-module aeg_top
	slang -Werror $(INC) $(RTL) --top aeg_top -q
	slang -Werror $(INC) $(RTL) -f rtl/sva.f --top aeg_top -q
	awk '$$1 !~ /^#/ && NF { top = $$2; files = ""; for (i = 4; i <= NF; i++) files = files " -f " $$i; \
	  print top, files }' dv/benches.txt | while read -r top files; do \
	  slang $(INC) $$files --top $$top -q || exit 1; done
	python3 sw/check_regs.py doc/interface.rst sw/aeg_regs.h

# self-checking unit and top-level tests, fixed seeds
# the benches are built before the runs, so no test's time limit covers a build
# the limit per test is 20 minutes, because the four-bridge target runs take
# over 10 minutes on a loaded machine
test:
ifeq ($(SIM),verilator)
	for bench in $$(awk '$$1 !~ /^#/ && NF { print $$1 }' $(TESTS) | sort -u); do \
	  $(SIM_SCRIPT) $$bench --build 0 || exit 1; done
endif
	TEST_TIMEOUT=$${TEST_TIMEOUT:-1200} dv/run_tests.sh $(SIM_SCRIPT) $(TESTS) $(FILTER)

# one test at a time: make run BENCH=top T=random_2s S=1
run:
	$(SIM_SCRIPT) $(BENCH) $(T) $(S)

# line and branch coverage of the design and the cover points, every test under verilator
coverage:
	dv/coverage.sh $(TESTS)

# one-line rtl faults, each run against the test that must catch it
mutants:
	dv/mutants/run.sh $(SIM_SCRIPT)

# equivalence proofs of the planted faults that no test can catch, outside ci
mutant_proofs:
	dv/mutants/equiv.sh

# deliberate test bugs, each on a copy, each caught by its test
planted:
	TABLE=$(CURDIR)/dv/planted/planted.tsv dv/mutants/run.sh $(SIM_SCRIPT)

# synthesis lint
elab:
	$(ELAB_CMD)

# local private miss latency, idle bridge
latency:
	dv/run_tests.sh $(SIM_SCRIPT) $(TESTS) top/latency

# filter lookups per clock, one bridge facing three socket models
throughput:
	dv/run_tests.sh $(SIM_SCRIPT) $(TESTS) perf/throughput

# filtered snoops as a share of broadcast snoops, packet workload on four bridges
snoop_ratio:
	TEST_TIMEOUT=$${TEST_TIMEOUT:-1800} dv/run_tests.sh $(SIM_SCRIPT) $(TESTS) perf/snoop_ratio

# longest llc_req stop at each mode change, packet workload
mode_stop:
	dv/run_tests.sh $(SIM_SCRIPT) $(TESTS) perf/mode_stop

# formal proofs of the link queues, credits, blocked-line order, tracker pool and arbiter
formal:
	dv/formal/run.sh $(FILTER)

# each proof run on a copy of its module with a one-line fault, which it must catch
formal_faults:
	dv/formal/faults.sh $(FILTER)

# protocol models, outside ci
model:
	dv/model/run.sh

clean:
	rm -rf $(BUILD)

# full-size synthesis and timing, outside ci
synth:
	$(SYNTH_CMD)

# place and route of single units at both corners, outside ci: make pnr UNITS="aeg_cfg aeg_snp"
pnr:
	UNITS="$(UNITS)" $(PNR_CMD)

# sign-off checks of the synthesized netlist (seed 0 of make synth), outside ci
NETLIST ?= $(BUILD)/synth/seed_0/aeg_top.v

# top-level random test on the netlist, from unknown values
gates:
	$(GATES_CMD) $(NETLIST)

# every control output known once reset is released, from unknown values
xreset:
	$(XRESET_CMD) $(NETLIST)

# one unit of the netlist against its rtl: make equiv UNIT=aeg_cfg
# STAGES=1 synthesizes the unit alone first, for stages that guide the proof
# ROUTED=1 takes the unit's routed netlist of make pnr and works in its layout folder
ifeq ($(ROUTED),1)
LAYOUT_DIR := $(BUILD)/pnr/$(UNIT)
equiv: NETLIST := $(LAYOUT_DIR)/results/asap7/$(UNIT)/base/6_final.v
equiv: export BUILD := $(LAYOUT_DIR)
endif
equiv:
	@[ -n "$(UNIT)" ] || { echo "equiv: give UNIT, such as UNIT=aeg_cfg"; exit 1; }
ifeq ($(STAGES),1)
	$(EQUIV_STAGES_CMD) $(UNIT)
	$(EQUIV_CMD) $(NETLIST) $(UNIT) $(BUILD)/synth_unit/$(UNIT)/stages
else
	$(EQUIV_CMD) $(NETLIST) $(UNIT)
endif
