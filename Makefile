# Odemira-RC build targets

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
BUILDS := small large

.PHONY: all lint lint-verilator lint-slang elab test model clean

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$b build"; \
	  verilator --lint-only -Wall --top-module odr_top rtl/lint.vlt -F rtl/odr_$$b.f || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint: slang, $$b build"; \
	  slang --quiet -Wextra -Werror --top odr_top -F rtl/odr_$$b.f || exit 1; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys, $$b build"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$b.log \
	    -p "read_slang --top odr_top -F rtl/odr_$$b.f; script syn/elab.ys" || exit 1; \
	  echo "elab: $$b build clean"; \
	done

test:
	ODR_BUILD_DIR=$(abspath $(BUILD))/sim $(PYTHON) -m pytest -v -rxXs

model:
	bash model/run_models.sh $(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
