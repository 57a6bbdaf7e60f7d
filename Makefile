# Odemira-RC build targets

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILDS := small large

# Keep the compiler cache of the simulation builds in the build folder, so that an empty HOME works
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all lint lint-verilator lint-slang elab test coverage model formal synth pnr through blocksta gate mutants clean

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
	    -p "read_slang --keep-hierarchy --top odr_top -F rtl/odr_$$b.f; script syn/elab.ys" || exit 1; \
	  echo "elab: $$b build clean"; \
	done

# Every run also writes its line, branch and cover counts, which make coverage merges. The results and counts of
# earlier runs are removed first, so that a renamed test leaves nothing behind. Pytest exits with 5 when it ran no
# test, which fails here like any other non-zero status.
test:
	@find $(BUILD)/sim \( -name coverage.dat -o -name coverage.json -o -name '*.result.xml' -o -name results.xml \) \
	  -delete 2>/dev/null; \
	ODR_BUILD_DIR=$(abspath $(BUILD))/sim $(PYTHON) -m pytest -v -rxXs -n $(JOBS); status=$$?; \
	if [ $$status -eq 5 ]; then echo "test: pytest ran no tests"; fi; \
	exit $$status

coverage:
	$(PYTHON) dv/coverage_report.py $(abspath $(BUILD))/sim $(abspath $(BUILD))/coverage

SYNTH_BUILDS ?= small
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk
SYN = $(abspath $(BUILD))/syn

# Flow designs of each build, named as in syn/config.mk. The large build is its port on its
# own, then the top with every port a black box of the port's timing model.
synth_designs_small := small
synth_designs_large := large_port large
synth_netlist = $(SYN)/$(1)/results/asap7/odr_$(1)/base/1_2_yosys.v
synth_figures = $(SYN)/$(1).timing.log $(call synth_netlist,$(1)) $(SYN)/$(1)/reports/asap7/odr_$(1)/base/synth_stat.txt

# Stop the large top at its netlist, because the flow's database step needs a LEF view of the port
synth_target_large = $(call synth_netlist,large)
synth_blocks_large = $(call synth_figures,large_port)

synth: $(addprefix synth-,$(foreach build,$(SYNTH_BUILDS),$(or $(synth_designs_$(build)),$(build))))

synth-large: synth-large_port

synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN)/$*
	@echo "synth: $* build"
	@$(FLOW_MAKE) ODR_BUILD=$* WORK_HOME=$(SYN)/$* $(or $(synth_target_$*),synth) > $(SYN)/$*.synth.log 2>&1 \
	  || { tail -20 $(SYN)/$*.synth.log; exit 1; }
	@echo "synth: timing the $* build at the slow corner"
	@$(FLOW_MAKE) ODR_BUILD=$* WORK_HOME=$(SYN)/$* RUN_SCRIPT=$(CURDIR)/syn/timing.tcl run > $(SYN)/$*.timing.log 2>&1 \
	  || { tail -20 $(SYN)/$*.timing.log; exit 1; }
	@$(PYTHON) syn/report.py $(call synth_figures,$*) $(synth_blocks_$*)

# Units laid out on their own, named as in syn/pnr.mk. The rx, cpl, wcb and mmio
# units are over 40,000 cells, so their sub-modules are laid out instead.
PNR_UNITS ?= tx wcb_data_large cpl_rdout rx_rd_place \
  rx_screen rx_parse rx_dma rx_cplin rx_msi rx_rd_queue rx_rd_plan \
  rx_cpld_walk rx_cpld_fetch rx_cpld_form \
  cpl_check cpl_scan cpl_tags cpl_lists \
  cpl_intake cpl_lookup cpl_fence cpl_select cpl_wdone cpl_report cpl_hold \
  wcb_beat wcb_doorbell wcb_supersede wcb_commit wcb_data wcb_barrier wcb_lines wcb_desc \
  mmio_decode mmio_wpath mmio_bresp mmio_rdec mmio_rseg \
  contain irq rdret regs tick
PNR_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; for u in $(PNR_UNITS); do \
	  work=$(abspath $(BUILD))/pnr/$$u; mkdir -p $$work; \
	  echo "pnr: laying out $$u"; \
	  $(PNR_MAKE) ODR_UNIT=$$u WORK_HOME=$$work > $$work.flow.log 2>&1 || { tail -20 $$work.flow.log; echo "pnr: $$u FAIL in the flow"; status=1; continue; }; \
	  echo "pnr: reading the figures of $$u"; \
	  $(PNR_MAKE) ODR_UNIT=$$u WORK_HOME=$$work RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl run > $$work.report.log 2>&1 || { tail -20 $$work.report.log; echo "pnr: $$u FAIL in the report"; status=1; continue; }; \
	  $(PYTHON) syn/pnr_check.py $$u $$work.report.log $$work/reports/asap7/odr_$$u/base/5_route_drc.rpt || status=1; \
	done; exit $$status

