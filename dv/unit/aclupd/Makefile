# Rule engine unit test

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/h_aclupd_tb
JOBS  ?= 2

RTL_FILES := rtl/pkg/gr_ram_pkg.sv rtl/pkg/gr_pkg.sv rtl/if/gr_cmd_if.sv rtl/if/gr_acl_tbl_if.sv rtl/if/gr_csr_if.sv \
             rtl/prim/gr_ram_or_tree.sv rtl/prim/gr_ram_rf_group.sv rtl/prim/gr_ram_sp_group.sv \
             rtl/prim/gr_ram_sp.sv rtl/prim/gr_ram_1r1w.sv rtl/lkfe/gr_crc32.sv \
             rtl/acl/gr_acl_pkg.sv rtl/acl/gr_aclupd_pkg.sv rtl/if/gr_aclupd_req_if.sv \
             rtl/acl/gr_aclupd_hash.sv rtl/acl/gr_aclupd_dir.sv rtl/acl/gr_aclupd_path.sv \
             rtl/acl/gr_aclupd_stage.sv rtl/acl/gr_aclupd_stash.sv rtl/acl/gr_aclupd_ctl.sv \
             rtl/acl/gr_acl_reduce.sv rtl/acl/gr_acl_stash.sv rtl/acl/gr_acl_stash_bank.sv \
             rtl/acl/gr_aclupd_insert.sv rtl/acl/gr_aclupd_norm.sv rtl/acl/gr_aclupd.sv
TB_FILES  := dv/unit/aclupd/gr_aclupd_tb.vlt dv/unit/aclupd/gr_aclupd_tb_pkg.sv \
             formal/gr_cuckoo_sva.sv dv/chk/gr_aclupd_chk.sv dv/unit/aclupd/gr_aclupd_tb.sv
SOURCES   := $(addprefix $(ROOT)/,$(RTL_FILES) $(TB_FILES)) $(ROOT)/dv/unit/aclupd/gr_aclupd_tests.svh

# ACL_LAT sets the bucket read and write latencies, which otherwise follow
# the shipped geometry
ACL_LAT   ?=
LAT_FLAGS := $(if $(ACL_LAT),-DGR_TB_ACL_LAT=$(ACL_LAT))

# The design is linted on its own, so its warnings do not stop the testbench build
VERILATOR_FLAGS := --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -j $(JOBS) \
                   --unroll-count 4 $(LAT_FLAGS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test build clean

test: $(BUILD)/tb/Vtb
	cd $(BUILD) && ./tb/Vtb +verilator+rand+reset+2 +verilator+seed+1

build: $(BUILD)/tb/Vtb

$(BUILD)/tb/Vtb: $(SOURCES)
	@mkdir -p $(BUILD)
	@echo "aclupd: building the testbench"
	cd $(ROOT) && verilator --binary $(VERILATOR_FLAGS) --Mdir $(BUILD)/tb \
	  -Idv/unit/aclupd --top-module gr_aclupd_tb -o Vtb $(RTL_FILES) $(TB_FILES) \
	  > $(BUILD)/build.log 2>&1 || { tail -n 60 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)/tb
