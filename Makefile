# ============================================================================
# Makefile : lint, elaboration, tests and tool runs
# ============================================================================

SHELL      := /bin/bash
.SHELLFLAGS := -o pipefail -c
export TMPDIR := /tmp

BUILD      ?= build
JOBS       ?= $(shell nproc)
PYTHON     ?= python3
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
SBY        ?= sby

CONFIGS    := 16_12 8_12 4_12 2_12 16_10 16_14 2_14
# The case names are listed once, when first used, and the listing's exit status follows them, because $(shell)
# drops it. A failed or empty listing stops every recipe that runs the cases.
TOP_LISTING = $(eval TOP_LISTING := $$(shell $(PYTHON) dv/model/gen.py --list; echo listing_status=$$$$?))$(TOP_LISTING)
TOP_CASES   = $(filter-out listing_status=%,$(TOP_LISTING))
TOP_LISTED  = $(if $(filter listing_status=0,$(TOP_LISTING)),,$(error gen.py --list failed))$(if $(TOP_CASES),,$(error gen.py --list gave no case))
UNIT_CAPTURE_CONFIGS := 4_12 16_12 2_12
UNIT_REGS_CONFIGS    := 16_12 4_12 2_12 2_14
UNIT_DP_CONFIGS      := 16_12 8_12 4_12 2_12 16_10 16_14 2_14
UNIT_CORR_CONFIGS    := 16_12 8_12 4_12 2_12 16_14
UNIT_SOLVER_CONFIGS  := 16_12 8_12 4_12 2_12
UNIT_OG_CONFIGS      := 16_12 8_12 4_12 2_12 16_14
UNIT_SUPV_CONFIGS    := 16_12 4_12

m_of = $(word 1,$(subst _, ,$(1)))
n_of = $(word 2,$(subst _, ,$(1)))

RTL_LIST   := rtl/skw.f
RTL_FILES  := $(shell sed -e 's/\#.*//' $(RTL_LIST))
VLT_WAIVE  := rtl/skw_lint.vlt
VFLAGS_SIM := --binary --timing --assert -Wall -Wno-fatal -Werror-USERFATAL --x-initial unique --x-assign unique \
              -CFLAGS -O1 --output-split 4000 --output-split-cfuncs 1000 -j $(JOBS)
# the top-level testbench is built once with coverage, for make test and make coverage
COV_VLT    := dv/coverage/skw_coverage.vlt
VFLAGS_COV := --coverage-line --coverage-user $(COV_VLT)

.PHONY: all ci lint elab test formal mutants mutants-draw mutants-equiv coverage filters synth targets decision unit-cells clean FORCE
.DELETE_ON_ERROR:
.SECONDARY:

all: lint elab test

ci: lint elab formal test mutants coverage

# ============================================================================
# Lint
# ============================================================================
lint: $(foreach c,$(CONFIGS),$(BUILD)/lint/$(c).ok)

$(BUILD)/lint/%.ok: $(RTL_FILES) $(RTL_LIST) $(VLT_WAIVE)
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall -Irtl $(VLT_WAIVE) -f $(RTL_LIST) --top-module skw_top \
	  -GM=$(call m_of,$*) -GN=$(call n_of,$*) > $(@D)/$*.verilator.txt 2>&1 \
	  || { cat $(@D)/$*.verilator.txt; exit 1; }
	$(SLANG) -q -f $(RTL_LIST) --top skw_top -G M=$(call m_of,$*) -G N=$(call n_of,$*) \
	  > $(@D)/$*.slang.txt 2>&1 || { cat $(@D)/$*.slang.txt; exit 1; }
	@touch $@
	@echo "lint $*: clean"

# ============================================================================
# Elaboration
# ============================================================================
elab: $(foreach c,$(CONFIGS),$(BUILD)/elab/$(c).ok)

