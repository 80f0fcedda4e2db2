# Grenoble-FIB build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 4
VERILATOR ?= verilator
ROUTE_F := rtl/gr_fib_route.f
RUMUR_CFLAGS := -O2 -mcx16

.PHONY: all ci lint elab test model encoding clean

all: lint elab test

ci: lint elab test

# Verilator -Wall and slang on each shipped build
lint:
	@echo "lint: verilator route build"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(ROUTE_F) --top-module gr_fib -GACL_EN=0
	@echo "lint: slang route build"
	slang -q -f $(ROUTE_F) --top gr_fib -G ACL_EN=0
	@echo "lint: slang formal parameter set"
	slang -q -DGR_FORMAL_CFG -f $(ROUTE_F) --top gr_fib
	@echo "lint: passed"

# Latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys > /dev/null
	@grep -E "Found and reported 0 problems" $(BUILD)/elab/yosys.log
	@echo "elab: passed"

# Protocol models, outside CI
model:
	@mkdir -p $(BUILD)/model
	@set -e; \
	run() { \
	  name=$$1; src=$$2; expect=$$3; \
	  rumur $$src --output $(BUILD)/model/$$name.c >/dev/null; \
	  gcc $(RUMUR_CFLAGS) -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  if timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.out 2>&1; then got=pass; else got=fail; fi; \
	  grep -q "No error found" $(BUILD)/model/$$name.out && found=none || found=error; \
	  echo "model $$name: $$(grep -E 'error\(s\) found|No error found' $(BUILD)/model/$$name.out | tr -d '\t'), expected $$expect"; \
	  if [ "$$expect" = none ] && [ "$$found" != none ]; then exit 1; fi; \
	  if [ "$$expect" = error ] && [ "$$found" != error ]; then exit 1; fi; \
	}; \
	run update_protocol model/update_protocol.m none; \
	sed -e 's/SPLIT_PUBLISH: false/SPLIT_PUBLISH: true/' model/update_protocol.m > $(BUILD)/model/split_publish.m; \
	run split_publish $(BUILD)/model/split_publish.m error; \
	sed -e 's/LIMBO_TAG_CHECK: true/LIMBO_TAG_CHECK: false/' model/update_protocol.m > $(BUILD)/model/no_limbo_tag.m; \
	run no_limbo_tag $(BUILD)/model/no_limbo_tag.m error; \
	run lookup_pipeline model/lookup_pipeline.m none; \
	sed -e 's/DEFAULT_HOLD: 6;/DEFAULT_HOLD: 0;/' model/lookup_pipeline.m > $(BUILD)/model/no_default_hold.m; \
	run no_default_hold $(BUILD)/model/no_default_hold.m error; \
	sed -e 's/DEFAULT_HOLD: 6;/DEFAULT_HOLD: 2;/' model/lookup_pipeline.m > $(BUILD)/model/short_default_hold.m; \
	run short_default_hold $(BUILD)/model/short_default_hold.m error

# Run-memory budget of the generated full-size table, outside CI
encoding:
	@mkdir -p $(BUILD)/gen
	python3 dv/gen/table.py --seed full_table_a --out $(BUILD)/gen/full_table_a.routes
	python3 dv/gen/encode.py --routes $(BUILD)/gen/full_table_a.routes

clean:
	rm -rf $(BUILD)
