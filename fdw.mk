# =============================================================================
# fdw.mk : weighting engine lint, elab, tests and coverage
# =============================================================================

# Included at the top of the Makefile, so the defaults that target names use
# are set here as well
BUILD  ?= build
PYTHON ?= python3
SEED   ?= 1

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
FDW_RTL_F     := rtl/cpr_fdw_top.f
FDW_CHECK_F   := rtl/check/cpr_fdw_check.f
FDW_TB_F      := dv/tb/fdw_tb.f
FDW_TOP       := cpr_fdw_top
# Models of every macro that a RAM wrapper can select, the engine's included
FDW_MACROS     = $(sort $(shell grep -ho 'RM_IHPSG13_[0-9]P_[0-9]*x[0-9]*_c[0-9]_bm_bist' \
                   rtl/*ram*.sv 2>/dev/null))
FDW_MACRO_MODELS = $(foreach m,$(FDW_MACROS),$(PDK_SRAM)/verilog/$(m).v) \
                   $(PDK_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                   $(PDK_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
FDW_SLANG     ?= slang -q
# Small build of the formal proofs
FDW_SMALL_PARAMS := -GMAP_DEPTH=16 -GMODEL_DEPTH=4 -GPAYLOAD_SHIFT=2

# -----------------------------------------------------------------------------
# Tests, longest first as listed
# -----------------------------------------------------------------------------
FDW_TESTS        := $(shell sed -e 's/#.*//' dv/tests/fdw_tests.txt 2>/dev/null | xargs)
FDW_TEST_RESULTS := $(foreach t,$(FDW_TESTS),$(BUILD)/test/$(t).result) \
                    $(BUILD)/test/fdw_accuracy.result $(BUILD)/test/unit_fdw_weight.result \
                    $(BUILD)/test/unit_fdw_tables.result
FDW_KNOWN_FAIL   := dv/tests/known_failures.txt
FDW_LINT_TARGETS := fdw-lint
FDW_ELAB_TARGETS := fdw-elab
FDW_COVERAGE_TARGETS := fdw-coverage

.PHONY: fdw-lint fdw-elab fdw-test fdw-coverage

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on the engine, with its checkers and with macros
# -----------------------------------------------------------------------------
# Warnings inside the kit's SRAM models are waived by a configuration file,
# because those files cannot be changed
fdw-lint:
	@mkdir -p $(BUILD)/fdw_lint
	$(VERILATOR_LINT) -f $(FDW_RTL_F) --top-module $(FDW_TOP)
	$(VERILATOR_LINT) -f $(FDW_RTL_F) -f $(FDW_CHECK_F) --top-module $(FDW_TOP)
	$(VERILATOR_LINT) -f $(FDW_RTL_F) --top-module $(FDW_TOP) $(FDW_SMALL_PARAMS)
	@printf '%s\n' '`verilator_config' 'lint_off -file "$(PDK_SRAM)/*"' > $(BUILD)/fdw_lint/kit.vlt
	$(VERILATOR_LINT) $(BUILD)/fdw_lint/kit.vlt -f $(FDW_RTL_F) -DCPR_SRAM_MACROS -DFUNCTIONAL \
	  $(FDW_MACRO_MODELS) --top-module $(FDW_TOP)
	$(FDW_SLANG) -f $(FDW_RTL_F) --top $(FDW_TOP)
	$(FDW_SLANG) -f $(FDW_RTL_F) -f $(FDW_CHECK_F) --top $(FDW_TOP)
	$(FDW_SLANG) -f $(FDW_RTL_F) --top $(FDW_TOP) $(subst -G,-G ,$(FDW_SMALL_PARAMS))
	$(FDW_SLANG) -f $(FDW_RTL_F) -DCPR_SRAM_MACROS -DFUNCTIONAL $(FDW_MACRO_MODELS) --top $(FDW_TOP)
	@echo "fdw-lint: passed"

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
fdw-elab:
	@mkdir -p $(BUILD)/fdw_elab
	$(call syn_elab,$(FDW_RTL_F),$(FDW_TOP),$(BUILD)/fdw_elab/elab.log) \
	  || { cat $(BUILD)/fdw_elab/elab.log; exit 1; }
	$(call syn_elab,$(FDW_RTL_F) $(FDW_SMALL_PARAMS),$(FDW_TOP),$(BUILD)/fdw_elab/elab_small.log) \
	  || { cat $(BUILD)/fdw_elab/elab_small.log; exit 1; }
	@echo "fdw-elab: passed"

# -----------------------------------------------------------------------------
# Simulation tests
# -----------------------------------------------------------------------------
fdw-test:
	@mkdir -p $(BUILD)/test
	@rm -f $(FDW_TEST_RESULTS)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(FDW_TEST_RESULTS) || true
	@scripts/summary.sh fdw-test $(FDW_KNOWN_FAIL) $(FDW_TEST_RESULTS)

# A result file holds PASS or FAIL and the reason, and is always written.
# Stimulus comes from dv/tests/cases when the test has a file there.
$(BUILD)/test/fdw_%.result:
	@d=$(BUILD)/test/fdw_$*; mkdir -p $$d; rm -f $$d/test.stim; \
	 if [[ -f dv/tests/cases/fdw_$*.stim ]]; then cp dv/tests/cases/fdw_$*.stim $$d/test.stim; \
	 else $(PYTHON) dv/model/cpr_fdw_stim.py fdw_$* --out $$d/test.stim > $$d/stim.log 2>&1; fi; \
	 if [[ ! -s $$d/test.stim ]]; then echo "FAIL fdw_$* no stimulus (see $$d/stim.log)" > $@; exit 0; fi; \
	 status=0; timeout --kill-after=30 $(TEST_WALL) $(call sim_run_random,$(FDW_TB_F),tb_fdw_top,$(SEED),+stim=$$d/test.stim +log=$$d/observed.log,$$d/sim.log,$(FDW_TOP)) || status=$$?; \
	 if (( status == $(WALL_EXIT) )); then echo "FAIL fdw_$* wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif (( status != 0 )) && grep -qE '$(SIM_BUILD_ERROR)' $$d/sim.log; then echo "FAIL fdw_$* build error (see $$d/sim.log)" > $@; \
	 elif (( status != 0 )); then echo "FAIL fdw_$* simulator exit (see $$d/sim.log)" > $@; \
	 else $(PYTHON) dv/model/cpr_fdw_compare.py fdw_$* --stim $$d/test.stim --log $$d/observed.log \
	   > $$d/compare.log 2>&1; scripts/verdict.sh fdw_$* $$d/compare.log > $@; fi
	@cat $@

# The accuracy test is the reference model's own, against exact arithmetic
$(BUILD)/test/fdw_accuracy.result:
	@d=$(BUILD)/test/fdw_accuracy; mkdir -p $$d; \
	 if $(PYTHON) dv/model/cpr_fdw_accuracy.py > $$d/accuracy.log 2>&1; then \
	   scripts/verdict.sh fdw_accuracy $$d/accuracy.log > $@; \
	 else echo "FAIL fdw_accuracy exit $$? (see $$d/accuracy.log)" > $@; fi
	@cat $@

# The weight path's expected values are written from the reference model at
# run time
$(BUILD)/test/unit_fdw_weight.result:
	@d=$(BUILD)/test/unit_fdw_weight; mkdir -p $$d; \
	 if ! $(PYTHON) dv/model/cpr_fdw_vectors.py --out $$d/vectors.txt > $$d/vectors.log 2>&1; then \
	   echo "FAIL fdw_weight no vectors (see $$d/vectors.log)" > $@; \
	 elif timeout --kill-after=30 $(TEST_WALL) $(call sim_run,dv/unit/fdw_weight/tb.f,tb_fdw_weight,$(SEED),+vectors=$$d/vectors.txt,$$d/sim.log); then \
	   scripts/verdict.sh fdw_weight $$d/sim.log > $@; \
	 elif (( $$? == $(WALL_EXIT) )); then echo "FAIL fdw_weight wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif grep -qE '$(SIM_BUILD_ERROR)' $$d/sim.log; then \
	   echo "FAIL fdw_weight build error (see $$d/sim.log)" > $@; \
	 else echo "FAIL fdw_weight simulator exit (see $$d/sim.log)" > $@; fi
	@cat $@

# The tables testbench holds its own model, and its stimulus comes from fixed
# seeds inside the testbench
$(BUILD)/test/unit_fdw_tables.result:
	@d=$(BUILD)/test/unit_fdw_tables; mkdir -p $$d; \
	 if timeout --kill-after=30 $(TEST_WALL) $(call sim_run,dv/unit/fdw_tables/tb.f,tb_fdw_tables,$(SEED),,$$d/sim.log); then \
	   scripts/verdict.sh fdw_tables $$d/sim.log > $@; \
	 elif (( $$? == $(WALL_EXIT) )); then echo "FAIL fdw_tables wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif grep -qE '$(SIM_BUILD_ERROR)' $$d/sim.log; then \
	   echo "FAIL fdw_tables build error (see $$d/sim.log)" > $@; \
	 elif grep -qE '^fdw_tables: [0-9]+ passed, [1-9]' $$d/sim.log; then \
	   scripts/verdict.sh fdw_tables $$d/sim.log > $@; \
	 else echo "FAIL fdw_tables simulator exit (see $$d/sim.log)" > $@; fi
	@cat $@

# -----------------------------------------------------------------------------
# Coverage: line and branch coverage of the engine from Verilator runs
# -----------------------------------------------------------------------------
fdw-coverage:
	@mkdir -p $(BUILD)/fdw_coverage
	JOBS=$(JOBS) SEED=$(SEED) PYTHON=$(PYTHON) scripts/fdw_coverage.sh $(BUILD)/fdw_coverage

# -----------------------------------------------------------------------------
# Synthesis of the engine at the slow corner, figures per unit
# -----------------------------------------------------------------------------
FDW_SYN_LIBS   = $(PDK_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                 $(foreach m,$(FDW_MACROS),$(PDK_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
FDW_SYN_UNITS := cpr_fdw_ingress cpr_fdw_tables cpr_fdw_phase cpr_fdw_rotor cpr_fdw_lanes \
                 cpr_fdw_egress cpr_fdw_ctrl
FDW_SYN_DIR    = $(BUILD)/synth_fdw

.PHONY: synth-fdw
synth-fdw: SYN_UNITS = $(FDW_SYN_UNITS)
synth-fdw:
	@mkdir -p $(FDW_SYN_DIR)
	$(call syn_run,$(FDW_RTL_F),$(FDW_TOP),syn/cpr_top.sdc,$(FDW_SYN_DIR)/$(FDW_TOP).v,$(FDW_SYN_DIR)/stat.txt,$(FDW_SYN_DIR)/synth.log,$(FDW_SYN_LIBS),$(SYN_LEF),-D CPR_SRAM_MACROS) \
	  || { tail -40 $(FDW_SYN_DIR)/synth.log; exit 1; }
	@grep -E '$(SYN_FIGURES)' $(FDW_SYN_DIR)/synth.log || { echo "synth-fdw: no figures in the log"; exit 1; }
	$(PYTHON) scripts/netlist_units.py --top $(FDW_TOP) $(FDW_SYN_DIR)/$(FDW_TOP).v $(FDW_SYN_LIBS) | tee $(FDW_SYN_DIR)/units.txt
