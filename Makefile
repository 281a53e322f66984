# Nagoya-BF build and test entry points

SHELL        := /bin/bash
BUILD        ?= build
JOBS         ?= $(shell nproc)
NCH_REDUCED  ?= 16
NBEAM_REDUCED?= 2

RTL_F        := rtl/nbf.f
TX_F         := rtl/nbf_tx.f
FLOW_F       := rtl/nbf_flow.f
TB_F         := dv/tb/tb.f

VERILATOR    ?= verilator
VFLAGS       := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -j $(JOBS) \
                -CFLAGS -O1 --output-split 20000
LINT_FLAGS   := --lint-only -Wall

.PHONY: all ci lint elab test test-unit test-top test-py accuracy delays clean

all: ci

# The proofs, lint with elaboration, and the simulations run side by side. The
# proofs are single threaded and lint and elaboration take about a minute and a
# half, so the simulations keep most of the cores.
ci:
	$(MAKE) -j3 --output-sync=target formal ci-lint ci-sim

.PHONY: ci-lint ci-sim
ci-lint:
	$(MAKE) -j1 lint elab

ci-sim:
	$(MAKE) -j1 test coverage mutants

# Every testbench build shares one object cache, so the mutant copies and
# their baselines reuse what the tests compiled
ifneq ($(shell command -v ccache),)
export OBJCACHE       := ccache
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_MAXSIZE ?= 8G
export MUTANT_CCACHE  ?= $(CCACHE_DIR)
endif
export NBF_VFLAGS ?= --output-groups 0

# Lint: Verilator -Wall and slang on the product and the reduced build of
# every block
lint:
	$(VERILATOR) $(LINT_FLAGS) rtl/nbf_lint.vlt -f $(RTL_F) --top-module nbf_top
	$(VERILATOR) $(LINT_FLAGS) rtl/nbf_lint.vlt -f $(RTL_F) --top-module nbf_top \
	  -GNCH=$(NCH_REDUCED) -GNBEAM=$(NBEAM_REDUCED)
	slang -q -f $(RTL_F) --top nbf_top
	slang -q -f $(RTL_F) --top nbf_top -G NCH=$(NCH_REDUCED) -G NBEAM=$(NBEAM_REDUCED)
	$(VERILATOR) $(LINT_FLAGS) rtl/nbf_lint.vlt -f $(TX_F) --top-module nbf_tx_top
	$(VERILATOR) $(LINT_FLAGS) rtl/nbf_lint.vlt -f $(TX_F) --top-module nbf_tx_top \
	  -GNCH=$(NCH_REDUCED)
	slang -q -f $(TX_F) --top nbf_tx_top
	slang -q -f $(TX_F) --top nbf_tx_top -G NCH=$(NCH_REDUCED)
	$(VERILATOR) $(LINT_FLAGS) rtl/nbf_lint.vlt -f $(FLOW_F) --top-module nbf_flow_top
	$(VERILATOR) $(LINT_FLAGS) rtl/nbf_lint.vlt -f $(FLOW_F) --top-module nbf_flow_top \
	  -GNBEAM=$(NBEAM_REDUCED)
	slang -q -f $(FLOW_F) --top nbf_flow_top
	slang -q -f $(FLOW_F) --top nbf_flow_top -G NBEAM=$(NBEAM_REDUCED)

# Elaboration: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	yosys -q -l $(BUILD)/elab/yosys_tx.log -s syn/elab_tx.ys
	yosys -q -l $(BUILD)/elab/yosys_flow.log -s syn/elab_flow.ys

# Self-checking tests
test: test-py test-unit test-top faults test-tx tx-faults test-pair test-flow flow-faults \
  test-flow-pair

test-py:
	python3 dv/tests/check_header.py
	python3 dv/tests/check_tx_header.py
	python3 dv/tests/check_flow_header.py
	python3 dv/py/gen_flow_tables.py --check
	python3 dv/py/test_companion.py

test-unit:
	dv/run_unit.sh $(BUILD)/unit

test-top:
	dv/run_top.sh $(BUILD)/top dv/tests/top_tests.txt

# Transmit beamformer against its reference model, both sizes, at most three runs at once
.PHONY: test-tx tx-faults
test-tx:
	JOBS=$(or $(TX_JOBS),3) dv/run_tx.sh $(BUILD)/tx dv/tests/tx_tests.txt

# Random campaign with corrupted descriptor words, error responses, inhibits and early syncs
tx-faults:
	JOBS=$(or $(TX_JOBS),3) dv/run_tx_faults.sh $(BUILD)/tx dv/tests/tx_fault_campaign.txt

# I/Q and color-flow processor against its reference model, both sizes, at most three runs at once
.PHONY: test-flow flow-faults
test-flow:
	JOBS=$(or $(FLOW_JOBS),3) dv/run_flow.sh $(BUILD)/flowtb dv/tests/flow_tests.txt

# Random campaign with invalid, short and long lines, line gaps and output stalls
flow-faults:
	JOBS=$(or $(FLOW_JOBS),3) dv/run_flow.sh $(BUILD)/flowtb dv/tests/flow_fault_campaign.txt

# Transmit block driving the receive block's trigger
.PHONY: test-pair
test-pair:
	JOBS=$(or $(PAIR_JOBS),2) dv/run_pair.sh $(BUILD)/pair dv/tests/pair_tests.txt

