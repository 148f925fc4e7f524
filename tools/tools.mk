# =============================================================================
# tools.mk : commands of the simulator, synthesis, router and checker
# =============================================================================

# Simulator
SIM            ?= poppy
SIM_THREADS    ?= 1
SIM_FLAGS      ?= --threads $(SIM_THREADS)
# The tests' runs cap the threads on which poppy builds the design beside the
# simulating one, one per processor without the cap. Capped to one, both stay
# busy through a run (user time 1.6 to 1.9 times the wall time), so one such
# run holds SIM_SLOTS slots of make's job server.
SIM_BUILD_THREADS ?= 1
SIM_SLOTS      ?= 2
# $(call sim_run,FILELIST,TOP,SEED,PLUSARGS,LOG)
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) --build-threads $(SIM_BUILD_THREADS) $(4) > $(5) 2>&1
# $(call sim_run_random,FILELIST,TOP,SEED,PLUSARGS,LOG,MODULE): random two-state start
sim_run_random = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) --build-threads $(SIM_BUILD_THREADS) \
                 --two-state=random:$(3) --two-state-module $(6) $(4) > $(5) 2>&1

# $(call sim_gls,FILELIST,NETLIST,MODELS,DEFINES,TOP,SEED,PLUSARGS,LOG): a gate netlist
# in four states from unknown values, without specify blocks
sim_gls = $(SIM) sim -f $(1) $(2) $(3) $(foreach define,$(4),-D$(define)) -nospecify \
          --top $(5) --seed $(6) $(SIM_FLAGS) $(7) > $(8) 2>&1

# $(call sim_activity,FILELIST,NETLIST,MODELS,DEFINES,TOP,SEED,PLUSARGS,LOG,SAIF,SCOPE,FROM_NS):
# as sim_gls, and the toggles of every net of SCOPE from FROM_NS to the end of
# the run go to SAIF. The start is counted in the 10 ps precision that the
# kit's cell models set.
sim_activity = $(SIM) sim -f $(1) $(2) $(3) $(foreach define,$(4),-D$(define)) -nospecify \
               --top $(5) --seed $(6) $(SIM_FLAGS) --activity $(9) --activity-scope $(10) \
               --activity-from $$(( $(11) * 100 )) $(7) > $(8) 2>&1

# A build error of the simulator, as against a failed check at run time
SIM_BUILD_ERROR = ^[^ ]+:[0-9]+: error:

# Formal proofs (SymbiYosys): Yosys, and slang inside its read_slang, run
# passes on a thread per processor unless capped. Capped, a proof runs on
# one processor and takes one slot of make's job server.
export YOSYS_MAX_THREADS ?= 1

# Synthesis
SYN            ?= gatesyn
SYN_THREADS    ?= $(shell nproc)
# $(call syn_elab,FILELIST,TOP,LOG)
syn_elab = $(SYN) lint --top $(2) --rules chip --no-latches -f $(1) > $(3) 2>&1
SYN_CLOCK_GATE ?= sg13g2_lgcp_1
SYN_GATE_BITS  ?= 8:64
# $(call syn_run,FILELIST,TOP,SDC,NETLIST,STATS,LOG,LIBS,LEF,DEFINES)
# Modules of SYN_UNITS keep their hierarchy, enables of eight or more bits
# become clock gates, and the hints for eqcheck go to the folder hints beside
# the netlist. The library marks its clock gate dont_use, so it is named here.
syn_run = $(SYN) --top $(2) $(foreach lib,$(7),--lib $(lib)) --lef $(8) --sdc $(3) \
          --same-polarity --threads $(SYN_THREADS) $(foreach unit,$(SYN_UNITS),--keep $(unit)) \
          --clock-gate $(SYN_CLOCK_GATE) --clock-gate-bits $(SYN_GATE_BITS) --hints $(dir $(4))hints \
          $(9) --stat $(5) -o $(4) -f $(1) > $(6) 2>&1
# Lines of a synthesis log that carry the figures
SYN_FIGURES    = FLOW-040|FLOW-041|FLOW-042|SEQ-011
# Lines of a synthesis log that mean failure
SYN_ERRORS     = ^Error|^ERROR|error:

# Router and equivalence
PNR            ?= laypnr
EQ             ?= eqcheck
EQ_THREADS     ?= 2
EQ_WALL        ?= 3600
# $(call eq_ref,FILELIST,TOP,LIBS,DEFINES,REFERENCE,LOG): the RTL as a reference
eq_ref = $(SYN) ref --top $(2) $(foreach lib,$(3),--lib $(lib)) $(4) --findings $(5).findings \
         -o $(5) -f $(1) > $(6) 2>&1
