# Cluj-DFR build, lint, test and elaboration targets
SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
ALL_TESTS := $(notdir $(patsubst %/,%,$(dir $(shell find dv -name test.f | sort))))
# Product-size builds take 10 to 40 minutes of compile each, so they run outside CI
PRODUCT_TESTS := $(shell grep -Ev '^\s*(\#|$$)' dv/product_tests.txt 2>/dev/null)
TESTS ?= $(filter-out $(PRODUCT_TESTS),$(ALL_TESTS))

# Shipped builds as file-list:top pairs
LINT_BUILDS := $(shell cat rtl/builds.txt 2>/dev/null)

VERILATOR_LINT := verilator --lint-only -Wall --timing
SLANG := slang --error-limit=50

.PHONY: all lint test test-product elab synth model mutants clean

all: lint test elab

lint:
	@set -e; for build in $(LINT_BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  echo "lint $$top ($$list)"; \
	  $(VERILATOR_LINT) -f $$list --top-module $$top; \
	  $(SLANG) -f $$list --top $$top -q; \
	done

test:
	@scripts/run_tests.sh $(BUILD)/tests $(JOBS) $(SEED) $(TESTS)

test-product:
	@scripts/run_tests.sh $(BUILD)/tests 2 $(SEED) $(PRODUCT_TESTS)

elab:
	@scripts/elab.sh $(BUILD)/elab

synth:
	@syn/synth.sh $(BUILD)/synth

model:
	@scripts/model.sh $(BUILD)/model

mutants:
	@scripts/mutants.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
