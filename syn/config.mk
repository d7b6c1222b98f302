# ============================================================================
# config.mk : OpenROAD flow settings for one unit, set by UNIT
# ============================================================================

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

ifeq ($(UNIT),)
  $(error UNIT is not set, for example UNIT=mr_ibuf)
endif

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export WORK_HOME       = $(REPO_DIR)/build/syn

# file list, nested lists expanded
read_list = $(if $(1),$(foreach entry,$(shell sed -e 's://.*::' $(REPO_DIR)/$(1)),$(if $(filter %.f,$(entry)),$(call read_list,$(entry)),$(filter %.sv,$(entry)))))

export VERILOG_FILES  := $(addprefix $(REPO_DIR)/,$(call read_list,rtl/mr_rtl.f)) \
                         $(sort $(wildcard $(SYN_DIR)/models/*.sv))
export SDC_FILE        = $(SYN_DIR)/mr_unit.sdc
export VERILOG_DEFINES = -D MR_RAM_MACROS

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Units with interface ports are synthesized as they are, and slang flattens
# those ports into plain ports named interface.signal. The request counts of
# the window unroll past slang's default limit of 4,000 loop iterations.
#
# Register arrays are kept out of memory inference. As memories, the entry
# arrays of mr_ibuf_window get hundreds of constant-address ports, and
# Yosys spent 15 minutes on their write priorities for the window alone
# before mapping them back to flops.
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_SLANG_ARGS      = --allow-toplevel-iface-ports --unroll-limit=16384 --no-implicit-memories
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE        =
export NUM_CORES            := $(shell nproc)

# ----------------------------------------------------------------------------
# Register file macros of the RAM wrapper
# ----------------------------------------------------------------------------
MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
