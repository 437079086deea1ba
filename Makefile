# Matera-VPU build and test entry points
BUILD ?= build
TOP_F := rtl/mvu_top.f
export TMPDIR ?= /tmp

.PHONY: all check lint test elab model fpvec clean

all: check

# The test command that CI runs
check: lint elab test

lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module mvu_top
	slang --quiet -f $(TOP_F) --top mvu_top

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

test:
	mkdir -p $(BUILD)
	python3 dv/ref/gen_fp_vectors.py --out $(BUILD)/fpvec/ci --count 2000 --seed 1
	BUILD=$(BUILD) bash dv/run_tests.sh dv/tests.list

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model all counterexamples

clean:
	rm -rf $(BUILD)
