export REPO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= spw_l1d_train
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# A top is read from its own file list. A unit is read from both lists, so
# that the units of either build can be synthesized alone.
TOP_FILE_LIST = $(REPO_ROOT)/rtl/$(DESIGN_NAME).f
ifneq ($(wildcard $(TOP_FILE_LIST)),)
  SOURCE_LIST = $(shell cat $(TOP_FILE_LIST))
else
  SOURCE_LIST = $(shell cat $(REPO_ROOT)/rtl/spw_l1d_train.f $(REPO_ROOT)/rtl/spw_l1d_infer.f \
                | awk '!seen[$$0]++')
endif
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(SOURCE_LIST))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export VERILOG_DEFINES += -DSPW_SRAM_MACROS
export SDC_FILE = $(REPO_ROOT)/syn/constraints.sdc

# frontend and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Kept units are mapped one at a time, and the area script (one dch and map
# pass) replaces the five rounds of the speed script, which did not finish
# on the flat design.
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1

# Units below the platform's keep size are flattened into their parents.
# The ones that are laid out alone are kept in the tops, so that make
# budgets can time their ports. slang names a module after its instance.
ifneq ($(filter $(DESIGN_NAME),spw_l1d_train spw_l1d_infer),)
  export SYNTH_KEEP_MODULES = spw_rst_sync$$$(DESIGN_NAME).u_shell.u_core_reset \
    spw_rst_sync$$$(DESIGN_NAME).u_shell.u_l2_reset \
    spw_regs$$$(DESIGN_NAME).u_shell.u_core.u_regs \
    spw_plru$$$(DESIGN_NAME).u_shell.u_core.u_tag_pipe.u_plru
endif

# macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib \
                         $(LIB_DIR)/fakeregfile_64x64.lib \
                         $(LIB_DIR)/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export NUM_CORES ?= 2
