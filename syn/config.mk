# One configuration for every block run through the OpenROAD flow.
# DESIGN_NAME picks the module. The sources are every file named in rtl/rkb.f
# and the unit file lists, taken from RKB_SOURCE (an exported revision or the
# working tree).

export PLATFORM = asap7
export DESIGN_NAME ?= rkb_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

RKB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RKB_SOURCE ?= $(RKB_ROOT)
RKB_FILES := $(shell sed -n 's|^\(rtl/.*\.sv\)$$|\1|p' $(RKB_SOURCE)/rtl/rkb.f $(RKB_SOURCE)/rtl/*/*.f)

export VERILOG_FILES = $(addprefix $(RKB_SOURCE)/,$(RKB_FILES))
export VERILOG_INCLUDE_DIRS = $(RKB_SOURCE)/rtl/common
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(RKB_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Units are synthesized flat, so that abc sees every net whole. The lane
# array, the demodulator and the two generators keep their larger submodules,
# which abc then maps one at a time. The slang frontend makes one module per
# instance, so each of the 64 beamformer lanes and 16 demodulator lanes is
# still mapped on its own. Flat synthesis of the delay generator did not finish
# within 8 GB, and flat synthesis of the demodulator took over two hours. The top is put together from the unit
# netlists (scripts/syn_flow.sh).
HIERARCHICAL_DESIGNS = rkb_lane_array rkb_iq_demod rkb_delay_gen rkb_apod_gen
export SYNTH_HIERARCHICAL ?= $(if $(filter $(HIERARCHICAL_DESIGNS),$(DESIGN_NAME)),1,0)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Units whose area is mostly RAM macros leave too little room between the
# macro halos at 40 %, where detailed placement of the event sequencer failed.
# The channel buffer lane is the channel buffer's repeated block, with its RAMs.
MACRO_DESIGNS = rkb_event_seq rkb_compound_buf rkb_chan_buffer rkb_buffer_lane
# The beamformer lane's table logic left 4,120 router violations after the
# first detailed routing pass at 40 %, so it gets the same room.
CONGESTED_DESIGNS = rkb_bf_lane
export CORE_UTILIZATION ?= $(if $(filter $(MACRO_DESIGNS) $(CONGESTED_DESIGNS),$(DESIGN_NAME)),25,40)
export PLACE_DENSITY ?= 0.55

# Hold is repaired on the estimates of global routing, and the parasitics of
# detailed routing can take a few picoseconds from a port-to-flop path, so
# every hold repair aims 15 ps above zero. The event table's RAM clock pins sit
# about 100 ps later on the tree than the flop that the port delays are counted
# from, and their input-port paths lost 51 ps in detailed routing at 15 ps, so
# the event sequencer aims 60 ps above zero.
ifeq ($(DESIGN_NAME),rkb_event_seq)
export HOLD_SLACK_MARGIN ?= 60
endif

# In the clock tree step of the event sequencer the hold repair stalls on one
# port-to-flop path (frame_entry_i to the cascade link's frame marker), 23 ps
# short of the margin, for many passes and keeps adding buffers elsewhere. It
# meets the margin only after more new buffers than its default limit of 20 %,
# which ends the flow with an error, so the event sequencer may add 30 %.
ifeq ($(DESIGN_NAME),rkb_event_seq)
export RKB_MAX_BUFFER_PERCENT ?= 30
endif
export HOLD_SLACK_MARGIN ?= 15

# The macro placer packs the compounding buffer's 20 tall RAMs into a block
# whose channels are only the two halos wide, and clock tree synthesis put a
# buffer there, more than the legalizer's reach from any free row. Its RAMs
# are placed in two rows instead, each with a channel of cell rows at its pins.
ifeq ($(DESIGN_NAME),rkb_compound_buf)
export MACRO_PLACEMENT_TCL = $(RKB_ROOT)/syn/macro_rows.tcl
endif

# The lanes' 1024-entry constant trigonometric tables are inferred as ROMs of
# 16,384 bits and map to logic. Every RAM goes through the macro wrappers.
export SYNTH_MEMORY_MAX_BITS = 16384

# Port delays are counted from the clock pin of a flop at the mean latency of
# its clock once the tree is built (syn/cts_ports.tcl), because a port faces a
# flop of a neighbouring unit on the same tree.
export PRE_CTS_TCL = $(RKB_ROOT)/syn/cts_ports.tcl