$(BUILD)/elab/%.ok: $(RTL_FILES) $(RTL_LIST) syn/elab.tcl
	@mkdir -p $(@D)
	SKW_RTL_LIST=$(RTL_LIST) SKW_M=$(call m_of,$*) SKW_N=$(call n_of,$*) \
	  $(YOSYS) -q -l $(@D)/$*.log -c syn/elab.tcl > /dev/null || { tail -30 $(@D)/$*.log; exit 1; }
	@touch $@
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# ============================================================================
# Tests
# ============================================================================
RESULTS := $(BUILD)/results

PY_TESTS := filters model float_model float_package
py_res = $(RESULTS)/py_$(1).res

UNIT_RES := $(foreach c,$(UNIT_CAPTURE_CONFIGS),$(RESULTS)/capture_$(c).res) \
            $(foreach c,$(UNIT_REGS_CONFIGS),$(RESULTS)/regs_$(c).res) \
            $(foreach c,$(UNIT_DP_CONFIGS),$(RESULTS)/datapath_$(c).res) \
            $(foreach c,$(UNIT_CORR_CONFIGS),$(RESULTS)/corr_$(c).res) \
            $(foreach c,$(UNIT_SOLVER_CONFIGS),$(RESULTS)/solver_$(c).res) \
            $(foreach c,$(UNIT_OG_CONFIGS),$(RESULTS)/og_$(c).res) \
            $(foreach c,$(UNIT_SUPV_CONFIGS),$(RESULTS)/supervisor_$(c).res)

# every result that the run must leave, so a missing one fails
TEST_NAMES = $(foreach t,$(PY_TESTS),py_$(t)) $(basename $(notdir $(UNIT_RES))) \
             $(foreach c,$(CONFIGS),$(foreach k,$(TOP_CASES),top_$(c)_$(k)))

test: test-py test-unit test-top
	$(TOP_LISTED)
	@$(PYTHON) scripts/summarize.py $(RESULTS) dv/tests/known_issues.txt --expect $(TEST_NAMES)

test-py: $(foreach t,$(PY_TESTS),$(call py_res,$(t)))
test-unit: $(UNIT_RES)
test-top: $(foreach c,$(CONFIGS),$(RESULTS)/top_$(c).done)

# each Python check is one script run
PY_CMD_filters       := dv/tests/test_filters.py
PY_CMD_model         := dv/model/test_model.py
PY_CMD_float_model   := dv/tests/test_float_model.py --group model
PY_CMD_float_package := dv/tests/test_float_model.py --group package

$(RESULTS)/py_%.res: FORCE
	$(if $(PY_CMD_$*),,$(error no Python check is named py_$*))
	@mkdir -p $(@D)
	@$(PYTHON) $(PY_CMD_$*) > $(RESULTS)/py_$*.txt 2>&1; \
	  scripts/result.sh $$? py_$* $(RESULTS)/py_$*.txt > $@

# a unit result is named unit_M_N and runs that unit's testbench at M, N
$(UNIT_RES): $(RESULTS)/%.res: FORCE
	@mkdir -p $(@D)
	@dv/unit/$(word 1,$(subst _, ,$*))/run.sh $(BUILD)/unit_$* $(word 2,$(subst _, ,$*)) \
	  $(word 3,$(subst _, ,$*)) > $(RESULTS)/$*.txt 2>&1; scripts/result.sh $$? $* $(RESULTS)/$*.txt > $@

