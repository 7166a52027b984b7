# Abony-MXU

BUILDS    ?= server edge small
BUILD_DIR ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
OPENROAD  ?= openroad
STA       ?= sta
SBY       ?= sby
export TMPDIR ?= /tmp

.PHONY: all lint elab test long perf mutants synth formal campaign model clean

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

# Line, branch and cover-point coverage of the RTL on the small build.
# COVERAGE_ARGS="-u DIR" reads the top-level tests that suite top_small of make
# test ran into DIR instead of running them again, and "-U DIR" reads the unit
# testbenches that the unit suites of make test ran into DIR with ABX_COV_BUILD.
.PHONY: coverage
coverage:
	@dv/cov/run.sh -j $(or $(COVERAGE_JOBS),2) $(COVERAGE_ARGS) $(BUILD_DIR)/coverage

# MUTANT_ROWS picks rows of the table; every row's line is checked either way
mutants:
	@mkdir -p $(BUILD_DIR)
	@dv/mutants/run.sh -c -o $(BUILD_DIR)/mutants > $(BUILD_DIR)/mutants-lines.log || { cat $(BUILD_DIR)/mutants-lines.log; echo "0 passed, 1 failed"; exit 1; }
	@dv/mutants/run.sh -j $(or $(MUTANT_JOBS),2) -T $(or $(MUTANT_LIMIT),1800) -o $(BUILD_DIR)/mutants $(addprefix -i ,$(MUTANT_ROWS))

# Synthesis on ASAP7 and timing at the slow corner, BUILD=server|edge. The
# shared modules, each unit and the top are synthesized in runs of their own
# and joined into one netlist. A part is run again only when a source has
# changed or its run did not finish. Each unit is buffered and timed on its
# own, with the port delays of the SDC at its boundary, and then the buffered
# units are timed together.
BUILD     ?= server
SYN_OUT   := $(BUILD_DIR)/synth/$(BUILD)
SYN_UNITS := csr ras ring cmpl seq rdma wdma spad feed array acc post
SYN_PARTS := shared top $(addprefix abx_,$(SYN_UNITS))
SYN_SOURCES := $(shell cat rtl/abx_common.f) syn/synth.tcl syn/synth_steps.tcl syn/asap7.tcl syn/abx_ram_sp.sv \
               syn/abx_ram_1r1w.sv syn/abx_ram_lib.txt syn/abx_ram_map.v

.PHONY: sta sta-none sta-top
synth: $(foreach part,$(SYN_PARTS),$(SYN_OUT)/parts/$(part).v)
	@cat $^ > $(SYN_OUT)/abx_top.v
	@for unit in $(SYN_UNITS); do echo "u_$$unit abx_$$unit"; done > $(SYN_OUT)/units.txt
	@$(MAKE) --no-print-directory sta BUILD=$(BUILD)

$(SYN_OUT)/parts/%.v: $(SYN_SOURCES)
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must point to OpenROAD-flow-scripts/flow"; exit 1; }
	@mkdir -p $(@D)
	@echo "synth: yosys $(BUILD) $*"
	@ABX_BUILD=$(BUILD) ABX_OUT=$(SYN_OUT) ABX_PART=$* ABX_UNITS="$(addprefix abx_,$(SYN_UNITS))" \
	  FLOW_HOME=$(FLOW_HOME) $(YOSYS) -q -l $(@D)/$*.log -c syn/synth.tcl

# Time an existing netlist at the slow corner, BUILD=server|edge. Each
# repeated module (every plain module of the shared part) is buffered and
# timed alone and leaves a timing model. Each unit is then buffered and timed
# whole, with the repeated modules inside it as their models and the port
# delays of the constraints at its boundary. Last, the buffered units are
# timed together with the port delays at the top ports only. Every run
# reports the setup and hold slack of the paths from the reset input. A run
# that fails leaves its unit not timed, and the table then fails, as it does
# on a reset slack that is negative or missing. UNITS="u_seq
# abx_acc_lane top" picks some runs and reuses the models already written.
# STA_JOBS runs that many units side by side.
STA_JOBS   ?= 1
STA_BLOCKS  = $(shell sed -n 's/^module \(abx_[a-z0-9_]*\)[^a-z0-9_].*/\1/p' $(SYN_OUT)/parts/shared.v 2>/dev/null)
STA_UNITS   = $(addprefix u_,$(SYN_UNITS))
sta_pick    = $(if $(UNITS),$(filter $(UNITS),$(1)),$(1))
STA_RUN     = ABX_OUT=$(SYN_OUT) FLOW_HOME=$(FLOW_HOME) $(OPENROAD) -no_splash -exit syn/sta.tcl

