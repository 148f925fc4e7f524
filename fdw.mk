# =============================================================================
# fdw.mk : weighting engine checks, synthesis and sign-off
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
FDW_COVERAGE_TARGETS := fdw-coverage-report
# The engine's share of make ci, by the hook described in the Makefile
CI_TEST_RESULTS  += $(FDW_TEST_RESULTS)
CI_CHECKS        += fdw-coverage-report

.PHONY: fdw-lint fdw-elab fdw-test fdw-coverage fdw-coverage-report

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
	 status=0; $(call slots_take,$(SIM_SLOTS)); timeout --kill-after=30 $(TEST_WALL) $(call sim_run_random,$(FDW_TB_F),tb_fdw_top,$(SEED),+stim=$$d/test.stim +log=$$d/observed.log,$$d/sim.log,$(FDW_TOP)) || status=$$?; $(slots_give); \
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
	   echo "FAIL fdw_weight no vectors (see $$d/vectors.log)" > $@; exit 0; fi; \
	 status=0; $(call slots_take,$(SIM_SLOTS)); timeout --kill-after=30 $(TEST_WALL) $(call sim_run,dv/unit/fdw_weight/tb.f,tb_fdw_weight,$(SEED),+vectors=$$d/vectors.txt,$$d/sim.log) || status=$$?; $(slots_give); \
	 if (( status == 0 )); then scripts/verdict.sh fdw_weight $$d/sim.log > $@; \
	 elif (( status == $(WALL_EXIT) )); then echo "FAIL fdw_weight wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif grep -qE '$(SIM_BUILD_ERROR)' $$d/sim.log; then \
	   echo "FAIL fdw_weight build error (see $$d/sim.log)" > $@; \
	 else echo "FAIL fdw_weight simulator exit (see $$d/sim.log)" > $@; fi
	@cat $@

# The tables testbench holds its own model, and its stimulus comes from fixed
# seeds inside the testbench
$(BUILD)/test/unit_fdw_tables.result:
	@d=$(BUILD)/test/unit_fdw_tables; mkdir -p $$d; \
	 status=0; $(call slots_take,$(SIM_SLOTS)); timeout --kill-after=30 $(TEST_WALL) $(call sim_run,dv/unit/fdw_tables/tb.f,tb_fdw_tables,$(SEED),,$$d/sim.log) || status=$$?; $(slots_give); \
	 if (( status == 0 )); then scripts/verdict.sh fdw_tables $$d/sim.log > $@; \
	 elif (( status == $(WALL_EXIT) )); then echo "FAIL fdw_tables wall-clock limit of $(TEST_WALL) s reached" > $@; \
	 elif grep -qE '$(SIM_BUILD_ERROR)' $$d/sim.log; then \
	   echo "FAIL fdw_tables build error (see $$d/sim.log)" > $@; \
	 elif grep -qE '^fdw_tables: [0-9]+ passed, [1-9]' $$d/sim.log; then \
	   scripts/verdict.sh fdw_tables $$d/sim.log > $@; \
	 else echo "FAIL fdw_tables simulator exit (see $$d/sim.log)" > $@; fi
	@cat $@

# -----------------------------------------------------------------------------
# Coverage: line and branch coverage of the engine from Verilator runs
# -----------------------------------------------------------------------------
# One build a testbench and one run a test, each a make target of the job
# server, then the report. The bound checkers are left out of these builds.
# Verilator evaluates $past at the first clock tick before any reset edge,
# where a_reset_empty of the FIFO checker fails, and the checkers run in every
# make fdw-test run.
FDW_COV      := $(BUILD)/fdw_coverage
FDW_COV_RUNS := $(FDW_COV)/unit_fdw_weight/coverage.dat $(foreach t,$(FDW_TESTS),$(FDW_COV)/$(t)/coverage.dat)
CI_DIRS      += $(FDW_COV)
CI_FIRST     += $(FDW_COV)/top/sim $(FDW_COV)/unit_fdw_weight/sim
fdw_no_checkers = mkdir -p $(FDW_COV) && sed '/^-f rtl\/check\//d' $(1) > $(2)

$(FDW_COV)/unit_fdw_weight/sim:
	@$(call fdw_no_checkers,dv/unit/fdw_weight/tb.f,$(FDW_COV)/fdw_weight.f); \
	 scripts/coverage.sh build $(@D) $(FDW_COV)/fdw_weight.f tb_fdw_weight
$(FDW_COV)/top/sim:
	@$(call fdw_no_checkers,$(FDW_TB_F),$(FDW_COV)/fdw_tb.f); \
	 scripts/coverage.sh build $(@D) $(FDW_COV)/fdw_tb.f tb_fdw_top
