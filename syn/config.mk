# OpenROAD flow configuration for one top of one build; syn/flow.sh sets DESIGN_NAME, BUILD and PROJECT_ROOT
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(BUILD)
FILE_LIST ?= $(PROJECT_ROOT)/rtl/irb_$(BUILD).f
export VERILOG_FILES = $(shell grep -v "^rtl/models/" $(FILE_LIST) | sed "s|^|$(PROJECT_ROOT)/|")
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D SYNTHESIS
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
RAM_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
REGFILE_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS) $(REGFILE_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS) $(REGFILE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export SKIP_LAST_GASP ?= 1

# Pin spacing
# irb_prep has about 5,900 port bits, more than the 4,200 pin positions of its die at 40 % with the
# default spacing of two tracks. We place its pins one track apart, about 8,400 positions.
ifeq ($(DESIGN_NAME),irb_prep)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Flip-flop arrays
# irb_pipe keeps the check-node lists of two rows (2 x 3,576 bits in the large build) in flip-flops,
# which the flow's memory guard counts as one 7,152-bit memory.
ifeq ($(DESIGN_NAME),irb_pipe)
export SYNTH_MEMORY_MAX_BITS = 8192
endif