sta:
	@test -n "$(FLOW_HOME)" || { echo "sta: FLOW_HOME must point to OpenROAD-flow-scripts/flow"; exit 1; }
	@test -n "$(STA_BLOCKS)" || { echo "sta: no shared part in $(SYN_OUT)/parts"; exit 1; }
	@mkdir -p $(SYN_OUT)/timing
	@$(MAKE) --no-print-directory -j $(STA_JOBS) BUILD=$(BUILD) sta-none \
	  $(addprefix sta-block-,$(call sta_pick,$(STA_BLOCKS)))
	@$(MAKE) --no-print-directory -j $(STA_JOBS) BUILD=$(BUILD) sta-none \
	  $(addprefix sta-unit-,$(call sta_pick,$(STA_UNITS)))
	@$(if $(call sta_pick,top),$(MAKE) --no-print-directory BUILD=$(BUILD) sta-top)
	@python3 syn/report.py $(SYN_OUT) $(STA_BLOCKS)

sta-none:
	@true

sta-block-%:
	@echo "sta: $(BUILD) $*"
	@rm -f $(SYN_OUT)/timing/$*.txt $(SYN_OUT)/timing/$*.lib
	@ABX_UNIT=$* ABX_MODULE=$* ABX_NETLIST=$(SYN_OUT)/parts/shared.v ABX_MODEL=1 \
	  $(STA_RUN) > $(SYN_OUT)/timing/$*.log 2>&1 \
	  || { tail -5 $(SYN_OUT)/timing/$*.log; rm -f $(SYN_OUT)/timing/$*.txt $(SYN_OUT)/timing/$*.lib; }
	@grep "^sta: .* worst slack" $(SYN_OUT)/timing/$*.log || true

sta-unit-%:
	@echo "sta: $(BUILD) $*"
	@rm -f $(SYN_OUT)/timing/$*.txt $(SYN_OUT)/timing/$*.v
	@ABX_UNIT=$* ABX_MODULE=abx_$(*:u_%=%) ABX_NETLIST=$(SYN_OUT)/parts/abx_$(*:u_%=%).v \
	  ABX_MODELS="$(STA_BLOCKS)" $(STA_RUN) > $(SYN_OUT)/timing/$*.log 2>&1 \
	  || { tail -5 $(SYN_OUT)/timing/$*.log; rm -f $(SYN_OUT)/timing/$*.txt $(SYN_OUT)/timing/$*.v; }
	@grep "^sta: .* worst slack" $(SYN_OUT)/timing/$*.log || true

sta-top:
	@echo "sta: $(BUILD) whole design"
	@rm -f $(SYN_OUT)/timing/top.txt
	@ABX_OUT=$(SYN_OUT) ABX_MODELS="$(STA_BLOCKS)" $(STA) -no_splash -exit syn/sta_top.tcl \
	  > $(SYN_OUT)/timing/top.log 2>&1 || { tail -5 $(SYN_OUT)/timing/top.log; rm -f $(SYN_OUT)/timing/top.txt; }
	@grep "^sta: whole design worst" $(SYN_OUT)/timing/top.log || true

# Layout of each unit with the OpenROAD flow on ASAP7, outside CI. Every unit
# is laid out alone from one config and one SDC, at the sizes of the layout
# build (ABX_BUILD_PNR in the parameter package) or, for the units that
# pnr/config.mk lists as reduced, at those of ABX_BUILD_PNR_MIN. pnr/run.sh
# skips a unit whose inputs are those of its last finished run. Then
# pnr-check reads the reports. PNR_UNITS picks units, PNR_CORES sets the
# flow's threads.
PNR_UNITS ?= $(SYN_UNITS)
PNR_CORES ?= $(shell nproc)
PNR_OUT   := $(abspath $(BUILD_DIR))/pnr

.PHONY: pnr pnr-check gl
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must point to OpenROAD-flow-scripts/flow"; exit 1; }
	@mkdir -p $(PNR_OUT)
	@for unit in $(PNR_UNITS); do pnr/run.sh $$unit $(PNR_OUT) $(PNR_CORES); done
	@$(MAKE) --no-print-directory pnr-check

pnr-check:
	@python3 pnr/check.py $(PNR_OUT) $(PNR_UNITS)

# Gate-level check in Icarus with the platform's cell models. The gate-level
# build (ABX_BUILD_GL) is synthesized in one run with its RAM wrappers left as
# behavioural arrays, then simulated from the unknown state: reset, the control
# outputs, and one INT8 job against the reference model.
GL_OUT     := $(abspath $(BUILD_DIR))/gl
GL_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_SOURCES := $(shell cat rtl/abx_common.f) syn/gl_synth.tcl syn/synth_steps.tcl syn/gl_reset_map.v syn/asap7.tcl \
              syn/abx_ram_sp.sv syn/abx_ram_1r1w.sv
GL_CYCLES  ?= 20000
IVERILOG   ?= iverilog
VVP        ?= vvp

