# Forestay-FRC build and test entry points
BUILD ?= build
BUILDS := default minimal
UNITS := axi_master tcache interp plan swin me
JOBS ?= $(shell nproc)

PARAMS_default :=
PARAMS_minimal := -GCADENCE_EN=0 -GBIDIR_EN=0 -GCMF_EN=0

SHELL := bash
export TMPDIR := /tmp
export JOBS

.PHONY: all ci lint elab test test-unit test-model test-top mutants mutants-draw perf perf-me perf-vec quality synth pnr clean
.PHONY: $(UNITS:%=test-unit-%)

all: ci

# Three streams at once, each using JOBS: lint, elab, the model and the unit tests one after
# another, the top-level tests, and the mutants. Every part keeps its output in
# $(BUILD)/ci/<part>.log and its counts in <part>.count. A failed lint or elab, or a part that
# fails without a count line, adds one failure. The last line sums the counts, and any
# failure fails the run.
CI := $(BUILD)/ci
CI_CHAIN := lint elab test-model $(UNITS:%=test-unit-%)
CI_PARTS := $(CI_CHAIN) test-top mutants

ci:
	@rm -rf $(CI) && mkdir -p $(CI)
	@$(MAKE) --no-print-directory -O -j $(words $(CI_PARTS)) $(CI_PARTS:%=$(CI)/%.count); \
	  for part in $(CI_PARTS); do echo "$$part: $$(cat $(CI)/$$part.count 2>/dev/null || echo missing)"; done; \
	  for part in $(CI_PARTS); do cat $(CI)/$$part.count 2>/dev/null || echo "0 1"; done | \
	  awk '{ p += $$1; f += $$2 } END { printf "%d passed, %d failed\n", p, f; exit f != 0 }'

$(CI)/%.count:
	@MAKEFLAGS= $(MAKE) --no-print-directory $* BUILD=$(BUILD) JOBS=$(JOBS) >$(CI)/$*.log 2>&1; \
	  rc=$$?; cat $(CI)/$*.log; \
	  count=$$(tail -1 $(CI)/$*.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1 \2/p'); \
	  [ -n "$$count" ] || count="0 0"; \
	  [ $$rc = 0 ] || [ "$${count#* }" != 0 ] || count="$${count% *} 1"; \
	  echo "$$count" >$@

# Each part of the chain waits for the one before it, whether it passed or not
ci_chain = $(if $(word 2,$(1)),$(eval $(CI)/$(word 2,$(1)).count: | $(CI)/$(word 1,$(1)).count) \
  $(call ci_chain,$(wordlist 2,$(words $(1)),$(1))))
$(call ci_chain,$(CI_CHAIN))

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

test-unit: $(UNITS:%=test-unit-%)

$(UNITS:%=test-unit-%): test-unit-%:
	@BUILD_DIR=$(BUILD)/unit/$* bash dv/unit/$*/run.sh

# Both builds at once
test-top:
	@TB_DIR=$(BUILD)/tb bash dv/run_tests.sh

# Deliberate one-line faults from dv/mutants/mutants.tsv, each against its named test
mutants:
	@BUILD_DIR=$(BUILD)/mutants bash dv/mutants/run.sh

# Adds rows to the mutant table (never run by CI)
mutants-draw:
	@bash dv/mutants/draw.sh

# One 3840x2160 pair: cycles and read bytes per interpolated frame, zero vectors
perf:
	@TB_DIR=$(BUILD)/tb bash dv/run_tests.sh default perf_4k

# 3840x2160 pairs with estimated vectors: field time and estimation traffic, and the
# interpolated frame time and tile reads (not run by CI)
SEQ_4K := $(BUILD)/tb/seq4k

perf-me perf-vec:
	python3 dv/gen/fst_seqgen.py $(SEQ_4K) --list dv/tests/cases/sequences_4k.list >/dev/null
	@SEQ_DIR=$(abspath $(SEQ_4K)) TB_DIR=$(BUILD)/tb bash dv/run_tests.sh default \
	  $(if $(filter perf-me,$@),perf_me_4k,perf_4k_vec)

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
