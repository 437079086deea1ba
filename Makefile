# Matera-VPU build and test entry points
BUILD ?= build
TOP_F := rtl/mvu_top.f
export TMPDIR ?= /tmp

.PHONY: all check lint test elab mutants test-mutants model fpvec formal clean

all: check

# The test command that CI runs. Elaboration is one long Yosys process, so
# it runs beside the tests and mutants instead of ahead of them.
check: lint
	$(MAKE) --no-print-directory -j2 --output-sync=target elab test-mutants formal

test-mutants: test
	$(MAKE) --no-print-directory mutants

lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module mvu_top
	slang --quiet -f $(TOP_F) --top mvu_top

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

test:
	mkdir -p $(BUILD)
	python3 dv/ref/gen_fp_vectors.py --out $(BUILD)/fpvec/ci --count 2000 --seed 1
	python3 dv/unit/fma/gen_fma_vectors.py --op all --width all --rm all --count 2000 --seed 1 \
		> $(BUILD)/fpvec/fma_sample.txt
	python3 dv/unit/perm_fadd/gen_perm_fadd_vectors.py --op all --width all --rm all --count 2000 --seed 1 \
		> $(BUILD)/fpvec/perm_fadd_sample.txt
	python3 dv/unit/fdiv/gen_fdiv_vectors.py --list dv/unit/fdiv/fpvec.list --count 100 --seed 1 \
		> $(BUILD)/fpvec/fdiv_sample.txt
	bash dv/spike/run_spike.sh $(BUILD)/spike
	BUILD=$(BUILD) bash dv/run_tests.sh dv/tests.list

mutants:
	BUILD=$(BUILD) bash dv/mutants/run.sh

# FP acceptance run, outside CI: FPVEC_COUNT operand sets (default one million)
# for every operation, format and rounding mode of the FP unit testbenches
fpvec:
	BUILD=$(BUILD) bash dv/fpvec.sh

# SymbiYosys proofs and their cover tasks, two at a time
formal:
	BUILD=$(BUILD) bash dv/formal/run.sh

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model all counterexamples

clean:
	rm -rf $(BUILD)

# Synthesis and layout on ASAP7 (OpenROAD-flow-scripts)

SYN_BUILD := $(abspath $(BUILD))/syn
SYN_CORES ?= 2
PNR_UNITS ?= mvu_issue mvu_seq mvu_vrf mvu_ialu mvu_lsu_addr mvu_lsu_data

# Units past 40,000 cells are laid out at a reduced size
PNR_SIZE_mvu_lsu_data := ROB_DEPTH 16

ORFS = nice make --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD) \
	NUM_CORES=$(SYN_CORES) TMPDIR=/tmp DESIGN_NAME=$(1) \
	SOURCE_ROOT=$(SYN_BUILD)/src/$(1)

# Each run takes its own copy of rtl/, because the RTL keeps changing under it
syn-copy-%:
	rm -rf $(SYN_BUILD)/src/$*
	mkdir -p $(SYN_BUILD)/src/$*
	cp -rp rtl $(SYN_BUILD)/src/$*/

synth: syn-copy-mvu_top
	$(call ORFS,mvu_top) synth
	$(call ORFS,mvu_top) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
		RUN_LOG_NAME_STEM=report REPORT_FILE=$(SYN_BUILD)/synth_report.txt

pnr: $(addprefix pnr-,$(PNR_UNITS))

# One unit alone at full size, synthesized and timed (make synth-mvu_fma).
# Its submodules are kept, so the report can name what dominates it.
synth-%: syn-copy-%
	$(call ORFS,$*) SYNTH_HIERARCHICAL=1 synth
	$(call ORFS,$*) SYNTH_HIERARCHICAL=1 run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
		RUN_LOG_NAME_STEM=report REPORT_FILE=$(SYN_BUILD)/synth_$*.txt

# A unit still past 40,000 cells after synthesis stops here, because its
# layout would take hours and most of the machine's memory
pnr-%: syn-copy-%
	$(call ORFS,$*) DESIGN_SIZE="$(PNR_SIZE_$*)" synth
	cells=$$(awk '/ cells$$/ { print $$1; exit }' $(SYN_BUILD)/reports/asap7/$*/base/synth_stat.txt); \
	test $$cells -le 40000 || { echo "$*: $$cells cells, past 40,000 at this size"; exit 1; }
	$(call ORFS,$*) DESIGN_SIZE="$(PNR_SIZE_$*)" finish
	$(call ORFS,$*) DESIGN_SIZE="$(PNR_SIZE_$*)" run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
		RUN_LOG_NAME_STEM=report REPORT_FILE=$(SYN_BUILD)/pnr_$*.txt

.PHONY: synth pnr
.NOTPARALLEL: pnr
