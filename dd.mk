# =============================================================================
# dd.mk : dedispersion engine checks and synthesis
# =============================================================================

# Included at the top of the Makefile, so the defaults that target names use
# are set here as well
BUILD  ?= build
PYTHON ?= python3
SEED   ?= 1

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
DD_RTL_F    := rtl/cpr_dd_top.f
DD_CHECK_F  := rtl/check/cpr_dd_check.f
DD_TB_F     := dv/tb/dd_tb.f
DD_TOP      := cpr_dd_top
# Models of every macro that a RAM wrapper can select
DD_MACROS    = $(sort $(shell grep -ho 'RM_IHPSG13_[0-9]P_[0-9]*x[0-9]*_c[0-9]_bm_bist' \
                 rtl/*ram*.sv 2>/dev/null))
DD_MACRO_MODELS = $(foreach m,$(DD_MACROS),$(PDK_SRAM)/verilog/$(m).v) \
                  $(PDK_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                  $(PDK_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
DD_SLANG    ?= slang -q
# Small build of the formal proofs
DD_SMALL_PARAMS := -GCHANNELS=16 -GBANKS=8 -GTRIALS=4 -GRING_BINS=16 -GWIDTHS=3 -GKLIM_MAX=8

# -----------------------------------------------------------------------------
# Tests, longest first as listed
# -----------------------------------------------------------------------------
DD_TESTS        := $(shell sed -e 's/#.*//' dv/tests/dd_tests.txt 2>/dev/null | xargs)
DD_TEST_RESULTS := $(foreach t,$(DD_TESTS),$(BUILD)/test/$(t).result) \
                   $(BUILD)/test/unit_dd_tables.result $(BUILD)/test/unit_dd_sweep.result \
                   $(BUILD)/test/dd_detection.result
DD_KNOWN_FAIL   := dv/tests/known_failures.txt
DD_LINT_TARGETS := dd-lint
DD_ELAB_TARGETS := dd-elab
DD_COVERAGE_TARGETS := dd-coverage-report
# The engine's share of make ci, by the hook described in the Makefile
CI_TEST_RESULTS += $(DD_TEST_RESULTS)
CI_CHECKS       += dd-coverage-report

.PHONY: dd-lint dd-elab dd-test dd-coverage dd-coverage-report

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on the engine, with its checkers and with macros
# -----------------------------------------------------------------------------
# Warnings inside the kit's SRAM models are waived by a configuration file,
# because those files cannot be changed
dd-lint:
	@mkdir -p $(BUILD)/dd_lint
	$(VERILATOR_LINT) -f $(DD_RTL_F) --top-module $(DD_TOP)
	$(VERILATOR_LINT) -f $(DD_RTL_F) -f $(DD_CHECK_F) --top-module $(DD_TOP)
	$(VERILATOR_LINT) -f $(DD_RTL_F) --top-module $(DD_TOP) $(DD_SMALL_PARAMS)
	$(VERILATOR_LINT) -f $(DD_RTL_F) -f $(DD_CHECK_F) --top-module $(DD_TOP) $(DD_SMALL_PARAMS)
	@printf '%s\n' '`verilator_config' 'lint_off -file "$(PDK_SRAM)/*"' > $(BUILD)/dd_lint/kit.vlt
	$(VERILATOR_LINT) $(BUILD)/dd_lint/kit.vlt -f $(DD_RTL_F) -DCPR_SRAM_MACROS -DFUNCTIONAL \
	  $(DD_MACRO_MODELS) --top-module $(DD_TOP)
	$(DD_SLANG) -f $(DD_RTL_F) --top $(DD_TOP)
	$(DD_SLANG) -f $(DD_RTL_F) -f $(DD_CHECK_F) --top $(DD_TOP)
	$(DD_SLANG) -f $(DD_RTL_F) --top $(DD_TOP) $(subst -G,-G ,$(DD_SMALL_PARAMS))
	$(DD_SLANG) -f $(DD_RTL_F) -f $(DD_CHECK_F) --top $(DD_TOP) $(subst -G,-G ,$(DD_SMALL_PARAMS))
	$(DD_SLANG) -f $(DD_RTL_F) -DCPR_SRAM_MACROS -DFUNCTIONAL $(DD_MACRO_MODELS) --top $(DD_TOP)
	@echo "dd-lint: passed"

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
dd-elab:
	@mkdir -p $(BUILD)/dd_elab
	$(call syn_elab,$(DD_RTL_F),$(DD_TOP),$(BUILD)/dd_elab/elab.log) \
	  || { cat $(BUILD)/dd_elab/elab.log; exit 1; }
	$(call syn_elab,$(DD_RTL_F) $(DD_SMALL_PARAMS),$(DD_TOP),$(BUILD)/dd_elab/elab_small.log) \
	  || { cat $(BUILD)/dd_elab/elab_small.log; exit 1; }
	@echo "dd-elab: passed"

# -----------------------------------------------------------------------------
# Simulation tests
# -----------------------------------------------------------------------------
dd-test:
	@mkdir -p $(BUILD)/test
	@rm -f $(DD_TEST_RESULTS)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(DD_TEST_RESULTS) || true
	@scripts/summary.sh dd-test $(DD_KNOWN_FAIL) $(DD_TEST_RESULTS)

# A result file holds PASS or FAIL and the reason, and is always written.
# Stimulus comes from dv/tests/cases when the test has a file there. The
# engine's simulations keep one processor busy (user time 1.03 to 1.06 times
# the wall time of dd_smoke), so each holds one slot of the job server.
DD_SIM_SLOTS ?= 1

$(BUILD)/test/dd_%.result:
	@d=$(BUILD)/test/dd_$*; mkdir -p $$d; rm -f $$d/test.stim; \
	 if [[ -f dv/tests/cases/dd_$*.stim ]]; then cp dv/tests/cases/dd_$*.stim $$d/test.stim; \
	 else $(PYTHON) dv/model/cpr_dd_stim.py dd_$* --out $$d/test.stim > $$d/stim.log 2>&1; fi; \
	 if [[ ! -s $$d/test.stim ]]; then echo "FAIL dd_$* no stimulus (see $$d/stim.log)" > $@; exit 0; fi; \
	 status=0; $(call slots_take,$(DD_SIM_SLOTS)); timeout --kill-after=30 $(TEST_WALL) $(call sim_run_random,$(DD_TB_F),tb_dd_top,$(SEED),+stim=$$d/test.stim +log=$$d/observed.log,$$d/sim.log,$(DD_TOP)) || status=$$?; $(slots_give); \
	 if (( status == $(WALL_EXIT) )); then echo "FAIL dd_$* wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif (( status != 0 )) && grep -qE '$(SIM_BUILD_ERROR)' $$d/sim.log; then echo "FAIL dd_$* build error (see $$d/sim.log)" > $@; \
	 elif (( status != 0 )); then echo "FAIL dd_$* simulator exit (see $$d/sim.log)" > $@; \
	 else $(PYTHON) dv/model/cpr_dd_compare.py dd_$* --stim $$d/test.stim --log $$d/observed.log \
	   > $$d/compare.log 2>&1; scripts/verdict.sh dd_$* $$d/compare.log > $@; fi
	@cat $@

# The detection test is the reference model's own, on noise and pulses
$(BUILD)/test/dd_detection.result:
	@d=$(BUILD)/test/dd_detection; mkdir -p $$d; \
	 status=0; timeout --kill-after=30 $(TEST_WALL) $(PYTHON) dv/model/cpr_dd_detection.py > $$d/detection.log 2>&1 || status=$$?; \
	 if (( status == 0 )); then scripts/verdict.sh dd_detection $$d/detection.log > $@; \
	 elif (( status == $(WALL_EXIT) )); then echo "FAIL dd_detection wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 else echo "FAIL dd_detection exit $$status (see $$d/detection.log)" > $@; fi
	@cat $@

# -----------------------------------------------------------------------------
# Coverage: line and branch coverage of the engine from Verilator runs
# -----------------------------------------------------------------------------
# One build a testbench and one run a test, each a make target of the job
# server, then the report. The bound checkers are left out of these builds,
# as in the weighting engine's coverage. Verilator evaluates $stable and
# $past at the first clock tick, against histories that hold random start
# values, and the read latency check of the store fails there on every run.
# The checkers run in every make dd-test run and hold no measured line.
DD_COV       := $(BUILD)/dd_coverage
# The tables' unit testbench is left out, as the weighting engine's is: its
# Verilator build of single generated files of over ten megabytes took more
# than 25 minutes, and the top-level runs cover the tables.
DD_COV_UNITS := dd_sweep
DD_COV_RUNS  := $(foreach t,$(DD_TESTS),$(DD_COV)/$(t)/coverage.dat) \
                $(foreach u,$(DD_COV_UNITS),$(DD_COV)/unit_$(u)/coverage.dat)
CI_DIRS      += $(DD_COV)
# The top-level build, on which the longest run of make ci waits, then the
# longest coverage runs and tests
CI_FIRST     += $(DD_COV)/top/sim $(foreach u,$(DD_COV_UNITS),$(DD_COV)/unit_$(u)/sim) \
                $(DD_COV)/dd_throughput_short/coverage.dat $(DD_COV)/dd_commits_short/coverage.dat \
                $(BUILD)/test/dd_throughput_short.result $(BUILD)/test/dd_commits_short.result
# The top-level runs are compiled at -O1, at which the longest
# (dd_throughput_short) ran six times as fast as at -O0 for a build that
# took a third longer. The unit testbench runs for seconds and stays at -O0.
DD_COV_TOP_LEVEL := -O1
.PRECIOUS: $(DD_COV)/unit_%/sim
dd_no_checkers = mkdir -p $(DD_COV) && sed -e '/^-f rtl\/check\//d' -e '/^rtl\/check\//d' $(1) > $(2)

$(DD_COV)/unit_%/sim:
	@$(call dd_no_checkers,dv/unit/$*/tb.f,$(DD_COV)/$*.f); \
	 scripts/dd_coverage.sh build $(@D) $(DD_COV)/$*.f tb_$*
$(DD_COV)/top/sim:
	@$(call dd_no_checkers,$(DD_TB_F),$(DD_COV)/dd_tb.f); \
	 scripts/dd_coverage.sh build $(@D) $(DD_COV)/dd_tb.f tb_dd_top $(DD_COV_TOP_LEVEL)
$(DD_COV)/unit_%/coverage.dat: $(DD_COV)/unit_%/sim
	@COVERAGE_WALL=$(TEST_WALL) SEED=$(SEED) PYTHON=$(PYTHON) scripts/dd_coverage.sh run $(@D) $<
$(DD_COV)/dd_%/coverage.dat: $(DD_COV)/top/sim
	@mkdir -p $(@D); $(call test_stim,dd_$*,dv/model/cpr_dd_stim.py,$(@D)); \
	 COVERAGE_WALL=$(TEST_WALL) SEED=$(SEED) PYTHON=$(PYTHON) scripts/dd_coverage.sh run $(@D) $< dd_$*

dd-coverage-report: $(DD_COV_RUNS)
	@PYTHON=$(PYTHON) scripts/dd_coverage.sh report $(DD_COV) $(DD_COV_RUNS)

dd-coverage:
	@rm -rf $(DD_COV)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) dd-coverage-report

# -----------------------------------------------------------------------------
# Synthesis of the engine at the slow corner, figures per unit
# -----------------------------------------------------------------------------
DD_SYN_LIBS   = $(PDK_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                $(foreach m,$(DD_MACROS),$(PDK_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
DD_SYN_UNITS := cpr_dd_ingress cpr_dd_tables cpr_dd_bins cpr_dd_store cpr_dd_sweep \
                cpr_dd_search cpr_dd_report cpr_dd_ctrl
DD_SYN_DIR    = $(BUILD)/synth_dd

.PHONY: synth-dd
synth-dd: SYN_UNITS = $(DD_SYN_UNITS)
synth-dd:
	@mkdir -p $(DD_SYN_DIR)
	$(call syn_run,$(DD_RTL_F),$(DD_TOP),syn/cpr_top.sdc,$(DD_SYN_DIR)/$(DD_TOP).v,$(DD_SYN_DIR)/stat.txt,$(DD_SYN_DIR)/synth.log,$(DD_SYN_LIBS),$(SYN_LEF),-D CPR_SRAM_MACROS) \
	  || { tail -40 $(DD_SYN_DIR)/synth.log; exit 1; }
	@grep -E '$(SYN_FIGURES)' $(DD_SYN_DIR)/synth.log || { echo "synth-dd: no figures in the log"; exit 1; }
	$(PYTHON) scripts/netlist_units.py --top $(DD_TOP) $(DD_SYN_DIR)/$(DD_TOP).v $(DD_SYN_LIBS) | tee $(DD_SYN_DIR)/units.txt