$(FDW_COV)/unit_fdw_weight/coverage.dat: $(FDW_COV)/unit_fdw_weight/sim
	@$(PYTHON) dv/model/cpr_fdw_vectors.py --out $(@D)/vectors.txt > $(@D)/vectors.log 2>&1; \
	 COVERAGE_WALL=$(TEST_WALL) SEED=$(SEED) scripts/coverage.sh run $(@D) $< +vectors=vectors.txt
$(FDW_COV)/fdw_%/coverage.dat: $(FDW_COV)/top/sim
	@mkdir -p $(@D); $(call test_stim,fdw_$*,dv/model/cpr_fdw_stim.py,$(@D)); \
	 COVERAGE_WALL=$(TEST_WALL) SEED=$(SEED) scripts/coverage.sh run $(@D) $< +stim=test.stim +log=observed.log

fdw-coverage-report: $(FDW_COV_RUNS)
	@PYTHON=$(PYTHON) scripts/fdw_coverage.sh $(FDW_COV) $(FDW_COV_RUNS)

fdw-coverage:
	@rm -rf $(FDW_COV)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) fdw-coverage-report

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

# -----------------------------------------------------------------------------
# Layout: synthesis, then placement and routing of the whole engine
# -----------------------------------------------------------------------------
FDW_PNR_VARS ?=
FDW_PNR_DIR   = $(BUILD)/pnr/$(FDW_TOP)
FDW_RESULTS   = $(FDW_PNR_DIR)/flow/results/ihp-sg13g2/$(FDW_TOP)/base

.PHONY: pnr-fdw
pnr-fdw: SYN_UNITS = $(FDW_SYN_UNITS)
pnr-fdw:
	@mkdir -p $(FDW_PNR_DIR)
	$(call syn_run,$(FDW_RTL_F),$(FDW_TOP),syn/cpr_top.sdc,$(FDW_PNR_DIR)/$(FDW_TOP).v,$(FDW_PNR_DIR)/stat.txt,$(FDW_PNR_DIR)/synth.log,$(FDW_SYN_LIBS),$(SYN_LEF),-D CPR_SRAM_MACROS) \
	  || { tail -40 $(FDW_PNR_DIR)/synth.log; exit 1; }
	@grep -E '$(SYN_FIGURES)' $(FDW_PNR_DIR)/synth.log
	@for macro in $$(grep -o 'RM_IHPSG13_[0-9]P_[0-9]*x[0-9]*_c[0-9]_bm_bist' $(FDW_PNR_DIR)/$(FDW_TOP).v | sort -u); do \
	   grep -q "$$macro" syn/cpr_fdw_config.mk || { echo "pnr-fdw: $$macro is missing from the SRAM macros of the layout"; exit 1; }; done
	$(call pnr_run,syn/cpr_fdw_config.mk,$(FDW_PNR_DIR)/$(FDW_TOP).v,$(FDW_PNR_DIR)/flow,$(FDW_PNR_DIR)/flow.log,DESIGN_NAME=$(FDW_TOP) $(FDW_PNR_VARS)) \
	  || { tail -40 $(FDW_PNR_DIR)/flow.log; exit 1; }
	$(PYTHON) scripts/pnr_report.py $(FDW_PNR_DIR)/flow

# -----------------------------------------------------------------------------
# Gate-level simulation of the engine netlist from unknown values
# -----------------------------------------------------------------------------
# The testbench runs as make gls runs the router's, with the engine's known
# check bound to the netlist top.
FDW_GLS_TEST    ?= fdw_smoke
FDW_GLS_NETLIST ?= $(FDW_PNR_DIR)/$(FDW_TOP).v
FDW_GLS_DIR      = $(BUILD)/gls/$(FDW_GLS_TEST)
FDW_GLS_MODELS   = $(PDK_CELLS)/verilog/sg13g2_stdcell.v $(PDK_CELLS)/verilog/sg13g2_udp.v \
                   $(FDW_MACRO_MODELS)

# $(call fdw_gls_tb,DIR,FILES): the testbench's file list for a netlist in DIR,
# with FILES added. The testbench writes counters of the control unit by
# hierarchical reference, which a flat netlist does not hold, so a copy of it
# without those writes is compiled, and a stimulus that uses them is refused.
fdw_gls_tb = sed -e '/^-f rtl\//d' -e "s|^dv/tb/tb_fdw_top.sv\$$|$(1)/tb_fdw_top.sv|" $(FDW_TB_F) > $(1)/tb.f && \
             cat $(2) >> $(1)/tb.f && \
             sed '/u_dut\.u_ctrl\.u_counters\./d' dv/tb/tb_fdw_top.sv > $(1)/tb_fdw_top.sv
fdw_no_deposit = ! grep -q '^@[0-9]* deposit ' $(1) || { echo "$(2): the stimulus writes counters, which the netlist cannot take"; exit 1; }

