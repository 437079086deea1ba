# Matera-VPU build and test entry points
BUILD ?= build
TOP_F := rtl/mvu_top.f
export TMPDIR ?= /tmp

.PHONY: all check lint test elab mutants coverage model fpvec long formal clean

all: check

# Run one target in a sub-make and print its wall time and the CPU time of
# all its processes, also when it fails
timed-%:
	@start=$$(date +%s); $(MAKE) --no-print-directory $*; status=$$?; \
	cpu=$$(awk '{ print $$16 + $$17 }' /proc/$$$$/stat); \
	echo "make $*: $$(( $$(date +%s) - start )) s wall time, $$(( cpu / $$(getconf CLK_TCK) )) s CPU, exit $$status"; \
	exit $$status

# The test command that CI runs. The checks share one jobserver of as many
# job slots as cores, so on few cores they do not crowd each other into the
# runners' time limits. The coverage run and the mutants go first because
# they are the longest. Each check prints its wall and CPU time and exit
# status, and -k runs them all when one fails. The test inputs are made
# once, before the coverage run and the mutants.
#
# The mutants keep to one slot until the coverage run has built its
# benches. Otherwise they take most slots from the start, and the top-level
# bench, whose build and runs are the longest chain, compiles on what is left.
CHECK_JOBS ?= $(shell nproc)
COVERAGE_BUILT := $(abspath $(BUILD))/coverage/tests/builds.done

check:
	@rm -f $(COVERAGE_BUILT)
	@MUTANTS_AFTER=$(COVERAGE_BUILT) $(MAKE) --no-print-directory -k -j$(CHECK_JOBS) --output-sync=target \
		timed-coverage timed-mutants timed-elab timed-formal timed-lint

