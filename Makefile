# =============================================================================
# Makefile : lint, test, elab, coverage, mutants and sign-off targets
# =============================================================================

# -----------------------------------------------------------------------------
# make ci, and the hook by which a block's include joins it
# -----------------------------------------------------------------------------
# make ci runs one make -j$(JOBS) whose targets are the units of work of every
# check: each test, each coverage build and run, each proof, each mutant, lint
# and elab. No script starts jobs of its own, so no more than JOBS processors
# are busy. A block's include (fdw.mk, dd.mk) joins it by appending to:
#   CI_TEST_RESULTS  result files of its tests, each with a rule that always
#                    writes it; make test counts them in its summary
#   CI_CHECKS        summary targets of checks of its own, such as a coverage
#                    report, whose prerequisites are their units of work
#   CI_DIRS          folders of those checks, emptied before each run
#   CI_FIRST         its longest units of work, which make ci starts first
#   PROOF_TABLE      rows of the table of formal/run.sh, each ended by ';'
# Its mutants are rows of dv/mutants/mutants.tsv, of units listed in
# dv/mutants/enabled.txt. A rule that runs the simulator holds SIM_SLOTS slots around
# the run with $(call slots_take,$(SIM_SLOTS)) and $(slots_give), as fdw.mk
# does, and a Verilator build uses scripts/coverage.sh, whose -j 1 leaves
# Verilator's compiler jobs to this job server.
CI_TEST_RESULTS :=
CI_CHECKS       :=
CI_DIRS         :=
CI_FIRST        :=
PROOF_TABLE     :=

include tools/tools.mk
include fdw.mk
include dd.mk

.DEFAULT_GOAL := all

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c
BUILD       ?= build
PYTHON      ?= python3
SEED        ?= 1
JOBS        ?= $(shell nproc)
# NumPy of the reference models would start a thread per processor (its
# OpenBLAS; OMP_NUM_THREADS is left alone, since nproc obeys it)
export OPENBLAS_NUM_THREADS := 1

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
RTL_F       := rtl/cpr_top.f
CHECK_F     := rtl/check/cpr_check.f
PDK_SRAM    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PDK_CELLS   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_1024x32_c2_bm_bist \
               RM_IHPSG13_2P_1024x16_c2_bm_bist

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_TESTS  := buffer stream remap_ctrl
TOP_TESTS   := $(shell cat dv/tests/top_tests.txt 2>/dev/null | sed -e 's/#.*//' | xargs)
KNOWN_FAIL  := dv/tests/known_failures.txt

.PHONY: all ci lint test elab coverage formal mutants one release synth eq gls pnr model format clean \
        test-summary coverage-report formal-summary mutants-summary
all: lint test elab