.PHONY: gls-fdw
gls-fdw:
	@[[ -f $(FDW_GLS_NETLIST) ]] || { echo "gls-fdw: no netlist $(FDW_GLS_NETLIST), run make pnr-fdw first"; exit 1; }
	@d=$(FDW_GLS_DIR); rm -rf $$d; mkdir -p $$d; \
	 $(call fdw_gls_tb,$$d,dv/gls/fdw_gls.f); \
	 if [[ -f dv/tests/cases/$(FDW_GLS_TEST).stim ]]; then cp dv/tests/cases/$(FDW_GLS_TEST).stim $$d/test.stim; \
	 else $(PYTHON) dv/model/cpr_fdw_stim.py $(FDW_GLS_TEST) --out $$d/test.stim > $$d/stim.log 2>&1; fi; \
	 if [[ -s $$d/test.stim ]]; then $(call fdw_no_deposit,$$d/test.stim,gls-fdw); fi; \
	 if [[ ! -s $$d/test.stim ]]; then echo "FAIL $(FDW_GLS_TEST) no stimulus (see $$d/stim.log)" > $$d/result; \
	 elif ! $(call sim_gls,$$d/tb.f,$(FDW_GLS_NETLIST),$(FDW_GLS_MODELS),FUNCTIONAL,tb_fdw_top,$(SEED),+stim=$$d/test.stim +log=$$d/observed.log,$$d/sim.log); then \
	   echo "FAIL $(FDW_GLS_TEST) simulator exit (see $$d/sim.log)" > $$d/result; \
	 else $(PYTHON) dv/model/cpr_fdw_compare.py $(FDW_GLS_TEST) --stim $$d/test.stim --log $$d/observed.log > $$d/compare.log 2>&1; \
	   scripts/verdict.sh $(FDW_GLS_TEST) $$d/compare.log > $$d/result; fi; \
	 grep -h 'cpr_known_check' $$d/sim.log; cat $$d/result; grep -q '^PASS' $$d/result

# -----------------------------------------------------------------------------
# Equivalence of the routed engine with its RTL
# -----------------------------------------------------------------------------
# The proof runs in two steps: the synthesized netlist that the layout started
# from against the RTL, with the hints of its run, and then the routed netlist
# against that synthesized netlist. Each step shows that every power-up of
# its netlist acts as one of its reference, so the two together show it for
# the routed netlist and the RTL. A single step from the RTL to the routed
# netlist left 433 compare points undecided at its limit of 3,600 s, where
# the two steps take a few minutes, because the repairs of the layout rebuild
# logic that the hints of the synthesis run do not describe.
FDW_EQ_SYNTH   ?= $(FDW_PNR_DIR)/$(FDW_TOP).v
FDW_EQ_HINTS   ?= $(dir $(FDW_EQ_SYNTH))hints
FDW_EQ_NETLIST ?= $(FDW_RESULTS)/6_final.v
FDW_EQ_DIR     ?= $(BUILD)/eq_fdw

.PHONY: eq-fdw
eq-fdw:
	@for file in $(FDW_EQ_SYNTH) $(FDW_EQ_NETLIST); do \
	   [[ -f $$file ]] || { echo "eq-fdw: no netlist $$file, run make pnr-fdw first"; exit 1; }; done
	@[[ -d $(FDW_EQ_HINTS) ]] || { echo "eq-fdw: no hints $(FDW_EQ_HINTS)"; exit 1; }
	@rm -rf $(FDW_EQ_DIR) && mkdir -p $(FDW_EQ_DIR)/rtl $(FDW_EQ_DIR)/layout
	$(call eq_ref,$(FDW_RTL_F),$(FDW_TOP),$(FDW_SYN_LIBS),-D CPR_SRAM_MACROS,$(FDW_EQ_DIR)/ref.v,$(FDW_EQ_DIR)/ref.log) \
	  || { cat $(FDW_EQ_DIR)/ref.log; exit 1; }
	$(call eq_run,$(FDW_EQ_DIR)/rtl,$(FDW_EQ_DIR)/ref.v,$(FDW_EQ_SYNTH),$(FDW_EQ_HINTS),$(FDW_TOP),$(FDW_SYN_LIBS),$(FDW_EQ_DIR)/rtl/eq.log) \
	  || { tail -30 $(FDW_EQ_DIR)/rtl/eq.log; echo "eq-fdw: synthesized netlist differs from the RTL or is undecided"; exit 1; }
	@echo "eq-fdw: synthesized netlist equal to the RTL"
	cp $(FDW_EQ_SYNTH) $(FDW_EQ_DIR)/synth.v && cp $(FDW_EQ_DIR)/ref.v.boxes $(FDW_EQ_DIR)/synth.v.boxes
	$(call eq_run,$(FDW_EQ_DIR)/layout,$(FDW_EQ_DIR)/synth.v,$(FDW_EQ_NETLIST),$(FDW_EQ_HINTS),$(FDW_TOP),$(FDW_SYN_LIBS),$(FDW_EQ_DIR)/layout/eq.log,gates) \
	  || { tail -30 $(FDW_EQ_DIR)/layout/eq.log; echo "eq-fdw: routed netlist differs from the synthesized one or is undecided"; exit 1; }
	@echo "eq-fdw: routed netlist equal to the synthesized netlist"
	@echo "eq-fdw: passed"