# top level: one testbench build per configuration, every case against the model
$(BUILD)/tb_%/Vskw_tb: $(RTL_FILES) $(RTL_LIST) dv/tb/tb.f $(wildcard dv/tb/*.sv) dv/tb/skw_tb.vlt $(wildcard dv/checkers/*) $(COV_VLT)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_SIM) $(VFLAGS_COV) -Irtl -Idv/tb $(VLT_WAIVE) dv/tb/skw_tb.vlt -f $(RTL_LIST) -f dv/tb/tb.f -f dv/checkers/checkers.f \
	  --top-module skw_tb \
	  -GM=$(call m_of,$*) -GN=$(call n_of,$*) -Mdir $(@D) -o Vskw_tb > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(RESULTS)/top_%.done: $(BUILD)/tb_%/Vskw_tb FORCE
	$(TOP_LISTED)
	@mkdir -p $(@D) $(BUILD)/top_$*
	@M=$(call m_of,$*) N=$(call n_of,$*) BUILD=$(BUILD) RESULTS=$(RESULTS) PYTHON=$(PYTHON) \
	  scripts/run_top.sh $* $(TOP_CASES)
	@touch $@

# ============================================================================
# Formal
# ============================================================================
formal:
	$(MAKE) -C formal BUILD=$(abspath $(BUILD))/formal

# ============================================================================
# Mutants
# ============================================================================
mutants:
	@scripts/run_mutants.sh dv/mutants/mutants.tsv $(BUILD)/mutants

# surviving faults whose reason says they are proved equivalent, on the copies
# that make mutants leaves (outside CI)
mutants-equiv:
	@scripts/equiv_mutants.sh dv/mutants/mutants.tsv $(BUILD)/mutants

# make mutants-draw DRAW="UNIT TEST CONTROL_COUNT DATA_COUNT FILE..."
mutants-draw:
	@test -n "$(DRAW)" || { echo "FAIL mutants-draw needs DRAW=\"UNIT TEST CONTROL_COUNT DATA_COUNT FILE...\""; exit 1; }
	@scripts/draw_mutants.sh dv/mutants/mutants.tsv $(DRAW)

# ============================================================================
# Coverage
# ============================================================================
COVERAGE     := $(BUILD)/coverage
COV_MEASURES := lines branches points

COV_UNITS    := $(foreach c,$(UNIT_REGS_CONFIGS),regs_$(c))

# line, branch and cover-point figures merged over every top-level case at
# every configuration and over the register unit test, from the data files
# that the test runs leave
coverage: $(foreach c,$(CONFIGS),$(RESULTS)/top_$(c).done) $(foreach u,$(COV_UNITS),$(RESULTS)/$(u).res)
	$(TOP_LISTED)
	@rm -rf $(COVERAGE) && mkdir -p $(COVERAGE)/results
	@$(PYTHON) scripts/coverage.py merge --build $(BUILD) --configs "$(CONFIGS)" --cases "$(TOP_CASES)" \
	  --units "$(COV_UNITS)" --out $(COVERAGE) > $(COVERAGE)/merge.txt 2>&1; cat $(COVERAGE)/merge.txt
	@for measure in $(COV_MEASURES); do \
	  $(PYTHON) scripts/coverage.py check $$measure --out $(COVERAGE) --exclusions dv/coverage/exclusions.txt \
	    > $(COVERAGE)/$$measure.txt 2>&1; \
	  scripts/result.sh $$? coverage_$$measure $(COVERAGE)/$$measure.txt > $(COVERAGE)/results/coverage_$$measure.res; \
	  head -n 1 $(COVERAGE)/$$measure.txt; \
	done
	@$(PYTHON) scripts/summarize.py $(COVERAGE)/results dv/tests/known_issues.txt \
	  --expect $(foreach measure,$(COV_MEASURES),coverage_$(measure))

# ============================================================================
# Loop targets at full length (outside CI)
# ============================================================================
TARGETS        := $(BUILD)/targets
TARGET_CONFIGS := 16_12 8_12 2_12

.PHONY: targets-model targets-rtl targets-float

# both parts run even when the first fails
targets:
	@status=0; $(MAKE) --no-print-directory targets-model || status=1; \
	  $(MAKE) --no-print-directory targets-rtl || status=1; exit $$status

# Monte Carlo breadth on the transaction model alone, with the floating-point runs beside it; a run fails when it
# crashes or times out, and a missed target fails its own result line
targets-model:
	@$(PYTHON) scripts/run_targets.py --model --build $(BUILD) --out $(TARGETS)/model --jobs $(JOBS) --python $(PYTHON)
	@$(PYTHON) scripts/summarize.py $(TARGETS)/model dv/tests/known_issues.txt

# parts and tones of the subset on the RTL; a run fails when it crashes, times out or is not bit-exact, and a missed
# target fails its own result line
targets-rtl: $(foreach c,$(TARGET_CONFIGS),$(BUILD)/tb_$(c)/Vskw_tb)
	@$(PYTHON) scripts/run_targets.py --build $(BUILD) --out $(TARGETS)/rtl --jobs $(JOBS) --python $(PYTHON)
	@$(PYTHON) scripts/summarize.py $(TARGETS)/rtl dv/tests/known_issues.txt

# the floating-point model's own checks at full length, the stationary-tone and C2 studies included; the result
# line is the script's summary, which names every failed check, and a run that ends without it fails on its own line
targets-float:
	@mkdir -p $(TARGETS)/float
	@$(PYTHON) dv/tests/test_float_model.py --group model --long --jobs $(JOBS) --name targets_float 2>&1 \
	  | tee $(TARGETS)/float/targets_float.txt; status=$${PIPESTATUS[0]}; \
	  summary=$$(grep -x 'FAIL targets_float failures: .*' $(TARGETS)/float/targets_float.txt); \
	  if [ "$$status" -ne 0 ] && [ -n "$$summary" ]; then echo "$$summary"; \
	  else scripts/result.sh $$status targets_float $(TARGETS)/float/targets_float.txt; fi \
	  > $(TARGETS)/float/targets_float.res
	@$(PYTHON) scripts/summarize.py $(TARGETS)/float dv/tests/known_issues.txt --expect targets_float

# ============================================================================
# Decision table of the skip schedule and guard, outside CI
# ============================================================================
DECISION := $(BUILD)/decision

# a crashed run fails the target, a missed criterion is a figure of the table
decision:
	@mkdir -p $(DECISION)
	$(PYTHON) dv/model/decision_table.py --out $(DECISION) --jobs $(JOBS)

.PHONY: decision-aligned

# the same table with the design review's rows near the aligned frequencies added; it shares the cache of make decision,
# so after that target only the added rows run
decision-aligned:
	@mkdir -p $(DECISION)
	$(PYTHON) dv/model/decision_table.py --aligned --out $(DECISION) --jobs $(JOBS)

# ============================================================================
# Filters
# ============================================================================
# The solver comes with SciPy, and another release of it may pick other taps among equally good ones
filters:
	$(PYTHON) -m pip install --quiet numpy scipy==1.17.1
	$(PYTHON) scripts/design_filters.py --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

FORCE:

# ============================================================================
# Synthesis
# ============================================================================
SYN_CONFIGS ?= 2_12
FLOW_HOME   ?= /opt/orfs/flow

synth: $(foreach c,$(SYN_CONFIGS),$(BUILD)/synth_$(c)/done)

$(BUILD)/synth_%/flow.done: $(RTL_FILES) syn/flow.mk syn/config.mk syn/constraint.sdc syn/keep_units.tcl
	@mkdir -p $(@D)
	cd $(@D) && SKW_M=$(call m_of,$*) SKW_N=$(call n_of,$*) SKW_SYN_DIR=$(abspath syn) \
	  SKW_RTL_FILES="$(addprefix $(abspath .)/,$(filter %.sv,$(RTL_FILES)))" \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(@D)) NUM_CORES=$(JOBS) floorplan > flow.log 2>&1 \
	  || { tail -30 $(@D)/flow.log; exit 1; }
	@touch $@

# cells per unit, slack by path class and the ten worst setup end points
$(BUILD)/synth_%/done: $(BUILD)/synth_%/flow.done syn/report_timing.tcl scripts/synth_report.py
	@FLOW_HOME=$(FLOW_HOME) $(PYTHON) scripts/synth_report.py $(@D) | tee $(@D)/report.txt
	@touch $@

# generic cell count of each unit synthesized alone
UNIT_CELLS_CONFIG ?= 16_12

unit-cells:
	@mkdir -p $(BUILD)/unit_cells
	SKW_RTL_LIST=$(RTL_LIST) SKW_M=$(call m_of,$(UNIT_CELLS_CONFIG)) SKW_N=$(call n_of,$(UNIT_CELLS_CONFIG)) \
	  SKW_STAT=$(BUILD)/unit_cells/$(UNIT_CELLS_CONFIG).txt \
	  $(YOSYS) -q -l $(BUILD)/unit_cells/$(UNIT_CELLS_CONFIG).log -c syn/unit_cells.tcl > /dev/null
	@cat $(BUILD)/unit_cells/$(UNIT_CELLS_CONFIG).txt

# ============================================================================
# Place and route, unit by unit
# ============================================================================
PNR_CONFIG ?= 2_12

# units of skw_top, smallest first
PNR_UNITS  ?= skw_output skw_coef_banks skw_capture skw_sched skw_corr_bank skw_regfile skw_supervisor \
              skw_solver skw_coef_store skw_coarse_corr skw_og_cal skw_fine_corr
PNR_BUILD  := $(BUILD)/pnr_$(PNR_CONFIG)
PNR_FLOW    = SKW_UNIT=$* SKW_M=$(call m_of,$(PNR_CONFIG)) SKW_N=$(call n_of,$(PNR_CONFIG)) \
              SKW_PNR_DIR=$(abspath syn/pnr) SKW_RTL_FILES="$(addprefix $(abspath .)/,$(filter %.sv,$(RTL_FILES)))" \
              $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
              WORK_HOME=$(abspath $(@D)) NUM_CORES=$(JOBS)

.PHONY: pnr pnr-block
.NOTPARALLEL: pnr

# every unit and the block are reported, and any without a PASS line fails
# the target
pnr: $(foreach u,$(PNR_UNITS),$(PNR_BUILD)/$(u)/result.txt) $(BUILD)/synth_$(PNR_CONFIG)/flow.done \
     $(PNR_BUILD)/skw_top/result.txt
	@status=0; for f in $(filter %/result.txt,$^); do cat $$f; grep -q ": PASS" $$f || status=1; done; \
	  exit $$status

$(PNR_BUILD)/%/flow.status: $(RTL_FILES) syn/flow.mk syn/pnr/config.mk syn/pnr/constraint.sdc syn/pnr/repair.tcl
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "pnr $*: flow started $$(date +%T)"
	@cd $(@D) && { $(PNR_FLOW) finish > flow.log 2>&1; echo $$? > flow.status.new; }
	@mv $@.new $@

$(PNR_BUILD)/%/result.txt: $(PNR_BUILD)/%/flow.status syn/pnr/report.tcl syn/pnr/checks.tcl syn/pnr/pnr_report.py
	@cd $(@D) && if [ "$$(cat flow.status)" = 0 ]; then \
	  $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/report.tcl) > report.log 2>&1; fi; true
	@$(PYTHON) syn/pnr/pnr_report.py $(@D) > $@; cat $@

# The block is timed from the routed units with the connections of the
# synthesized top, which make synth leaves. It reads the unit layouts as they
# stand, so it never starts a unit flow and is always run again.
PNR_SYNTH_RESULTS = $(BUILD)/synth_$(PNR_CONFIG)/results/asap7/skw_top_m$(call m_of,$(PNR_CONFIG))_n$(call n_of,$(PNR_CONFIG))/base

pnr-block: $(PNR_BUILD)/skw_top/result.txt
	@grep -q ": PASS" $<

$(PNR_BUILD)/skw_top/result.txt: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd $(@D) && SKW_SYNTH_RESULTS=$(abspath $(PNR_SYNTH_RESULTS)) SKW_UNITS="$(PNR_UNITS)" \
	  SKW_BLOCK_TOP=$(abspath $(@D))/skw_top.v TMPDIR=/tmp $(YOSYS) -q -l top.log -c $(abspath syn/pnr/block_top.tcl) \
	  > /dev/null 2>&1 && SKW_M=$(call m_of,$(PNR_CONFIG)) SKW_N=$(call n_of,$(PNR_CONFIG)) SKW_SYN_DIR=$(abspath syn) \
	  SKW_RTL_FILES="$(addprefix $(abspath .)/,$(filter %.sv,$(RTL_FILES)))" SKW_UNITS="$(PNR_UNITS)" \
	  SKW_PNR_BUILD=$(abspath $(PNR_BUILD)) SKW_BLOCK_TOP=$(abspath $(@D))/skw_top.v \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(@D)) \
	  NUM_CORES=$(JOBS) OPENROAD_EXE=$$(command -v sta) run RUN_SCRIPT=$(abspath syn/pnr/block.tcl) \
	  > report.log 2>&1; true
	@$(PYTHON) syn/pnr/pnr_report.py $(@D) --block > $@; cat $@

# ============================================================================
# Netlist checks in Icarus (outside CI)
# ============================================================================
NETLIST_CONFIG   ?= 2_12
NETLIST_CASES    ?= host_load latency_skips
NETLIST_M        := $(call m_of,$(NETLIST_CONFIG))
NETLIST_N        := $(call n_of,$(NETLIST_CONFIG))
NETLIST_SYNTH    := $(BUILD)/synth_$(NETLIST_CONFIG)
NETLIST_FILE     := $(NETLIST_SYNTH)/results/asap7/skw_top_m$(NETLIST_M)_n$(NETLIST_N)/base/1_2_yosys.v
NETLIST_RTL_WORK := $(BUILD)/netlist_rtl_$(NETLIST_CONFIG)
NETLIST_RTL      := $(NETLIST_RTL_WORK)/skw_top_rtl.v

.PHONY: netlist netlist-rtl

# reset from unknown state, then each top-level case, all run even when one fails
netlist: $(NETLIST_FILE)
	@FLOW_HOME=$(FLOW_HOME) PYTHON=$(PYTHON) dv/netlist/run.sh $(NETLIST_FILE) $(BUILD)/netlist_$(NETLIST_CONFIG) \
	  $(NETLIST_M) $(NETLIST_N) $(NETLIST_CASES)

# The same testbench on the elaborated RTL, which needs no synthesis. Its
# flip-flops are behavioural and resolve unknown values as the RTL does, so
# it checks the testbench and not the reset of the netlist.
netlist-rtl: $(NETLIST_RTL)
	@FLOW_HOME=$(FLOW_HOME) PYTHON=$(PYTHON) dv/netlist/run.sh $(NETLIST_RTL) $(NETLIST_RTL_WORK) \
	  $(NETLIST_M) $(NETLIST_N) $(NETLIST_CASES)

$(NETLIST_RTL): $(RTL_FILES) $(RTL_LIST) syn/rtl_netlist.tcl
	@mkdir -p $(@D)
	@SKW_RTL_LIST=$(RTL_LIST) SKW_M=$(NETLIST_M) SKW_N=$(NETLIST_N) SKW_NETLIST=$@ \
	  $(YOSYS) -q -l $(@D)/yosys.log -c syn/rtl_netlist.tcl > /dev/null || { tail -30 $(@D)/yosys.log; exit 1; }

# the stock synthesis step alone, into the folder that make synth uses, so
# either target reuses the netlist of the other
$(NETLIST_FILE): $(RTL_FILES) syn/flow.mk syn/config.mk syn/constraint.sdc syn/keep_units.tcl
	@mkdir -p $(NETLIST_SYNTH)
	@start=$$(date +%s); cd $(NETLIST_SYNTH) && SKW_M=$(NETLIST_M) SKW_N=$(NETLIST_N) SKW_SYN_DIR=$(abspath syn) \
	  SKW_RTL_FILES="$(addprefix $(abspath .)/,$(filter %.sv,$(RTL_FILES)))" \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(NETLIST_SYNTH)) NUM_CORES=$(JOBS) synth > netlist_synth.log 2>&1 \
	  || { tail -30 netlist_synth.log; echo "FAIL netlist synthesis"; exit 1; }; \
	  echo "netlist: synthesis $$(($$(date +%s) - start)) s"
	@test -s $@ || { echo "FAIL netlist $@ not written"; exit 1; }
