# OpenROAD flow configuration for the layout of one unit

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Lay out one module, named without its odr_ prefix, at the small build's sizes
# unless parameters are given here. The unit wcb_data_large is the line data path
# of the large build's 32-line buffer, with its fakeram banks.
ODR_UNIT ?= tx
odr_module_wcb_data_large := odr_wcb_data
odr_params_irq := NUM_PORTS 2
odr_params_regs := NUM_PORTS 2 WCB_LINES 8
odr_params_rdret := NUM_PORTS 2
odr_params_wcb_data_large := LINES 32 SEQ_W 7 USE_RAM 1

# Units over about 40,000 cells are laid out as their sub-modules
odr_params_wcb_beat := WCB_LINES 8 SEQ_W 5 TIME_W 17 BARRIER_DEPTH 4
odr_params_wcb_supersede := WCB_LINES 8 SEQ_W 5 TIME_W 17
odr_params_wcb_commit := WCB_LINES 8 SEQ_W 5 TIME_W 17
odr_params_wcb_doorbell := SEQ_W 5
odr_params_wcb_data := LINES 8 SEQ_W 5 USE_RAM 0
odr_params_wcb_barrier := SEQ_W 5 DEPTH 4
odr_params_wcb_lines := WCB_LINES 8 TIME_W 17
odr_params_wcb_desc := WCB_LINES 8 SEQ_W 5 DEPTH 2
odr_params_cpl_scan := TAGS 64
odr_params_cpl_tags := TAGS 64
odr_params_cpl_lists := TAGS 64
odr_params_cpl_intake := SEQ_W 5 TAGS 64
odr_params_cpl_lookup := TAGS 64
odr_params_cpl_fence := TAGS 64
odr_params_cpl_select := TAGS 64
odr_params_cpl_wdone := TAGS 64
odr_params_cpl_hold := TAGS 64
odr_params_mmio_decode := NUM_PORTS 2
odr_params_mmio_wpath := NUM_PORTS 2
odr_params_mmio_bresp := NUM_PORTS 2
odr_params_mmio_rdec := NUM_PORTS 2
odr_params_mmio_rseg := NUM_PORTS 2

export DESIGN_NAME = $(or $(odr_module_$(ODR_UNIT)),odr_$(ODR_UNIT))
export DESIGN_NICKNAME = odr_$(ODR_UNIT)
export VERILOG_TOP_PARAMS = $(odr_params_$(ODR_UNIT))
export SDC_FILE = $(ODR_ROOT)/syn/pnr.sdc
export SYNTH_KEEP_MODULES =
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Give the RAM macros a wider halo and the core more room, because their pins congest the
# global route at a 2 um halo and 40% utilization
odr_macro_units := wcb_data_large cpl_rdout rx_rd_place
ifneq ($(filter $(ODR_UNIT),$(odr_macro_units)),)
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 25

# Repair hold with 60 ps to spare, because the flow repairs it at the slow corner only, and a
# flop that drives a macro data pin has about 25 ps less hold slack at the fast corner, where
# its clock-to-output time halves while the macro keeps its flat 50 ps hold
export HOLD_SLACK_MARGIN = 60
endif

# Spread the transmit unit, whose 256-bit beat multiplexers left the detailed router with a
# growing violation count at 40% utilization. Its transmit stream, flow control and link_up
# ports are the block's own tx_*, fc_* and link_up ports, so they take the block's port delays.
ifeq ($(ODR_UNIT),tx)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.45
export ODR_BLOCK_PORTS = tx.* fc.* link_up
endif

# Spread the units whose ports need a longer die edge than 40% utilization gives
odr_pin_units := cpl_tags
ifneq ($(filter $(ODR_UNIT),$(odr_pin_units)),)
export CORE_UTILIZATION = 25
endif

# Spread the table lookups further, whose 2,108 ports need a die edge of about 200 um
ifeq ($(ODR_UNIT),cpl_lookup)
export CORE_UTILIZATION = 15
endif