# -----------------------------------------------------------------------------
# Power of the routed engine from simulated activity
# -----------------------------------------------------------------------------
# The routed netlist runs a window of the fdw_load stimulus and the same
# window of an idle run, which is that stimulus without its packets. Cycle
# timing follows make power.
FDW_POWER_DIR        = $(BUILD)/power_fdw
FDW_POWER_START     ?= 8000
FDW_POWER_CYCLES    ?= 4096
FDW_POWER_FROM_NS    = $(shell echo $$(( 2 * ($(FDW_POWER_START) + 33) )))
FDW_POWER_FAST_LIBS  = $(PDK_CELLS)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
                       $(foreach m,$(FDW_MACROS),$(PDK_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
FDW_POWER_UNITS     := cpr_fdw_ingress u_ingress/ cpr_fdw_tables u_tables/ cpr_fdw_phase u_phase/ \
                       cpr_fdw_rotor u_rotor/ cpr_fdw_lanes u_lanes/ cpr_fdw_egress u_egress/ \
                       cpr_fdw_ctrl u_ctrl/

.PHONY: power-fdw
power-fdw:
	@for file in 6_final.v 6_final.odb 6_final.sdc 6_final.spef; do \
	   [[ -f $(FDW_RESULTS)/$$file ]] || { echo "power-fdw: no $(FDW_RESULTS)/$$file, run make pnr-fdw first"; exit 1; }; done
	@rm -rf $(FDW_POWER_DIR) && mkdir -p $(FDW_POWER_DIR)
	@$(call fdw_gls_tb,$(FDW_POWER_DIR),dv/gls/fdw_activity.f)
	$(PYTHON) dv/model/cpr_fdw_stim.py fdw_load --out $(FDW_POWER_DIR)/load.stim > $(FDW_POWER_DIR)/stim.log 2>&1
	@$(call fdw_no_deposit,$(FDW_POWER_DIR)/load.stim,power-fdw)
	grep -v ' pkt ' $(FDW_POWER_DIR)/load.stim > $(FDW_POWER_DIR)/idle.stim
	@for window in load idle; do \
	   d=$(FDW_POWER_DIR)/$$window; mkdir -p $$d; \
	   $(call sim_activity,$(FDW_POWER_DIR)/tb.f,$(FDW_RESULTS)/6_final.v,$(FDW_GLS_MODELS),FUNCTIONAL,tb_fdw_top,$(SEED),+stim=$(FDW_POWER_DIR)/$$window.stim +log=$$d/observed.log +activity_start=$(FDW_POWER_START) +activity_cycles=$(FDW_POWER_CYCLES),$$d/sim.log,$$d/activity.saif,tb_fdw_top.u_dut,$(FDW_POWER_FROM_NS)) \
	     || { tail -20 $$d/sim.log; echo "power-fdw: $$window simulation failed"; exit 1; }; \
	   grep 'cpr_activity_window:' $$d/sim.log || { echo "power-fdw: $$window run ended before its window"; exit 1; }; \
	   $(PYTHON) scripts/power_saif.py --scope tb_fdw_top/u_dut $$d/activity.saif $$d/activity.txt || exit 1; \
	   POWER_ODB=$(FDW_RESULTS)/6_final.odb POWER_SDC=$(FDW_RESULTS)/6_final.sdc \
	   POWER_SPEF=$(FDW_RESULTS)/6_final.spef POWER_ACTIVITY=$$d/activity.txt \
	   POWER_REPORT=$$d/power.rpt POWER_UNITS="$(FDW_POWER_UNITS)" \
	   SLOW_LIB_FILES="$(FDW_SYN_LIBS)" FAST_LIB_FILES="$(FDW_POWER_FAST_LIBS)" \
	   $(call pnr_script,syn/cpr_power.tcl,$$d/power.log) \
	     || { tail -20 $$d/power.log; echo "power-fdw: $$window analysis failed"; exit 1; }; \
	   grep -h 'Activity set' $$d/power.log; \
	 done
	$(PYTHON) scripts/power_report.py $(FDW_POWER_DIR)/load/power.rpt $(FDW_POWER_DIR)/idle/power.rpt \
	  --units $(filter cpr_%,$(FDW_POWER_UNITS))