# $(call eq_run,WORK,REFERENCE,NETLIST,HINTS,TOP,LIBS,LOG[,GATES]): HINTS may be empty,
# and GATES set to any word takes a gate netlist of library cells as the reference
# eqcheck refuses links and inputs in the folder it runs in, so the inputs are
# copied to WORK/in and it runs in the real path of WORK. Clock gates of the
# netlist stand for the enables of the RTL (clock_gates: as_enables), and
# registers are matched after the reset (mode: replace). Only exit 0 passes.
eq_run = rm -rf $(1)/in $(1)/eqcheck.work.* && mkdir -p $(1)/in && \
         cp $(2) $(2).boxes $(1)/in/ && cp $(3) $(1)/in/netlist.v && $(if $(4),cp -r $(4) $(1)/in/hints &&) \
         printf '%s\n' \
           "input_paths:" \
           "  - ['in/$(notdir $(2))', 'in/$(notdir $(2)).boxes']" \
           "  - ['in/netlist.v', 'in/$(notdir $(2)).boxes']" \
           "verilog_design1_top: '$(5)'" \
           "verilog_design2_top: '$(5)'" \
           "liberty_files: [$(subst $(eq_space),$(eq_comma) ,$(foreach lib,$(6),'$(lib)'))]" \
           "mode: replace" \
           "golden_x: free" \
           "coarse_cells: $(if $(8),false,true)" \
           "clock: ['clk']" \
           "clock_gates: as_enables" \
           $(if $(4),"hints: ['in/hints']") \
           "threads: $(EQ_THREADS)" \
           "budget_wall_s: $(EQ_WALL)" \
           "report_json: 'report.json'" > $(1)/job.yaml && \
         cd $$(realpath $(1)) && $(EQ) --config job.yaml > $(abspath $(7)) 2>&1
eq_comma := ,
eq_space := $(subst ,, )

# -----------------------------------------------------------------------------
# Layout: the stock OpenROAD flow with laypnr as its OpenROAD executable
# -----------------------------------------------------------------------------
PNR_EXE        ?= $(shell command -v $(PNR))
PNR_FLOW       ?= $(FLOW_HOME)/Makefile
PNR_CORES      ?= 4
# $(call pnr_script,SCRIPT,LOG): an OpenROAD script on its own
pnr_script = $(PNR_EXE) -no_init -exit $(1) > $(2) 2>&1
# $(call pnr_flow,CONFIG,WORK,VARIABLES): the flow's make, free of the caller's flags
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL make --no-print-directory -f $(PNR_FLOW) \
           DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
           OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(3)
# $(call pnr_run,CONFIG,NETLIST,WORK,LOG,VARIABLES)
# The netlist and the layout SDC are put in place of the flow's synthesis
# results and marked as old (-o), so a second call goes on from the last stage
# it finished. A change of netlist, SDC or layout settings starts afresh. A
# configuration may include the config.mk beside it, which counts as a setting.
pnr_run = res=$$($(call pnr_flow,$(1),$(3),$(5)) -s print-RESULTS_DIR print-SDC_FILE print-PDN_TCL > $(4) 2>&1 && \
            sed -n 's/^RESULTS_DIR: //p' $(4)); \
          sdc=$$(sed -n 's/^SDC_FILE: //p' $(4)); pdn=$$(sed -n 's/^PDN_TCL: //p' $(4)); \
          [[ -n "$$res" && -f "$$sdc" && -f "$$pdn" ]] || { echo "layout: no results folder, SDC or grid" >> $(4); exit 1; }; \
          key=$$(cat $(2) $$sdc $(dir $(1))*.tcl $(dir $(1))config.mk $(1) <(echo "$(5)") | md5sum); \
          if [[ "$$key" != "$$(cat $(3)/inputs.md5 2>/dev/null)" ]]; then \
            rm -rf $(3)/results $(3)/logs $(3)/reports $(3)/objects; mkdir -p $$res; \
            cp $(2) $$res/1_2_yosys.v; cp $$sdc $$res/1_2_yosys.sdc; echo "$$key" > $(3)/inputs.md5; fi; \
          $(call pnr_flow,$(1),$(3),$(5) SYNTH_NETLIST_FILES=$(abspath $(2))) \
            -o $$res/1_2_yosys.v -o $$res/1_2_yosys.sdc finish > $(4) 2>&1