# Every check side by side on one job server. Each check prints its own
# summary when its last unit of work ends, and every one runs to the end.
ci:
	@rm -rf $(CI_DIRS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(CI_FIRST) $(CI_CHECKS)

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on every shipped build
# -----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall --timing -Wno-DECLFILENAME
SMALL_PARAMS   := -GNUM_PORTS=2 -GNUM_STREAMS=4 -GWINDOW=4 -GNUM_SLOTS=8
MACRO_MODELS   := $(foreach m,$(SRAM_MACROS),$(PDK_SRAM)/verilog/$(m).v)

lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) -f $(RTL_F) --top-module cpr_top
	$(VERILATOR_LINT) -f $(RTL_F) --top-module cpr_core $(SMALL_PARAMS)
	$(VERILATOR_LINT) -f $(RTL_F) -f $(CHECK_F) --top-module cpr_top
	slang -q -f $(RTL_F) --top cpr_top
	slang -q -f $(RTL_F) --top cpr_core $(subst -G,-G ,$(SMALL_PARAMS))
	slang -q -f $(RTL_F) -f $(CHECK_F) --top cpr_top
	slang -q -f $(RTL_F) -DCPR_SRAM_MACROS -DFUNCTIONAL $(MACRO_MODELS) \
	  $(PDK_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	  $(PDK_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v --top cpr_top
	@$(MAKE) --no-print-directory $(FDW_LINT_TARGETS) $(DD_LINT_TARGETS)
	@echo "lint: passed"

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(call syn_elab,$(RTL_F),cpr_top,$(BUILD)/elab/elab.log) || { cat $(BUILD)/elab/elab.log; exit 1; }
	@$(MAKE) --no-print-directory $(FDW_ELAB_TARGETS) $(DD_ELAB_TARGETS)
	@echo "elab: passed"

# -----------------------------------------------------------------------------
# Simulation tests
# -----------------------------------------------------------------------------
UNIT_RESULTS := $(foreach t,$(UNIT_TESTS),$(BUILD)/test/unit_$(t).result)
# The longest runs start first, because they set the length of a parallel run
# (their order from the times of the simulation and coverage runs in make ci)
LONG_TESTS   := target4_short review_r5_stall_gaps review_r5_stall corner_stall corner_stall_reset throughput target1_short
TOP_ORDER    := $(foreach t,$(LONG_TESTS),$(filter $(t),$(TOP_TESTS))) \
                $(filter-out $(LONG_TESTS),$(TOP_TESTS))
TOP_RESULTS  := $(foreach t,$(TOP_ORDER),$(BUILD)/test/top_$(t).result)
CI_TEST_RESULTS := $(TOP_RESULTS) $(UNIT_RESULTS) $(CI_TEST_RESULTS)
CI_DIRS      += $(BUILD)/test
# A call from make ci shares its job server, a call on its own takes JOBS
SUB_JOBS      = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
# Wall-clock limit of one simulation (the simulator or a Verilator coverage run), to
# stop a hung run: at least three times the longest run measured in make ci
# (.ci/run on 8 and on 2 processors), a coverage run of
# target4_short that took 288 s
TEST_WALL    ?= 1800
# Exit status of timeout when the limit is reached
WALL_EXIT    := 124

# $(call slots_take,N) COMMANDS; $(slots_give): COMMANDS run with N slots of
# make's job server held in all. The job gives its own slot back and takes N
# under a lock on the job server, so a waiting job holds none and no two
# waiting jobs hold part each (make may start more jobs meanwhile, which run
# or wait in turn). Without a job server they run as they are.
slots_take = fifo=$$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<< "$${MAKEFLAGS-}"); held=; \
  if [[ -p "$$fifo" ]] && (( $(1) > 1 )); then exec {js}<>"$$fifo"; printf + >&$$js; flock $$js; \
    while (( $${\#held} < $(1) )); do read -r -N 1 -u $$js token && held+=$$token; done; flock -u $$js; fi
slots_give = if [[ -n "$$held" ]]; then printf %s "$${held:1}" >&$$js; exec {js}>&-; fi

# $(call test_stim,NAME,GENERATOR,DIR): DIR/test.stim from dv/tests/cases, or
# written by GENERATOR, whose messages go to DIR/stim.log
test_stim = if [[ -f dv/tests/cases/$(1).stim ]]; then cp dv/tests/cases/$(1).stim $(3)/test.stim; \
            else $(PYTHON) $(2) $(1) --out $(3)/test.stim > $(3)/stim.log 2>&1; fi

test-summary: $(CI_TEST_RESULTS)
	@scripts/summary.sh test $(KNOWN_FAIL) $(CI_TEST_RESULTS)

test:
	@rm -rf $(BUILD)/test && mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) test-summary

# A result file holds PASS or FAIL and the reason, and is always written.
$(BUILD)/test/unit_%.result:
	@mkdir -p $(BUILD)/test/unit_$*
	@status=0; $(call slots_take,$(SIM_SLOTS)); timeout --kill-after=30 $(TEST_WALL) $(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),,$(BUILD)/test/unit_$*/sim.log) || status=$$?; $(slots_give); \
	 if (( status == 0 )); then scripts/verdict.sh $* $(BUILD)/test/unit_$*/sim.log > $@; \
	 elif (( status == $(WALL_EXIT) )); then echo "FAIL $* wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif grep -qE '$(SIM_BUILD_ERROR)' $(BUILD)/test/unit_$*/sim.log; then \
	   echo "FAIL $* build error (see $(BUILD)/test/unit_$*/sim.log)" > $@; \
	 else echo "FAIL $* simulator exit (see $(BUILD)/test/unit_$*/sim.log)" > $@; fi
	@cat $@

$(BUILD)/test/top_%.result:
	@d=$(BUILD)/test/top_$*; mkdir -p $$d; $(call test_stim,$*,dv/model/cpr_stim.py,$$d); \
	 if [[ ! -s $$d/test.stim ]]; then echo "FAIL $* no stimulus (see $$d/stim.log)" > $@; exit 0; fi; \
	 status=0; $(call slots_take,$(SIM_SLOTS)); timeout --kill-after=30 $(TEST_WALL) $(call sim_run_random,dv/tb/tb.f,tb_top,$(SEED),+stim=$$d/test.stim +log=$$d/observed.log,$$d/sim.log,cpr_top) || status=$$?; $(slots_give); \
	 if (( status == $(WALL_EXIT) )); then echo "FAIL $* wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif (( status != 0 )) && grep -qE '$(SIM_BUILD_ERROR)' $$d/sim.log; then echo "FAIL $* build error (see $$d/sim.log)" > $@; \
	 elif (( status != 0 )); then echo "FAIL $* simulator exit (see $$d/sim.log)" > $@; \
	 else $(PYTHON) dv/model/cpr_compare.py $* --stim $$d/test.stim --log $$d/observed.log > $$d/compare.log 2>&1; \
	   scripts/verdict.sh $* $$d/compare.log > $@; fi
	@cat $@

# -----------------------------------------------------------------------------
# Coverage: line and branch coverage from Verilator runs of the tests
# -----------------------------------------------------------------------------
# One build a testbench and one run a test, each a make target, then a report
COV      := $(BUILD)/coverage
COV_RUNS := $(foreach t,$(UNIT_TESTS),$(COV)/unit_$(t)/coverage.dat) \
            $(foreach t,$(TOP_ORDER),$(COV)/top_$(t)/coverage.dat)
# The builds, longest first as measured in make ci
COV_BUILDS := $(COV)/unit_stream/sim $(COV)/unit_remap_ctrl/sim $(COV)/top/sim $(COV)/unit_buffer/sim
CI_DIRS  += $(COV)
# Every coverage report, with the engine's of fdw.mk
COVERAGE_REPORTS = coverage-report $(FDW_COVERAGE_TARGETS) $(DD_COVERAGE_TARGETS)
.PRECIOUS: $(COV)/unit_%/sim

$(COV)/unit_%/sim:
	@scripts/coverage.sh build $(@D) dv/unit/$*/tb.f tb_$*
$(COV)/top/sim:
	@scripts/coverage.sh build $(@D) dv/tb/tb.f tb_top
$(COV)/unit_%/coverage.dat: $(COV)/unit_%/sim
	@COVERAGE_WALL=$(TEST_WALL) SEED=$(SEED) scripts/coverage.sh run $(@D) $<
$(COV)/top_%/coverage.dat: $(COV)/top/sim
	@mkdir -p $(@D); $(call test_stim,$*,dv/model/cpr_stim.py,$(@D)); \
	 COVERAGE_WALL=$(TEST_WALL) SEED=$(SEED) scripts/coverage.sh run $(@D) $< +stim=test.stim +log=observed.log

coverage-report: $(COV_RUNS)
	@scripts/coverage.sh report $(COV) $(COV_RUNS)

coverage:
	@rm -rf $(COV) $(FDW_COV) $(DD_COV)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(COVERAGE_REPORTS)

# -----------------------------------------------------------------------------
# Formal proofs at the small size
# -----------------------------------------------------------------------------
# One make target a proof of the table in formal/run.sh. FORMAL_ONLY, a
# pattern of names, runs only those, and FORMAL_JOBS proofs run at a time in
# a call of make formal on its own.
FORMAL_JOBS ?= $(JOBS)
FORMAL_ONLY ?=
export FORMAL_TABLE = $(PROOF_TABLE)
formal_names    = $(shell FORMAL_SET=$(1) FORMAL_ONLY='$(FORMAL_ONLY)' FORMAL_TABLE='$(PROOF_TABLE)' formal/run.sh --list)
FORMAL_RESULTS := $(foreach p,$(call formal_names,ci),$(BUILD)/formal/$(p).result)
CI_DIRS        += $(BUILD)/formal

$(BUILD)/formal/%.result:
	@formal/run.sh --one $* $(@D)
$(BUILD)/formal_release/%.result:
	@formal/run.sh --one $* $(@D)

formal-summary: $(FORMAL_RESULTS)
	@FORMAL_SET=ci FORMAL_ONLY='$(FORMAL_ONLY)' formal/run.sh --summary $(BUILD)/formal

formal:
	@rm -rf $(BUILD)/formal
	@$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) formal-summary

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults applied to copies of the RTL
# -----------------------------------------------------------------------------
# One make target a row of the table whose unit is enabled. A row runs its
# test in a copy of the repository, and MUTANT_WALL stops the whole row: at
# least three times the longest row measured in make ci, 103 s (M12).
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_WALL    ?= 900
MUTANT_RESULTS := $(foreach m,$(shell $(PYTHON) scripts/mutants.py list --table $(MUTANT_TABLE)),$(BUILD)/mutants/$(m).result)
CI_DIRS        += $(BUILD)/mutants

$(BUILD)/mutants/%.result:
	@$(call slots_take,$(SIM_SLOTS)); $(PYTHON) scripts/mutants.py one --id $* --table $(MUTANT_TABLE) \
	   --build $(@D) --timeout $(MUTANT_WALL) --test-wall $(TEST_WALL); $(slots_give)

mutants-summary: $(MUTANT_RESULTS)
	@$(PYTHON) scripts/mutants.py report --table $(MUTANT_TABLE) --build $(BUILD)/mutants

mutants:
	@rm -rf $(BUILD)/mutants
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) mutants-summary

