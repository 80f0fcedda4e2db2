# ECMP update engine unit test

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/nhopupd
SEED  ?= 1

TB_FILES  := dv/unit/nhop_upd/gr_nhop_upd_tb.vlt -f dv/unit/nhop_upd/gr_nhop_upd_tb.f
RTL_FILES := rtl/pkg/gr_ram_pkg.sv rtl/pkg/gr_pkg.sv rtl/if/gr_cmd_if.sv rtl/if/gr_nhop_wr_if.sv rtl/if/gr_csr_if.sv \
             rtl/prim/gr_ram_or_tree.sv rtl/prim/gr_ram_rf_group.sv rtl/prim/gr_ram_sp_group.sv \
             rtl/prim/gr_ram_1r1w.sv rtl/prim/gr_ram_sp.sv \
             rtl/nhop/gr_nhop_upd_members.sv rtl/nhop/gr_nhop_upd.sv
SOURCES   := $(addprefix $(ROOT)/,$(RTL_FILES)) $(wildcard $(ROOT)/dv/unit/nhop_upd/*) \
             $(ROOT)/dv/chk/gr_nhop_upd_chk.sv

VERILATOR_FLAGS := --timing --assert -Wall --x-assign unique --x-initial unique -j 4

.PHONY: test lint clean

test: $(BUILD)/tb/Vtb
	cd $(BUILD) && ./tb/Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED)

$(BUILD)/tb/Vtb: $(SOURCES)
	cd $(ROOT) && verilator --binary $(VERILATOR_FLAGS) --Mdir $(BUILD)/tb \
	  --top-module gr_nhop_upd_tb -o Vtb $(TB_FILES)

lint:
	cd $(ROOT) && verilator --lint-only $(VERILATOR_FLAGS) --top-module gr_nhop_upd_tb $(TB_FILES)
	cd $(ROOT) && slang --allow-toplevel-iface-ports --top gr_nhop_upd $(RTL_FILES) dv/chk/gr_nhop_upd_chk.sv
	cd $(ROOT) && slang --allow-toplevel-iface-ports -DGR_FORMAL_CFG --top gr_nhop_upd $(RTL_FILES) dv/chk/gr_nhop_upd_chk.sv
	cd $(ROOT) && slang --top gr_nhop_upd_tb $$(cat dv/unit/nhop_upd/gr_nhop_upd_tb.f)

clean:
	rm -rf $(BUILD)/tb