gl: $(GL_OUT)/syn/abx_top.v
	@test -n "$(FLOW_HOME)" || { echo "gl: FLOW_HOME must point to OpenROAD-flow-scripts/flow"; exit 1; }
	@mkdir -p $(GL_OUT)
	@grep "^gl_synth: cells" $(GL_OUT)/syn/cells.txt
	@echo "gl: job image from the reference model"
	@gcc -std=c99 -O2 -Wall -Wextra -pedantic -Werror -Idv/model dv/gl/abx_gl_job.c \
	  dv/model/abx_model.c dv/model/abx_model_job.c -lm -o $(GL_OUT)/abx_gl_job
	@$(GL_OUT)/abx_gl_job $(GL_OUT)/image.hex $(GL_OUT)/expect.hex $(GL_OUT)/checks.txt
	@echo "gl: icarus build of the netlist"
	@$(IVERILOG) -g2012 -o $(GL_OUT)/abx_gl_tb.vvp -s abx_gl_tb dv/gl/abx_gl_tb.sv \
	  $(GL_OUT)/syn/abx_top.v $(GL_CELLS) > $(GL_OUT)/build.log 2>&1 || { tail -20 $(GL_OUT)/build.log; exit 1; }
	@echo "gl: running"
	@$(VVP) -n $(GL_OUT)/abx_gl_tb.vvp +image=$(GL_OUT)/image.hex +expect=$(GL_OUT)/expect.hex \
	  +checks=$(GL_OUT)/checks.txt +cycles=$(GL_CYCLES) | tee $(GL_OUT)/run.log
	@grep -q "^PASS abx_gl_tb" $(GL_OUT)/run.log

$(GL_OUT)/syn/abx_top.v: $(GL_SOURCES)
	@test -n "$(FLOW_HOME)" || { echo "gl: FLOW_HOME must point to OpenROAD-flow-scripts/flow"; exit 1; }
	@mkdir -p $(@D)
	@echo "gl: yosys of the gate-level build"
	@ABX_OUT=$(@D) FLOW_HOME=$(FLOW_HOME) $(YOSYS) -q -l $(@D)/yosys.log -c syn/gl_synth.tcl

# SymbiYosys proofs, then a random run of every harness in Verilator with its
# concurrent assertions. Run with -j 2 or more to take the tasks in parallel.
# The walker's age task assumes what its prove task proves, so both must pass.
FV_TASKS := abx_fv_walk.prove abx_fv_cmpl.prove abx_fv_cmpl_queue.prove abx_fv_ras.prove \
            abx_fv_walk.age
FV_SIMS  := abx_fv_cmpl_queue abx_fv_cmpl abx_fv_ras abx_fv_walk
FV_OUT   := $(BUILD_DIR)/formal

formal: $(addprefix fv-,$(FV_TASKS)) $(addprefix fvsim-,$(FV_SIMS))
	@echo "formal: every proof passed and every harness ran clean"

fv-abx_fv_walk.age: fv-abx_fv_walk.prove

fv-%:
	@mkdir -p $(FV_OUT)
	@echo "formal: $(basename $*) $(subst .,,$(suffix $*))"
	@$(SBY) -f formal/$(basename $*).sby --prefix $(FV_OUT)/$(basename $*) $(subst .,,$(suffix $*)) \
	  > $(FV_OUT)/$*.log 2>&1 || { tail -5 $(FV_OUT)/$*.log; exit 1; }
	@grep -h "DONE" $(FV_OUT)/$*.log

fvsim-%:
	@mkdir -p $(FV_OUT)/sim
	@echo "formal: verilator run of $*"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 $(ABX_VFLAGS) \
	  --Mdir $(FV_OUT)/sim/$* -f formal/$*.f formal/abx_fv_tb.sv --top-module abx_fv_tb \
	  +define+FV_TOP=$* +define+FV_CHOICE=abx_fv_pkg::$(FV_CHOICE_$*) -o $* \
	  > $(FV_OUT)/sim/$*.build.log 2>&1 || { tail -20 $(FV_OUT)/sim/$*.build.log; exit 1; }
	@$(FV_OUT)/sim/$*/$* +cycles=200000 +seed=1 > $(FV_OUT)/sim/$*.log 2>&1 \
	  || { tail -20 $(FV_OUT)/sim/$*.log; exit 1; }
	@! grep -q "%Error\|%Warning\|Assertion failed" $(FV_OUT)/sim/$*.log || { tail -20 $(FV_OUT)/sim/$*.log; exit 1; }
	@grep -q "^DONE" $(FV_OUT)/sim/$*.log || { tail -20 $(FV_OUT)/sim/$*.log; exit 1; }
	@grep -h "events:" $(FV_OUT)/sim/$*.log || true

FV_CHOICE_abx_fv_cmpl       := cmpl_choice_t
FV_CHOICE_abx_fv_cmpl_queue := queue_choice_t
FV_CHOICE_abx_fv_ras        := ras_choice_t
FV_CHOICE_abx_fv_walk       := walk_choice_t

# Register upset campaign on the server build, outside CI
campaign:
	@dv/fault/campaign.sh -b server -n $(or $(UPSETS),2000) -j $(or $(CAMPAIGN_JOBS),2) $(BUILD_DIR)/campaign/server

-include model/model.mk

clean:
	rm -rf $(BUILD_DIR)