# The checks of make ci in the order that their units of work start. Before
# them start the longest units, longest first as measured in make ci: the
# Verilator builds, on which the coverage runs wait, the proofs, longest first
# in the table, and the coverage runs of the longest tests.
CI_CHECKS := test-summary lint elab coverage-report $(CI_CHECKS) formal-summary mutants-summary
CI_FIRST  := $(COV_BUILDS) $(CI_FIRST) $(FORMAL_RESULTS) \
             $(foreach t,$(LONG_TESTS),$(COV)/top_$(t)/coverage.dat)

# -----------------------------------------------------------------------------
# Release runs: full-length tests and proofs outside CI
# -----------------------------------------------------------------------------
# The full-length runs measure the README's target figures. CI runs shorter
# forms of the same scenarios, and the longest proofs run only here.
RELEASE_TESTS   := $(shell sed -e 's/#.*//' dv/tests/release_tests.txt 2>/dev/null | xargs)
RELEASE_RESULTS := $(foreach t,$(RELEASE_TESTS),$(BUILD)/test/$(t).result)
RELEASE_PROOFS   = $(foreach p,$(call formal_names,release),$(BUILD)/formal_release/$(p).result)

release: TEST_WALL = 5400
release:
	@mkdir -p $(BUILD)/test && rm -f $(RELEASE_RESULTS) && rm -rf $(BUILD)/formal_release
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) TEST_WALL=$(TEST_WALL) $(RELEASE_RESULTS) $(RELEASE_PROOFS) || true
	@status=0; scripts/summary.sh release $(KNOWN_FAIL) $(RELEASE_RESULTS) || status=1; \
	 FORMAL_SET=release FORMAL_ONLY='$(FORMAL_ONLY)' formal/run.sh --summary $(BUILD)/formal_release || status=1; exit $$status

