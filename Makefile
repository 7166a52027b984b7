# Abony-MXU

BUILDS    ?= server edge small
BUILD_DIR ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
export TMPDIR ?= /tmp

.PHONY: all lint elab test long perf mutants model clean

all: lint elab test

# One target per build, so that make -j checks the builds side by side
LINT_BUILDS := $(addprefix lint-,$(BUILDS))
ELAB_BUILDS := $(addprefix elab-,$(BUILDS))
.PHONY: $(LINT_BUILDS) $(ELAB_BUILDS)

lint: $(LINT_BUILDS)
	@echo "lint: clean"

$(LINT_BUILDS): lint-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall rtl/lint/abx.vlt -f rtl/abx_$*.f --top-module abx_top
	@echo "lint: slang $*"
	@$(SLANG) -q -f rtl/abx_$*.f --top abx_top

elab: $(ELAB_BUILDS)
	@echo "elab: clean"

$(ELAB_BUILDS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab/$*
	@echo "elab: yosys $*"
	@ABX_BUILD=$* ABX_OUT=$(BUILD_DIR)/elab/$* $(YOSYS) -q -l $(BUILD_DIR)/elab/$*/yosys.log -c syn/elab.tcl

test:
	@dv/regress.sh -g test $(BUILD_DIR)/test

# Long seeds, the used.idx wrap and other runs too slow for CI
long:
	@dv/regress.sh -g long $(BUILD_DIR)/long

# Performance targets on the server build
perf:
	@dv/regress.sh -g perf $(BUILD_DIR)/perf

mutants:
	@dv/mutants/run.sh -j $(or $(MUTANT_JOBS),2) -o $(BUILD_DIR)/mutants

-include model/model.mk

clean:
	rm -rf $(BUILD_DIR)
