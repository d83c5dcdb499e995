ATD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7

# full: the largest build, for synthesis and timing
# layout: the smallest top with every unit, for place and route whole or unit by unit
# engine: one engine at its defaults, for place and route
# hier: one engine at its defaults around its recursion units, hardened as blocks
# ldpc: the ldpc decoder's largest build, for synthesis and timing
# ldpc-layout: the ldpc decoder at 32 lanes and 5-bit llrs, for place and route
# a unit named by DESIGN_NAME gets the sizes of its configuration
ATD_CONFIG ?= full
export FLOW_VARIANT = $(ATD_CONFIG)
ifeq ($(ATD_CONFIG),full)
ATD_DESIGN := atd_top
ATD_PARAMS := NUM_ENGINES 8 WINDOW_LEN 32 LLR_WIDTH 8 MAX_BLOCK_LEN 16384
ATD_UNIT_PARAMS :=
else ifeq ($(ATD_CONFIG),layout)
ATD_DESIGN := atd_top
ATD_PARAMS := NUM_ENGINES 2 WINDOW_LEN 16 LLR_WIDTH 5 MAX_BLOCK_LEN 64
ATD_UNIT_PARAMS := NumEngines 2 WindowLen 16 LlrWidth 5 MaxBlockLen 64
else ifeq ($(ATD_CONFIG),engine)
ATD_DESIGN := atd_siso
ATD_PARAMS :=
ATD_UNIT_PARAMS :=
else ifeq ($(ATD_CONFIG),hier)
ATD_DESIGN := atd_siso
ATD_PARAMS :=
ATD_UNIT_PARAMS :=
else ifeq ($(ATD_CONFIG),ldpc)
ATD_DESIGN := atd_ldpc_top
ATD_PARAMS := LANES 96 LLR_WIDTH 8
ATD_UNIT_PARAMS :=
ATD_SOURCES := rtl/atd_ldpc.f
else ifeq ($(ATD_CONFIG),ldpc-layout)
ATD_DESIGN := atd_ldpc_top
ATD_PARAMS := LANES 32 LLR_WIDTH 5
# the rotator alone takes its word width, LlrWidth + 2, as Width
ATD_UNIT_PARAMS := Lanes 32 LlrWidth 5 Width 7
ATD_SOURCES := rtl/atd_ldpc.f
else
$(error ATD_CONFIG must be full, layout, engine, hier, ldpc or ldpc-layout)
endif
export DESIGN_NAME ?= $(ATD_DESIGN)

# sources from the project file list
ATD_FILELIST := $(shell sed -e 's://.*::' $(ATD_ROOT)/$(or $(ATD_SOURCES),rtl/atd.f))
ATD_INCDIRS := $(subst +, ,$(patsubst +incdir+%,%,$(filter +incdir+%,$(ATD_FILELIST))))
export VERILOG_FILES = $(addprefix $(ATD_ROOT)/,$(filter-out +%,$(ATD_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(ATD_ROOT)/,$(ATD_INCDIRS))
export VERILOG_DEFINES = -D ATD_ASAP7_MACROS -D SYNTHESIS
ifeq ($(DESIGN_NAME),$(ATD_DESIGN))
export VERILOG_TOP_PARAMS = $(ATD_PARAMS)
else
export VERILOG_TOP_PARAMS = $(ATD_UNIT_PARAMS)
endif
export SDC_FILE = $(ATD_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# every macro the RAM wrappers can pick, so that any parameter set links
ATD_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(ATD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ATD_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# the wrappers choose tilings with this halo, see HaloNm in rtl/wrap
export MACRO_PLACE_HALO = 2 2

# corners
# the fakeram libraries have a single corner, so the same views serve both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# place and route
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(ATD_ROOT)/syn/repair_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ATD_ROOT)/syn/repair_timing.tcl

# hierarchical engine
# The recursion units are hardened as the blocks atd_acs_fwd and atd_acs_bwd, which wrap
# atd_acs with each value of Backward. A block routes up to M5 under its own M5 grid, so
# the engine reaches it on M6 and can route over it on M6 and M7.
ifeq ($(ATD_CONFIG),hier)
ifeq ($(DESIGN_NAME),atd_siso)
# the flow names the blocks' folders after the nickname before it sets its default
export DESIGN_NICKNAME = atd_siso
export BLOCKS = atd_acs_fwd atd_acs_bwd
export SYNTH_CANONICALIZE_TCL = $(ATD_ROOT)/syn/hier_blocks.tcl
export PDN_TCL = $(ATD_ROOT)/syn/hier_pdn.tcl
export MACRO_PLACEMENT_TCL = $(ATD_ROOT)/syn/hier_macros.tcl
export IO_CONSTRAINTS = $(ATD_ROOT)/syn/hier_io.tcl
# generate_abstract writes a view per corner, and the flow's _typ.lib (a copy of the slow
# view, made by the Makefile) serves only synthesis
ATD_BLOCK_LIBS = $(filter-out $(BLOCK_TYP_LIBS),$(ADDITIONAL_LIBS))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ATD_BLOCK_LIBS) $(BLOCK_TYP_LIBS:_typ.lib=_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ATD_BLOCK_LIBS) $(BLOCK_TYP_LIBS:_typ.lib=_BC.lib)
else
export VERILOG_FILES += $(ATD_ROOT)/syn/$(DESIGN_NAME).sv
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif
endif
