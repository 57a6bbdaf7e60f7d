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

# The large_port build is one port of the large build (32-line buffer) in a
# two-port top, for when the whole large build does not fit the machine
ifeq ($(ODR_BUILD),large)
export VERILOG_TOP_PARAMS = NUM_PORTS 8 WCB_LINES 32
# Map the port once. Every port instance is pointed at the first port's module
# before synthesis, and that module and its units are kept.
export SYNTH_CANONICALIZE_TCL = $(ODR_ROOT)/syn/share_port.tcl
odr_ports := 0
odr_port_modules := odr_port$$odr_top.g_port[0].u_port
else ifeq ($(ODR_BUILD),large_port)
export VERILOG_TOP_PARAMS = NUM_PORTS 2 WCB_LINES 32
odr_ports := 0 1
else
export VERILOG_TOP_PARAMS = NUM_PORTS 2 WCB_LINES 8
odr_ports := 0 1
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0

# Keep each unit a module of its own, so that cells can be counted per unit
odr_port_units := wcb tx cpl rx contain
export SYNTH_KEEP_MODULES = $(foreach unit,mmio rdret regs irq tick,odr_$(unit)$$odr_top.u_$(unit)) \
  $(foreach port,$(odr_ports),$(foreach unit,$(odr_port_units),odr_$(unit)$$odr_top.g_port[$(port)].u_port.u_$(unit))) \
  $(odr_port_modules)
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