# Receive block streaming into the I/Q and color-flow processor
.PHONY: test-flow-pair
test-flow-pair:
	dv/run_flow_pair.sh $(BUILD)/flowpair dv/tests/flow_pair_tests.txt

# Fifty seeds of the soak test and the long transmit runs, outside CI
.PHONY: soak
soak:
	dv/run_top.sh $(BUILD)/top dv/tests/soak_seeds.txt; rx=$$?; \
	JOBS=1 TEST_TIMEOUT=$(or $(TX_SOAK_TIMEOUT),3600) dv/run_tx.sh $(BUILD)/tx \
	  dv/tests/tx_soak_tests.txt && exit $$rx

# Targets measured at the top level
accuracy:
	dv/run_accuracy.sh $(BUILD)/accuracy

delays:
	python3 dv/py/accuracy.py delays --build $(BUILD)/delays

# I/Q and flow estimates of the I/Q and color-flow processor against double precision
.PHONY: flow-accuracy
flow-accuracy:
	dv/run_flow_accuracy.sh $(BUILD)/flow_accuracy

# SymbiYosys proofs at small sizes, one .sby file each
.PHONY: formal
formal:
	dv/formal/run.sh $(BUILD)/formal

# Random campaign with corrupted table words, saturating bursts and early triggers
.PHONY: faults
faults:
	JOBS=$(JOBS) dv/run_faults.sh $(BUILD)/top dv/tests/fault_campaign.txt

# Line, branch and cover-point coverage over the receive and transmit test lists
.PHONY: coverage
coverage:
	JOBS=$(JOBS) dv/run_coverage.sh $(BUILD)/coverage

# Planted test bugs, every row of the receive, transmit and flow tables in dv/mutants
.PHONY: mutants
mutants:
	JOBS=$(JOBS) MUTANT_BUILD=$(BUILD)/mutants dv/mutants/run.sh; rx=$$?; \
	JOBS=$(JOBS) MUTANT_BUILD=$(BUILD)/mutants MUTANT_BLOCK=tx dv/mutants/run.sh; tx=$$?; \
	JOBS=$(JOBS) MUTANT_BUILD=$(BUILD)/mutants MUTANT_BLOCK=flow dv/mutants/run.sh && \
	  [ $$rx -eq 0 ] && [ $$tx -eq 0 ]

clean:
	rm -rf $(BUILD)

# Synthesis and static timing in the OpenROAD flow for SG13G2
NBF_NCH   ?= 64
NBF_NBEAM ?= 4

# Every block at its full size, one after the other. A block whose setup
# fails at the slow corner fails the target, and the others still run.
.PHONY: synth synth-rx synth-tx
synth:
	@status=0; for block in synth-rx synth-tx synth-flow; do \
	  $(MAKE) --no-print-directory $$block || status=1; \
	done; exit $$status

# The receive beamformer, whole, at NBF_NCH channels and NBF_NBEAM beams
synth-rx:
	NBF_NCH=$(NBF_NCH) NBF_NBEAM=$(NBF_NBEAM) NBF_SYN_WORK=$(abspath $(BUILD))/syn \
	  syn/synth.sh

# The transmit beamformer, whole, at NBF_NCH elements
synth-tx:
	NBF_BLOCK=tx NBF_NCH=$(NBF_NCH) NBF_SYN_WORK=$(abspath $(BUILD))/syn \
	  syn/synth.sh

# The I/Q and color-flow processor, whole, at NBF_NBEAM beams
.PHONY: synth-flow
synth-flow:
	NBF_BLOCK=flow NBF_NBEAM=$(NBF_NBEAM) NBF_SYN_WORK=$(abspath $(BUILD))/syn \
	  syn/synth.sh

# Layout unit by unit, outside CI
# PNR_JOBS units run at once with an equal share of the cores each. Every unit
# writes its flow output to build/pnr/<unit>.log, and the summary of all units
# at the end gives the verdict, so a unit whose flow stopped shows as failed.
UNIT      ?=
PNR_UNITS := $(shell sed -n 's/^nbf_unit_\([a-z_]*\) .*/\1/p' syn/config.mk)
PNR_JOBS  ?= 2
PNR_CORES ?= $(shell n=$$(( $(JOBS) / $(PNR_JOBS) )); echo $$(( n > 0 ? n : 1 )))

.PHONY: pnr pnr-report
pnr:
	@mkdir -p $(BUILD)/pnr
	@printf '%s\n' $(or $(UNIT),$(PNR_UNITS)) | \
	  xargs -P $(PNR_JOBS) -I UNIT_NAME bash -c \
	    'echo "layout UNIT_NAME: started $$(date +%T)"; \
	     NBF_PNR_CORES=$(PNR_CORES) NBF_PNR_WORK=$(abspath $(BUILD))/pnr \
	       syn/pnr.sh UNIT_NAME >$(abspath $(BUILD))/pnr/UNIT_NAME.log 2>&1; \
	     echo "layout UNIT_NAME: exit $$? $$(date +%T)"'
	python3 syn/pnr_report.py $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS))

pnr-report:
	python3 syn/pnr_report.py $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS))

# Gate-level check of the reduced netlists from make synth-rx and
# make synth-tx NBF_NCH=16, outside CI
.PHONY: gls
gls:
	NBF_SYN_WORK=$(abspath $(BUILD))/syn NBF_GLS_WORK=$(abspath $(BUILD))/gls JOBS=$(JOBS) syn/gls.sh