# Run one test by name, for example make one TEST=unit_buffer
one:
	@rm -f $(BUILD)/test/$(TEST).result
	@$(MAKE) --no-print-directory $(BUILD)/test/$(TEST).result

# -----------------------------------------------------------------------------
# Synthesis of the full-size design at the slow corner
# -----------------------------------------------------------------------------
SYN_LIBS := $(PDK_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
            $(foreach m,$(SRAM_MACROS),$(PDK_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
SYN_LEF  := $(PDK_CELLS)/lef/sg13g2_tech.lef
# Units kept as modules of the netlist, for figures and checks per unit
SYN_UNITS := cpr_ingress cpr_remap cpr_stream cpr_buffer cpr_egress cpr_ctrl

synth:
	@mkdir -p $(BUILD)/synth
	$(call syn_run,$(RTL_F),cpr_top,syn/cpr_top.sdc,$(BUILD)/synth/cpr_top.v,$(BUILD)/synth/stat.txt,$(BUILD)/synth/synth.log,$(SYN_LIBS),$(SYN_LEF),-D CPR_SRAM_MACROS) \
	  || { tail -40 $(BUILD)/synth/synth.log; exit 1; }
	@grep -E '$(SYN_FIGURES)' $(BUILD)/synth/synth.log || { echo "synth: no figures in the log"; exit 1; }
	$(PYTHON) scripts/netlist_units.py $(BUILD)/synth/cpr_top.v $(SYN_LIBS) | tee $(BUILD)/synth/units.txt

# -----------------------------------------------------------------------------
# Equivalence of a netlist with the RTL
# -----------------------------------------------------------------------------
# The synthesized netlist is checked by default, with the hints of its run.
# A routed netlist is checked with EQ_NETLIST set to it and EQ_HINTS to the
# hints of the synthesis that the layout started from, for example
# EQ_NETLIST=$(PNR_DIR)/flow/results/ihp-sg13g2/cpr_top/base/6_final.v
# EQ_HINTS=$(PNR_DIR)/hints EQ_DIR=$(BUILD)/eq_routed.
EQ_NETLIST ?= $(BUILD)/synth/cpr_top.v
EQ_HINTS   ?= $(wildcard $(dir $(EQ_NETLIST))hints)
EQ_DIR     ?= $(BUILD)/eq

eq:
	@[[ -f $(EQ_NETLIST) ]] || { echo "eq: no netlist $(EQ_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(EQ_DIR)
	$(call eq_ref,$(RTL_F),cpr_top,$(SYN_LIBS),-D CPR_SRAM_MACROS,$(EQ_DIR)/ref.v,$(EQ_DIR)/ref.log) \
	  || { cat $(EQ_DIR)/ref.log; exit 1; }
	$(call eq_run,$(EQ_DIR),$(EQ_DIR)/ref.v,$(EQ_NETLIST),$(EQ_HINTS),cpr_top,$(SYN_LIBS),$(EQ_DIR)/eq.log) \
	  || { tail -30 $(EQ_DIR)/eq.log; echo "eq: failed"; exit 1; }
	@echo "eq: passed"

# -----------------------------------------------------------------------------
# Gate-level simulation of a netlist from unknown values
# -----------------------------------------------------------------------------
# The testbench runs in four states without its bound RTL checkers, with the
# cell and SRAM models of the kit and without timing. Its own port checks, a
# check that every control output is known out of reset, and the reference
# model decide the test.
GLS_TEST    ?= smoke
GLS_NETLIST ?= $(BUILD)/synth/cpr_top.v
GLS_DIR      = $(BUILD)/gls/$(GLS_TEST)
GLS_MODELS  := $(PDK_CELLS)/verilog/sg13g2_stdcell.v $(PDK_CELLS)/verilog/sg13g2_udp.v $(MACRO_MODELS) \
               $(PDK_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
               $(PDK_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

gls:
	@[[ -f $(GLS_NETLIST) ]] || { echo "gls: no netlist $(GLS_NETLIST), run make synth first"; exit 1; }
	@d=$(GLS_DIR); rm -rf $$d; mkdir -p $$d; \
	 sed '/^-f rtl\//d' dv/tb/tb.f > $$d/tb.f; cat dv/gls/gls.f >> $$d/tb.f; \
	 if [[ -f dv/tests/cases/$(GLS_TEST).stim ]]; then cp dv/tests/cases/$(GLS_TEST).stim $$d/test.stim; \
	 else $(PYTHON) dv/model/cpr_stim.py $(GLS_TEST) --out $$d/test.stim > $$d/stim.log 2>&1; fi; \
	 if [[ ! -s $$d/test.stim ]]; then echo "FAIL $(GLS_TEST) no stimulus (see $$d/stim.log)" > $$d/result; \
	 elif ! $(call sim_gls,$$d/tb.f,$(GLS_NETLIST),$(GLS_MODELS),FUNCTIONAL,tb_top,$(SEED),+stim=$$d/test.stim +log=$$d/observed.log,$$d/sim.log); then \
	   echo "FAIL $(GLS_TEST) simulator exit (see $$d/sim.log)" > $$d/result; \
	 else $(PYTHON) dv/model/cpr_compare.py $(GLS_TEST) --stim $$d/test.stim --log $$d/observed.log > $$d/compare.log 2>&1; \
	   scripts/verdict.sh $(GLS_TEST) $$d/compare.log > $$d/result; fi; \
	 grep -h 'cpr_known_check' $$d/sim.log; cat $$d/result; grep -q '^PASS' $$d/result

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
model:
	@mkdir -p $(BUILD)/model
	MODELS="$(MODELS)" dv/protocol/run_models.sh $(BUILD)/model

# Verible layout of the RTL
format:
	verible-verilog-format --flagfile=.verible-format --inplace rtl/*.sv rtl/check/*.sv

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Layout: synthesis, then placement and routing by the OpenROAD flow
# -----------------------------------------------------------------------------
# A reduced core is laid out with the same settings, for example with
# PNR_TOP=cpr_core PNR_PARAMS='-G NUM_STREAMS=16'
# PNR_VARS='DIE_AREA="0 0 3000 3000" CORE_AREA="20 20 2980 2980"'.
PNR_TOP    ?= cpr_top
PNR_PARAMS ?=
PNR_VARS   ?=
PNR_DIR     = $(BUILD)/pnr/$(PNR_TOP)

pnr:
	@mkdir -p $(PNR_DIR)
	$(call syn_run,$(RTL_F),$(PNR_TOP),syn/cpr_top.sdc,$(PNR_DIR)/$(PNR_TOP).v,$(PNR_DIR)/stat.txt,$(PNR_DIR)/synth.log,$(SYN_LIBS),$(SYN_LEF),-D CPR_SRAM_MACROS $(PNR_PARAMS)) \
	  || { tail -40 $(PNR_DIR)/synth.log; exit 1; }
	@grep -E '$(SYN_FIGURES)' $(PNR_DIR)/synth.log
	$(call pnr_run,syn/cpr_top_config.mk,$(PNR_DIR)/$(PNR_TOP).v,$(PNR_DIR)/flow,$(PNR_DIR)/flow.log,DESIGN_NAME=$(PNR_TOP) $(PNR_VARS)) \
	  || { tail -40 $(PNR_DIR)/flow.log; exit 1; }
	$(PYTHON) scripts/pnr_report.py $(PNR_DIR)/flow

# -----------------------------------------------------------------------------
# Power of the routed block from simulated activity
# -----------------------------------------------------------------------------
# The routed netlist runs a window of the target 1 load and the same window of
# an idle run, which is the target 1 stimulus without its packets. Cycle c of
# the testbench starts at 2 x (c + 33) ns, two units a cycle behind 32 cycles
# of reset.
POWER_RESULTS   = $(PNR_DIR)/flow/results/ihp-sg13g2/$(PNR_TOP)/base
POWER_DIR       = $(BUILD)/power
POWER_START    ?= 16000
POWER_CYCLES   ?= 4096
POWER_FROM_NS   = $(shell echo $$(( 2 * ($(POWER_START) + 33) )))
POWER_FAST_LIBS := $(PDK_CELLS)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
                   $(foreach m,$(SRAM_MACROS),$(PDK_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)

.PHONY: power
power:
	@for file in 6_final.v 6_final.odb 6_final.sdc 6_final.spef; do \
	   [[ -f $(POWER_RESULTS)/$$file ]] || { echo "power: no $(POWER_RESULTS)/$$file, run make pnr first"; exit 1; }; done
	@rm -rf $(POWER_DIR) && mkdir -p $(POWER_DIR)
	@sed '/^-f rtl\//d' dv/tb/tb.f > $(POWER_DIR)/tb.f; cat dv/gls/activity.f >> $(POWER_DIR)/tb.f
	$(PYTHON) dv/model/cpr_stim.py target1 --out $(POWER_DIR)/load.stim > $(POWER_DIR)/stim.log 2>&1
	grep -v ' pkt ' $(POWER_DIR)/load.stim > $(POWER_DIR)/idle.stim
	@for window in load idle; do \
	   d=$(POWER_DIR)/$$window; mkdir -p $$d; \
	   $(call sim_activity,$(POWER_DIR)/tb.f,$(POWER_RESULTS)/6_final.v,$(GLS_MODELS),FUNCTIONAL,tb_top,$(SEED),+stim=$(POWER_DIR)/$$window.stim +log=$$d/observed.log +activity_start=$(POWER_START) +activity_cycles=$(POWER_CYCLES),$$d/sim.log,$$d/activity.saif,tb_top.u_dut,$(POWER_FROM_NS)) \
	     || { tail -20 $$d/sim.log; echo "power: $$window simulation failed"; exit 1; }; \
	   grep 'cpr_activity_window:' $$d/sim.log || { echo "power: $$window run ended before its window"; exit 1; }; \
	   $(PYTHON) scripts/power_saif.py $$d/activity.saif $$d/activity.txt || exit 1; \
	   POWER_ODB=$(POWER_RESULTS)/6_final.odb POWER_SDC=$(POWER_RESULTS)/6_final.sdc \
	   POWER_SPEF=$(POWER_RESULTS)/6_final.spef POWER_ACTIVITY=$$d/activity.txt \
	   POWER_REPORT=$$d/power.rpt SLOW_LIB_FILES="$(SYN_LIBS)" FAST_LIB_FILES="$(POWER_FAST_LIBS)" \
	   $(call pnr_script,syn/cpr_power.tcl,$$d/power.log) \
	     || { tail -20 $$d/power.log; echo "power: $$window analysis failed"; exit 1; }; \
	   grep -h 'Activity set' $$d/power.log; \
	 done
	$(PYTHON) scripts/power_report.py $(POWER_DIR)/load/power.rpt $(POWER_DIR)/idle/power.rpt