# Synthesize each unit as make pnr does and list its input-to-output paths at the slow corner
through:
	@test -n "$(FLOW_HOME)" || { echo "through: FLOW_HOME is not set"; exit 1; }
	@status=0; for u in $(PNR_UNITS); do \
	  work=$(abspath $(BUILD))/through/$$u; mkdir -p $$work; \
	  echo "through: synthesizing $$u"; \
	  $(PNR_MAKE) ODR_UNIT=$$u WORK_HOME=$$work synth > $$work.synth.log 2>&1 || { tail -20 $$work.synth.log; echo "through: $$u FAIL in synthesis"; status=1; continue; }; \
	  $(PNR_MAKE) ODR_UNIT=$$u WORK_HOME=$$work RUN_SCRIPT=$(CURDIR)/syn/through.tcl run > $$work.timing.log 2>&1 || { tail -20 $$work.timing.log; echo "through: $$u FAIL in timing"; status=1; continue; }; \
	  grep '^through: ' $$work.timing.log; \
	done; exit $$status

# Time the small build across the unit layouts of make pnr, with the parents mapped as glue
# around one black box per laid-out module. PNR_RESULTS holds a folder per unit as make pnr
# writes them, and a % in it stands for the unit name.
PNR_RESULTS ?= $(abspath $(BUILD))/pnr
BLOCKSTA = $(abspath $(BUILD))/blocksta
blocksta_units = $(filter-out wcb_data_large,$(PNR_UNITS))
blocksta_renamed := $(shell sed -n 's/^odr_module_\([a-z_]*\) := \(odr_[a-z_]*\)$$/\1=\2/p' syn/pnr.mk)
blocksta_module = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(blocksta_renamed))),odr_$(1))
blocksta_layout = $(if $(findstring %,$(PNR_RESULTS)),$(subst %,$(1),$(PNR_RESULTS)),$(PNR_RESULTS)/$(1))/results/asap7/odr_$(1)/base
blocksta_glue = $(BLOCKSTA)/glue/results/asap7/odr_glue/base/1_2_yosys.v
BLOCKSTA_MAKE = $(FLOW_MAKE) ODR_BUILD=small DESIGN_NICKNAME=odr_glue WORK_HOME=$(BLOCKSTA)/glue \
  SYNTH_KEEP_MODULES= SYNTH_SLANG_ARGS=--allow-toplevel-iface-ports \
  SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/blocksta_glue.tcl ODR_STUB_DIR=$(BLOCKSTA)/stubs \
  ODR_BLOCK_MODULES="$(foreach unit,$(blocksta_units),$(call blocksta_module,$(unit)))"

blocksta:
	@test -n "$(FLOW_HOME)" || { echo "blocksta: FLOW_HOME is not set"; exit 1; }
	@command -v sta > /dev/null || { echo "blocksta: OpenSTA (sta) is not on the PATH"; exit 1; }
	@rm -rf $(BLOCKSTA); mkdir -p $(BLOCKSTA)
	@echo "blocksta: mapping the glue of the small build around $(words $(blocksta_units)) unit black boxes"
	@$(BLOCKSTA_MAKE) $(blocksta_glue) > $(BLOCKSTA)/glue.log 2>&1 || { tail -20 $(BLOCKSTA)/glue.log; echo "blocksta: FAIL in the glue synthesis"; exit 1; }
	@echo "blocksta: $$(grep -c '^blocksta: .* black box for' $(BLOCKSTA)/glue.log) modules made black boxes, netlist $(blocksta_glue)"
	@echo "blocksta: timing the block at both corners"
	@$(BLOCKSTA_MAKE) OPENROAD_EXE=$$(command -v sta) RUN_SCRIPT=$(CURDIR)/syn/blocksta.tcl \
	  ODR_GLUE=$(blocksta_glue) ODR_BLOCK_SDC=$(BLOCKSTA)/block.sdc \
	  ODR_LAYOUTS="$(foreach unit,$(blocksta_units),$(unit) $(call blocksta_module,$(unit)) $(call blocksta_layout,$(unit)))" \
	  run 2>&1 | tee $(BLOCKSTA)/sta.log | grep --line-buffered '^blocksta: '; status=$${PIPESTATUS[0]}; \
	  grep -qE '^blocksta: (PASS|FAIL)' $(BLOCKSTA)/sta.log || { tail -20 $(BLOCKSTA)/sta.log; echo "blocksta: FAIL in the timing run"; exit 1; }; \
	  exit $$status

# Netlist of the small build from make synth
GATE_NETLIST ?= $(abspath $(BUILD))/syn/small/results/asap7/odr_small/base/1_2_yosys.v

gate:
	@test -f "$(GATE_NETLIST)" || { echo "gate: netlist $(GATE_NETLIST) missing, run make synth first"; exit 1; }
	$(PYTHON) dv/gate/run_gate.py --netlist $(GATE_NETLIST) --build $(abspath $(BUILD))/gate

mutants:
	$(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD))/mutants $(MUTANTS_ARGS)

model:
	bash model/run_models.sh $(abspath $(BUILD))/model

formal:
	bash dv/formal/run_formal.sh $(abspath $(BUILD))/formal

clean:
	rm -rf $(BUILD)
