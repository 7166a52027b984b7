# Abony-MXU

BUILDS    ?= server edge small
BUILD_DIR ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
export TMPDIR ?= /tmp

.PHONY: all lint elab test model campaign clean

all: lint elab test

lint:
	@for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/abx.vlt -f rtl/abx_$$b.f --top-module abx_top || exit 1; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q -f rtl/abx_$$b.f --top abx_top || exit 1; \
	done
	@echo "lint: clean"

elab:
	@for b in $(BUILDS); do \
	  mkdir -p $(BUILD_DIR)/elab/$$b; \
	  echo "elab: yosys $$b"; \
	  ABX_BUILD=$$b ABX_OUT=$(BUILD_DIR)/elab/$$b $(YOSYS) -q -l $(BUILD_DIR)/elab/$$b/yosys.log -c syn/elab.tcl || exit 1; \
	done

test:
	@dv/regress.sh $(BUILD_DIR)/test

# Register upset campaign on the server build, outside CI
campaign:
	@dv/fault/campaign.sh -b server -n $(or $(UPSETS),2000) -j $(or $(CAMPAIGN_JOBS),2) $(BUILD_DIR)/campaign/server

-include model/model.mk

clean:
	rm -rf $(BUILD_DIR)
