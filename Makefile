# Forestay-FRC build and test entry points
BUILD ?= build
BUILDS := default minimal
JOBS ?= $(shell nproc)

PARAMS_default :=
PARAMS_minimal := -GCADENCE_EN=0 -GBIDIR_EN=0 -GCMF_EN=0

export TMPDIR := /tmp

.PHONY: all ci lint elab test test-unit test-model test-top mutants mutants-draw perf quality synth pnr clean

all: ci

ci: lint elab test mutants

# Verilator -Wall and slang on both builds
lint:
	$(foreach b,$(BUILDS),verilator --lint-only -Wall --top-module fst_frc_top syn/lint_waivers.vlt -f rtl/fst_$(b).f $(PARAMS_$(b)) && ) true
	$(foreach b,$(BUILDS),slang -q --top fst_frc_top -f rtl/fst_$(b).f $(PARAMS_$(b)) && ) true
	@echo "lint: both builds clean"

# Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(foreach b,$(BUILDS),FILELIST=rtl/fst_$(b).f PARAMS="$(PARAMS_$(b))" LOG=$(BUILD)/elab/$(b).log yosys -q -c syn/elab.tcl && ) true
	@echo "elab: both builds clean"

test: test-model test-unit test-top

test-model:
	@bash dv/model/run.sh $(BUILD)/model

test-unit:
	@bash dv/unit/axi_master/run.sh
	@bash dv/unit/tcache/run.sh
	@bash dv/unit/interp/run.sh
	@bash dv/unit/plan/run.sh

test-top:
	@bash dv/run_tests.sh default
	@bash dv/run_tests.sh minimal

# Deliberate one-line faults from dv/mutants/mutants.tsv, each against its named test
mutants:
	@bash dv/mutants/run.sh

# Adds rows to the mutant table (never run by CI)
mutants-draw:
	@bash dv/mutants/draw.sh

# One 3840x2160 pair: cycles and read bytes per interpolated frame
perf:
	@bash dv/run_tests.sh default perf_4k

# Luma PSNR of the model on the generated sequences, against minterpolate (not run by CI)
quality:
	bash dv/quality.sh $(BUILD)/quality

# ASAP7 synthesis of the full-size default build and its slow-corner timing
synth:
	bash syn/synth.sh $(BUILD)/synth

# Layout of a reduced-size minimal build, slow and fast corners (about an hour, not run by CI)
pnr:
	bash syn/pnr.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
