# gr_cmd unit testbench

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/cmd
JOBS  ?= 2

RTL := \
	$(ROOT)/rtl/pkg/gr_ram_pkg.sv $(ROOT)/rtl/pkg/gr_pkg.sv \
	$(ROOT)/rtl/if/gr_cmd_if.sv \
	$(ROOT)/rtl/if/gr_csr_if.sv \
	$(ROOT)/rtl/if/gr_epoch_if.sv \
	$(ROOT)/rtl/if/gr_reg_if.sv \
	$(ROOT)/rtl/prim/gr_fifo.sv \
	$(ROOT)/rtl/prim/gr_skid.sv \
	$(ROOT)/rtl/cmd/gr_cmd_decode.sv \
	$(ROOT)/rtl/cmd/gr_cmd_drain.sv \
	$(ROOT)/rtl/cmd/gr_axil.sv \
	$(ROOT)/rtl/cmd/gr_csr.sv \
	$(ROOT)/rtl/cmd/gr_cmd.sv

TB := \
	$(ROOT)/dv/chk/gr_cmd_chk.sv \
	gr_cmd_tb_engine.sv \
	gr_cmd_tb.sv \
	gr_cmd_tb_dpi.c

# The testbench starts variables from declared values and leaves some fields
# of its records unread, and the shared package carries parameters that this
# unit does not use. The RTL is linted on its own without these waivers.
TB_WAIVERS := -Wno-PROCASSINIT -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM

VERILATOR_FLAGS := --binary --timing --assert -Wall $(TB_WAIVERS) --x-assign unique --x-initial unique -j $(JOBS) \
	--top-module gr_cmd_tb --timescale 1ns/1ps -CFLAGS "-O1 -I$(ROOT)/sw"

RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all test test-route test-acl clean

all: test

$(BUILD)/route/Vgr_cmd_tb: $(RTL) $(TB) $(ROOT)/sw/gr_fib_regs.h
	verilator $(VERILATOR_FLAGS) -GACL_EN=0 --Mdir $(BUILD)/route $(RTL) $(TB)

$(BUILD)/acl/Vgr_cmd_tb: $(RTL) $(TB) $(ROOT)/sw/gr_fib_regs.h
	verilator $(VERILATOR_FLAGS) -GACL_EN=1 --Mdir $(BUILD)/acl $(RTL) $(TB)

test-route: $(BUILD)/route/Vgr_cmd_tb
	$(BUILD)/route/Vgr_cmd_tb $(RUN_FLAGS)

test-acl: $(BUILD)/acl/Vgr_cmd_tb
	$(BUILD)/acl/Vgr_cmd_tb $(RUN_FLAGS)

test: test-route test-acl

clean:
	rm -rf $(BUILD)/route $(BUILD)/acl
