# OpenROAD flow configuration for synthesis and pre-placement timing

ODR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ODR_BUILD ?= small

# Expand the design file list, including its nested lists
odr_files = $(foreach item,$(shell grep -v '^-' $(1)),$(dir $(1))$(item)) \
  $(foreach list,$(shell sed -n 's/^-F //p' $(1)),$(call odr_files,$(dir $(1))$(list)))

export PLATFORM = asap7
export DESIGN_NAME = odr_top
export DESIGN_NICKNAME = odr_$(ODR_BUILD)
export VERILOG_FILES = $(abspath $(call odr_files,$(ODR_ROOT)/rtl/odr.f))
export VERILOG_DEFINES = -D ODR_ASAP7
export SDC_FILE = $(ODR_ROOT)/syn/constraint.sdc

# The large build (8 ports, 32-line buffer) is timed by port. The large_port build is
# one port with the large build's parameters, timed with the top's port delays, and it
# writes a timing model of the port. The large build maps the top with every port a
# black box of that model.
odr_port_model = $(abspath $(WORK_HOME)/../large_port/odr_port.lib)
ifeq ($(ODR_BUILD),large)
export VERILOG_TOP_PARAMS = NUM_PORTS 8 WCB_LINES 32
export SYNTH_CANONICALIZE_TCL = $(ODR_ROOT)/syn/share_port.tcl
export ODR_PORT_MODEL = $(odr_port_model)
# Time in OpenSTA, because OpenROAD will not link the port model without a LEF view
export OPENROAD_EXE = $(OPENSTA_EXE)
odr_keep := $(foreach unit,mmio rdret regs irq tick,odr_$(unit)$$odr_top.u_$(unit))
else ifeq ($(ODR_BUILD),large_port)
export DESIGN_NAME = odr_port
# SEQ_W is derived in odr_top from the line count, as $clog2(32) + 2
export VERILOG_TOP_PARAMS = WCB_LINES 32 SEQ_W 7
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export ODR_MODEL_OUT = $(odr_port_model)
odr_keep := $(foreach unit,wcb tx cpl rx contain,odr_$(unit)$$odr_port.u_$(unit))
else
export VERILOG_TOP_PARAMS = NUM_PORTS 2 WCB_LINES 8
odr_keep := $(foreach unit,mmio rdret regs irq tick,odr_$(unit)$$odr_top.u_$(unit)) \
  $(foreach port,0 1,$(foreach unit,wcb tx cpl rx contain,odr_$(unit)$$odr_top.g_port[$(port)].u_port.u_$(unit)))
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0

# Keep each unit a module of its own, so that cells can be counted per unit
export SYNTH_KEEP_MODULES = $(odr_keep)
export ADDER_MAP_FILE :=

# Line store, reassembly and completion buffers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
