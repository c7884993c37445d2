# OpenROAD flow configuration, driven by syn/synth.sh and syn/pnr.sh
export PLATFORM    = asap7
export DESIGN_NAME = $(FST_TOP)
export DESIGN_NICKNAME = $(or $(FST_NICKNAME),$(FST_TOP))

export VERILOG_FILES      = $(FST_FILES)
export VERILOG_TOP_PARAMS = $(FST_PARAMS)
export SDC_FILE           = $(FST_SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# RAM wrappers build arrays over 4,096 bits from the platform's fakeram and fakeregfile macros
export VERILOG_DEFINES = -D FST_RAM_MACROS
RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Any other array over 4,096 bits is refused unless mocked
export SYNTH_MOCK_LARGE_MEMORIES ?= 0

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform's adder map gives ripple chains, so the generic Kogge-Stone map is used
export ADDER_MAP_FILE =

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
export CORE_MARGIN      ?= 2
