# Unit timing on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))
UNIT ?= gr_walk

export PLATFORM = asap7
export DESIGN_NICKNAME = $(UNIT)

# Sources
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/gr_fib_route.f)) \
                       $(wildcard $(SYN_DIR)/*_syn.sv)
export VERILOG_DEFINES = -D GR_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Constraints and floorplan
export SDC_FILE = $(SYN_DIR)/constraint.sdc
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Skip the timing and routability passes of global placement
# They more than double the placement time of the allocator.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# Units
# RAM_INPUTS and RAM_OUTPUTS name the ports that face a RAM outside the unit.
ifeq ($(UNIT),gr_walk)
  export DESIGN_NAME = gr_walk_syn
  export VERILOG_TOP_PARAMS = LEVEL 1
  export RAM_INPUTS = node_rdata* root_rdata* run_rdata*
  export RAM_OUTPUTS = node_en node_addr* run_en run_addr*
else ifeq ($(UNIT),gr_crc32)
  export DESIGN_NAME = gr_crc32_syn
else ifeq ($(UNIT),gr_lkfe)
  export DESIGN_NAME = gr_lkfe_syn
else ifeq ($(UNIT),gr_nhop_lane)
  export DESIGN_NAME = gr_nhop_lane
  export RAM_INPUTS = bkt_rdata* nh_rdata*
  export RAM_OUTPUTS = bkt_re bkt_addr* nh_re nh_addr*
else ifeq ($(UNIT),gr_cmd_decode)
  export DESIGN_NAME = gr_cmd_decode
else ifeq ($(UNIT),gr_alloc_buddy)
  export DESIGN_NAME = gr_alloc_buddy_syn
else ifeq ($(UNIT),gr_build)
  export DESIGN_NAME = gr_build_syn
  # Raise the memory guard for the per-level node array (16 x 278 bits).
  # It is read and written as registers and maps to flops.
  export SYNTH_MEMORY_MAX_BITS = 8192
  export RAM_INPUTS = ctl_node_rdata* ctl_root_rdata* ctl_run_rdata*
  export RAM_OUTPUTS = ctl_node_en* ctl_node_we* ctl_node_addr* ctl_node_wdata* ctl_root_wdata* \
                       ctl_run_en* ctl_run_we* ctl_run_row* ctl_run_wmask* ctl_run_wdata*
else
  $(error Unknown UNIT $(UNIT))
endif