# FP vector samples and the Spike programs' images and replay files. Each is
# made by a target of its own, so they are made side by side.
INPUTS := $(BUILD)/inputs.done
INPUT_SOURCES := $(wildcard dv/ref/*.py dv/unit/*/gen_*.py dv/unit/fdiv/fpvec.list dv/spike/* dv/tests/cases/*)
SAMPLES := $(addprefix $(BUILD)/fpvec/,fma_sample.txt perm_fadd_sample.txt fdiv_sample.txt)
SAMPLE_fma := dv/unit/fma/gen_fma_vectors.py --op all --width all --rm all --count 2000 --seed 1
SAMPLE_perm_fadd := dv/unit/perm_fadd/gen_perm_fadd_vectors.py --op all --width all --rm all --count 2000 --seed 1
SAMPLE_fdiv := dv/unit/fdiv/gen_fdiv_vectors.py --list dv/unit/fdiv/fpvec.list --count 100 --seed 1

timed-coverage timed-mutants: $(INPUTS)
$(INPUTS): $(BUILD)/fpvec/ci.done $(SAMPLES) $(BUILD)/spike.done
	touch $@

$(BUILD)/fpvec/ci.done: $(INPUT_SOURCES)
	mkdir -p $(BUILD)/fpvec
	python3 dv/ref/gen_fp_vectors.py --out $(BUILD)/fpvec/ci --count 2000 --seed 1
	touch $@

# A sample is written under another name first, so one cut short is not
# taken as made
$(SAMPLES): $(BUILD)/fpvec/%_sample.txt: $(INPUT_SOURCES)
	mkdir -p $(BUILD)/fpvec
	python3 $(SAMPLE_$*) > $@.part
	mv $@.part $@

$(BUILD)/spike.done: $(INPUT_SOURCES)
	mkdir -p $(BUILD)
	bash dv/spike/run_spike.sh $(BUILD)/spike
	touch $@

lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module mvu_top
	slang --quiet -f $(TOP_F) --top mvu_top
	python3 dv/doc_check.py

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

test: $(INPUTS)
	mkdir -p $(BUILD)
	BUILD=$(BUILD) bash dv/run_tests.sh dv/tests.list

mutants: $(INPUTS)
	BUILD=$(BUILD) bash dv/mutants/run.sh

# Line and branch coverage of the RTL and the cover points, over the tests of
# COV_LIST (dv/tests.list by default). Its runs give the same verdicts as
# make test, from benches built with coverage.
# The flag of its finished builds is also set when the run stops early,
# because the mutants of make check wait for it.
coverage: $(INPUTS)
	BUILD=$(BUILD) python3 dv/coverage.py $(or $(COV_LIST),dv/tests.list); \
	status=$$?; mkdir -p $(dir $(COVERAGE_BUILT)); touch $(COVERAGE_BUILT); exit $$status

.PHONY: coverage

# FP acceptance run, outside CI: FPVEC_COUNT operand sets (default one million)
# for every operation, format and rounding mode of the FP unit testbenches
fpvec:
	BUILD=$(BUILD) bash dv/fpvec.sh

# SymbiYosys proofs and their cover tasks, two at a time, or in the job slots
# of make check
formal:
	BUILD=$(BUILD) bash dv/formal/run.sh

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model all counterexamples

# Long random runs, outside CI: each random top-level test once for
# LONG_CYCLES cycles, with its cycles, instructions and verdict. The bench
# of make test is reused when its sources have not changed.
LONG_CYCLES ?= 200000
LONG_SEED ?= 100
LONG_TESTS ?= random random_fault random_units random_units_fault random_illegal random_perm random_mem

long:
	mkdir -p $(BUILD)
	printf 'top/top %s $(LONG_SEED) +cycles=$(LONG_CYCLES)\n' $(LONG_TESTS) > $(BUILD)/long.list
	BUILD=$(BUILD) TIMEOUT=7200 KNOWN=/dev/null bash dv/run_tests.sh $(BUILD)/long.list; \
	status=$$?; \
	for test in $(LONG_TESTS); do \
	  awk -v test=$$test '/^responses/ { insns = $$2; cycles = $$NF } \
	    /^TEST PASSED/ { verdict = "PASSED" } /^TEST FAILED/ { verdict = "FAILED" } \
	    END { printf "%-20s %9s cycles %8s instructions  %s\n", test, cycles, insns, verdict ? verdict : "NO VERDICT" }' \
	    $(BUILD)/tests/top.$$test.$(LONG_SEED).log; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)

# Synthesis and layout on ASAP7 (OpenROAD-flow-scripts)

SYN_BUILD := $(abspath $(BUILD))/syn
SYN_CORES ?= $(shell nproc)

# mvu_issue, mvu_seq and mvu_lsu_addr are laid out whole, mvu_lsu_data with a
# 16-entry reorder buffer, and the other units by the modules they are built
# from: one lane, the engines of mvu_perm, the divider of mvu_imul, and one
# operand collector of mvu_vrf, with the parameters of the FMA's row, its
# largest
PNR_UNITS ?= mvu_perm_mask mvu_ialu_lane mvu_imul_lane mvu_perm_move mvu_perm_red \
	mvu_vrf_lane mvu_fdiv_lane mvu_issue mvu_lsu_addr mvu_fma_lane mvu_lsu_data mvu_seq \
	mvu_imul_div mvu_vrf_collect
PNR_SIZE_mvu_lsu_data := ROB_DEPTH 16
PNR_SIZE_mvu_vrf_collect := READS 7 MAX_RATIO 5 DEPTH 162 COPY 2 MASK 1

comma := ,
space := $(subst ,, )

ORFS = nice make --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD) \
	NUM_CORES=$(SYN_CORES) TMPDIR=/tmp DESIGN_NAME=$(1) \
	SOURCE_ROOT=$(SYN_BUILD)/src/$(1)

# Each run takes its own copy of rtl/, because the RTL keeps changing under it
syn-copy-%:
	rm -rf $(SYN_BUILD)/src/$*
	mkdir -p $(SYN_BUILD)/src/$*
	cp -rp rtl $(SYN_BUILD)/src/$*/

# Netlist tests of the make synth netlist of mvu_top, outside CI: one
# top-level test in Verilator, and reset from unknown state in Icarus.
# NETLIST_UNIT=<unit> takes the make synth-<unit> netlist of one unit.
netlist-test:
	BUILD=$(BUILD) bash syn/netlist.sh test

netlist-reset:
	BUILD=$(BUILD) bash syn/netlist.sh reset

synth: syn-copy-mvu_top
	$(call ORFS,mvu_top) synth
	$(call ORFS,mvu_top) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
		RUN_LOG_NAME_STEM=report REPORT_FILE=$(SYN_BUILD)/synth_report.txt

# Every unit is run, even after one fails, and the table decides
pnr:
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-table || failed="$$failed (table)"; \
	test -z "$$failed" || { echo "make pnr failed:$$failed"; exit 1; }

# One unit alone at full size, synthesized and timed (make synth-mvu_fma).
# Its submodules are kept, so the report can name what dominates it.
synth-%: syn-copy-%
	$(call ORFS,$*) SYNTH_HIERARCHICAL=1 synth
	$(call ORFS,$*) SYNTH_HIERARCHICAL=1 run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
		RUN_LOG_NAME_STEM=report REPORT_FILE=$(SYN_BUILD)/synth_$*.txt

pnr-%: syn-copy-%
	rm -rf $(foreach dir,logs objects reports results,$(SYN_BUILD)/$(dir)/asap7/$*) \
		$(SYN_BUILD)/pnr_$*.txt
	$(call ORFS,$*) DESIGN_SIZE="$(PNR_SIZE_$*)" synth
	$(call ORFS,$*) DESIGN_SIZE="$(PNR_SIZE_$*)" finish
	$(call ORFS,$*) DESIGN_SIZE="$(PNR_SIZE_$*)" run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
		RUN_LOG_NAME_STEM=report REPORT_FILE=$(SYN_BUILD)/pnr_$*.txt

# Cells, area, slack per corner, DRC count and routing of every unit laid out
pnr-table:
	python3 syn/pnr_table.py $(SYN_BUILD) $(foreach unit,$(PNR_UNITS),$(unit)$(if \
		$(PNR_SIZE_$(unit)),:$(subst $(space),$(comma),$(strip $(PNR_SIZE_$(unit))))))

.PHONY: synth pnr netlist-test netlist-reset pnr-table
