# Unit timing on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))
UNIT ?= gr_walk

export PLATFORM = asap7
export DESIGN_NICKNAME = $(UNIT)

# Sources
# The route-ACL build and its units read their own file list. A unit with
# interface ports is taken as top directly, and its interface signals become
# flat ports.
ACL_UNITS := gr_fib_acl gr_fib_acl_formal gr_acl_table gr_acl gr_aclupd gr_cnt
SOURCE_LIST := $(if $(filter $(UNIT),$(ACL_UNITS)),rtl/gr_fib_acl.f,rtl/gr_fib_route.f)
# Expand the nested file list of the route-ACL build
SOURCES := $(shell cd $(REPO_DIR) && awk '$$1 == "-f" { system("cat " $$2); next } { print }' $(SOURCE_LIST))
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(SOURCES)) $(wildcard $(SYN_DIR)/*_syn.sv)
export VERILOG_DEFINES = -D GR_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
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

# Keep the hierarchy in synthesis
# Every module is mapped once per parameter set, however many times it is
# instantiated, so the tile groups of a deep table are mapped once per shape.
# A flattened full-size block did not finish in ABC.
ifeq ($(LAYOUT),)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 2000
endif

# Skip the timing and routability passes of global placement
# They more than double the placement time of the allocator.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# Layout
# Units and settings used only by the routed runs of make pnr
LAYOUT_UNITS := gr_fib_formal gr_fib_acl_formal gr_acl_table gr_level

ifeq ($(UNIT),gr_fib_formal)
  # Whole route build at the proof parameter set
  export DESIGN_NAME = gr_fib
  export VERILOG_TOP_PARAMS = ACL_EN 0
  export VERILOG_DEFINES += -D GR_FORMAL_CFG
  export SYNTH_MEMORY_MAX_BITS = 8192
else ifeq ($(UNIT),gr_fib_acl_formal)
  # Whole route-ACL build at the proof parameter set
  export DESIGN_NAME = gr_fib
  export VERILOG_TOP_PARAMS = ACL_EN 1
  export VERILOG_DEFINES += -D GR_FORMAL_CFG
  export SYNTH_MEMORY_MAX_BITS = 8192
else ifeq ($(UNIT),gr_acl_table)
  export DESIGN_NAME = gr_acl_table
else ifeq ($(UNIT),gr_level)
  # Walk of both lanes with the pools of one level, 8 by default
  export DESIGN_NAME = gr_level_syn
  export VERILOG_TOP_PARAMS = LEVEL $(or $(POOL_LEVEL),8)
endif

ifneq ($(LAYOUT),)
  # Leave room between cells for pin access
  # The M1 pins of ASAP7 cells are close together, and one free site on each
  # side of a cell gives the detailed router room to reach them.
  export PLACE_DENSITY = 0.55
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
  export GPL_ROUTABILITY_DRIVEN = 1

  # Repair hold with 20 ps to spare
  # Hold is repaired on placement estimates, before the routed wires add
  # their own delay and coupling, and the fast corner has little delay to lose.
  export HOLD_SLACK_MARGIN = 20

  # Keep a wider channel around each macro
  # It leaves room for the buffers and the wires that leave the macro pins.
  export MACRO_PLACE_HALO = 5 5

  # Time the ports from the clock tree in the repairs after clock tree
  # synthesis, and raise their hold buffer limit
  export PRE_CTS_TCL = $(SYN_DIR)/hold_repair.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_repair.tcl

  # Write the routed nets and the slack of each corner for the summary
  export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout.tcl

  # Give the units with thousands of ports a die edge that holds their pins
  # At 40% utilization the die of gr_nhop_lane has room for 1,940 of its
  # 4,584 pins on the edges, and that of gr_cmd for 4,920 of its 5,954.
  # gr_acl_table has 3,917 pins.
  ifeq ($(UNIT),gr_nhop_lane)
    export CORE_UTILIZATION = 6
  else ifeq ($(UNIT),gr_cmd)
    export CORE_UTILIZATION = 25
  else ifeq ($(UNIT),gr_acl_table)
    export CORE_UTILIZATION = 5
  endif
endif

# Units
# RAM_INPUTS and RAM_OUTPUTS name the ports that face a RAM outside the unit.
# SHAPE_MODULES names the modules that a block run synthesizes once and times
# through their models, like its tile-group shapes.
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
  # Raise the memory guard for the per-level node array (16 x 303 bits).
  # It is read and written as registers and maps to flops.
  export SYNTH_MEMORY_MAX_BITS = 8192
  export RAM_INPUTS = ctl_node_rdata* ctl_root_rdata* ctl_run_rdata*
  export RAM_OUTPUTS = ctl_node_en* ctl_node_we* ctl_node_addr* ctl_node_wdata* ctl_root_wdata* \
                       ctl_run_en* ctl_run_we* ctl_run_row* ctl_run_wmask* ctl_run_wdata*
else ifeq ($(UNIT),gr_run_pair)
  # One pair of banks of the level-2 run pool, 1,648 tile rows in 52 groups
  export DESIGN_NAME = gr_ram_1r1w_pack
  export VERILOG_TOP_PARAMS = WIDTH 26 DEPTH 210944 BANKS 2
else ifeq ($(UNIT),gr_node_lane)
  # One lane copy of the level-8 node pool, 64 tile rows of five columns in 11 groups
  export DESIGN_NAME = gr_ram_1r1w
  export VERILOG_TOP_PARAMS = WIDTH 303 DEPTH 8192
  # Place the 320 tiles in rows instead of with the macro placer
  # The macro placer was stopped after 42 minutes on them.
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)/tile_macros.tcl
  # Give the cells about two thirds of the core
  # At 40% the tiles filled the top 338 um of the die edge to edge and
  # detailed placement failed. At 35% they take about a third of the core,
  # with a channel of free rows below each tile row.
  export CORE_UTILIZATION = 35
else ifeq ($(UNIT),gr_run_pool)
  # One lane copy of the deepest run pool, eight banks packed in pairs
  export DESIGN_NAME = gr_run_pool_syn
  export VERILOG_TOP_PARAMS = LEVEL 2 PACK 1
else ifeq ($(UNIT),gr_run_pool_banks)
  export DESIGN_NAME = gr_run_pool_syn
  export VERILOG_TOP_PARAMS = LEVEL 2 PACK 0
else ifeq ($(UNIT),gr_cmd)
  export DESIGN_NAME = gr_cmd
else ifeq ($(UNIT),gr_nhop)
  export DESIGN_NAME = gr_nhop
else ifeq ($(UNIT),gr_alloc)
  export DESIGN_NAME = gr_alloc
else ifeq ($(UNIT),gr_pool)
  export DESIGN_NAME = gr_pool
  export VERILOG_TOP_PARAMS = LEVEL $(or $(POOL_LEVEL),2)
else ifeq ($(UNIT),gr_acl)
  export DESIGN_NAME = gr_acl
  export SHAPE_MODULES = gr_acl_table
else ifeq ($(UNIT),gr_aclupd)
  export DESIGN_NAME = gr_aclupd
else ifeq ($(UNIT),gr_cnt)
  export DESIGN_NAME = gr_cnt
else ifeq ($(UNIT),gr_fib)
  # Whole route build
  export DESIGN_NAME = gr_fib
  export VERILOG_TOP_PARAMS = ACL_EN 0
  export SYNTH_MEMORY_MAX_BITS = 8192
else ifeq ($(UNIT),gr_fib_small)
  # Whole route build with the small pools of the pool tests
  export DESIGN_NAME = gr_fib
  export VERILOG_TOP_PARAMS = ACL_EN 0
  export VERILOG_DEFINES += -D GR_SMALL_POOLS
  export SYNTH_MEMORY_MAX_BITS = 8192
else ifeq ($(UNIT),gr_fib_acl)
  # Whole route-ACL build
  export DESIGN_NAME = gr_fib
  export VERILOG_TOP_PARAMS = ACL_EN 1
  export SYNTH_MEMORY_MAX_BITS = 8192
  export SHAPE_MODULES = gr_acl_table
else ifeq ($(UNIT),gr_levels)
  # Two adjacent level stages with their pools, 2 and 3 by default, which
  # hold the deepest run pool and the deepest node pool
  export DESIGN_NAME = gr_levels_syn
  export VERILOG_TOP_PARAMS = LEVEL $(or $(POOL_LEVEL),2)
  export SYNTH_MEMORY_MAX_BITS = 8192
else ifneq ($(filter $(UNIT),gr_ram_rf_group gr_ram_sp_group),)
  # One tile-group shape of a block, synthesized once for all its instances
  export DESIGN_NAME = $(UNIT)
  export VERILOG_TOP_PARAMS = $(SHAPE_PARAMS)
  export SYNTH_HIERARCHICAL = 0
else ifeq ($(filter $(UNIT),$(LAYOUT_UNITS)),)
  $(error Unknown UNIT $(UNIT))
endif

# Keep the results of a hierarchical block run apart
# Its top is read with the units as black boxes, which a plain run of the
# same UNIT must not take for its own elaboration.
ifeq ($(BLOCK_HIER),1)
  export DESIGN_NICKNAME = $(UNIT)_hier
endif

# One unit of a hierarchical block run
# The unit comes from the elaboration of the whole block, with its parameters
# applied there, so only the top module changes.
ifneq ($(HIER_MODULE),)
  export DESIGN_NAME = $(HIER_MODULE)
  export VERILOG_TOP_PARAMS =
endif
