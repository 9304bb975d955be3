# ============================================================================
# tools.mk : simulator and synthesis command lines
# ============================================================================

# ============================================================================
# Simulator
# ============================================================================
SIM_TOOL   := poppy

# Runs are single-threaded because make starts them side by side. The cache
# keeps one compiled image per set of sources, so the tests of one testbench
# compile it once.
SIM_FLAGS   = --threads 1 --cache $(BUILD)/sim-cache

# $(call sim_run,FILE_LIST,TOP,SEED,PLUSARGS)
sim_run     = $(SIM_TOOL) sim $(SIM_FLAGS) -F $(1) --top $(2) --seed $(3) -initreg random:$(3) $(4)

# $(call sim_elab,FILE_LIST,TOP) elaborates a testbench without running it
sim_elab    = $(SIM_TOOL) elab $(SIM_FLAGS) -F $(1) --top $(2)

# Without -initreg every register and every sequential cell table starts at X.
# $(call sim_run_x,FILE_LIST,TOP,SEED,PLUSARGS)
sim_run_x   = $(SIM_TOOL) sim $(SIM_FLAGS) -F $(1) --top $(2) --seed $(3) $(4)

# A netlist runs from X on the cell models with their specify blocks off, so
# every cell switches in zero time and no timing check runs.
# $(call sim_gate_run,FILE_LIST,TOP,SEED,PLUSARGS,NETLIST,CELL_MODELS)
sim_gate_run = $(SIM_TOOL) sim $(SIM_FLAGS) -nospecify -F $(1) $(5) $(addprefix -v ,$(6)) \
               --top $(2) --seed $(3) $(4)

# ============================================================================
# Elaboration check
# ============================================================================
ELAB_TOOL  := gatesyn

# Without --rules and --no-latches the check passes latches, loops and bad
# drivers. --portable applies the same rules to logic that no output reads.
# $(call elab_check,TOP,FILE_LIST)
elab_check  = $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches --portable -D SYNTHESIS -F $(2)

# ============================================================================
# Synthesis
# ============================================================================
SYNTH_TOOL := gatesyn

# The run record turns an SDC line that could not run into a failed run
# instead of a warning. The script writes the slack of an ideal clock to the
# summary, and FLOW-040 adds the slack estimated after layout.
# $(call synth_run,TOP,SDC,OUT_DIR,LIBS,DONT_USE,INCLUDE_DIR,SOURCES,RESETS)
synth_run   = SYNTH_LIBS='$(4)' SYNTH_DONT_USE='$(5)' SYNTH_INCLUDE='$(6)' SYNTH_SOURCES='$(7)' \
              SYNTH_RESETS='$(8)' \
              $(SYNTH_TOOL) --run-record $(3)/run.json tools/synth.tcl $(1) $(2) $(3) \
                > $(3)/synth.log 2>&1 \
              && grep -h '\[FLOW-040\]' $(3)/synth.log \
                 | sed 's/^.*\[FLOW-040\] /layout_estimate /' >> $(3)/summary.txt

# ============================================================================
# Place and route
# ============================================================================
PNR_TOOL   := laypnr

# The stock flow runs on the router, with the synthesis netlist in place of
# its own synthesis. MAKEFLAGS is cleared so that the options of this make do
# not reach the flow's.
# $(call pnr_run,CONFIG,WORK_DIR,NETLIST)
pnr_run     = cd $(abspath $(2)) && MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
                DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
                OPENROAD_EXE=$$(command -v $(PNR_TOOL)) SYNTH_NETLIST_FILES=$(abspath $(3)) \
                finish > $(abspath $(2))/flow.log 2>&1

# ============================================================================
# Equivalence
# ============================================================================
EQUIV_TOOL   := eqcheck
EQUIV_WALL_S ?= 1800

# The checker refuses inputs in its working folder and paths through links,
# so the job runs in the real path of OUT_DIR with the reference, the netlist
# and the stages of synthesis one folder below. Registers are matched freely
# and an x of the reference must hold for any value. Every clock is listed.
# A block with several clocks needs CLOCK_GUARD off, which adds control_rule:
# off, because eqcheck otherwise ends such a job without an answer (exit 2,
# control-hazard). Glitches on clocks and clears and the clock crossings are
# then not checked, and the verdict line says so. Only exit 0 passes, and the
# verdict line is printed.
# $(call equiv_run,TOP,CLOCKS,LIBS,INCLUDE_DIR,SOURCES,NETLIST,STAGES,OUT_DIR,CLOCK_GUARD)
EQUIV_COMMA := ,
equiv_list   = $(subst ' ','$(EQUIV_COMMA) ',$(patsubst %,'%',$(1)))
equiv_run    = rm -rf $(8) && mkdir -p $(8)/in && out=$$(cd $(8) && pwd -P) &&                 \
               $(SYNTH_TOOL) ref --top $(1) $(addprefix --lib ,$(3)) -I $(4) -o $$out/in/ref.v  \
                 --findings $$out/in/findings.txt $(5) > $$out/ref.log 2>&1 &&                 \
               cp $(6) $$out/in/netlist.v && cp -r $(7) $$out/in/stages &&                     \
               { echo "input_paths:";                                                          \
                 echo "  - ['in/ref.v', 'in/ref.v.boxes']";                                    \
                 echo "  - ['in/netlist.v', 'in/ref.v.boxes']";                                \
                 echo "verilog_design1_top: '$(1)'";                                           \
                 echo "verilog_design2_top: '$(1)'";                                           \
                 echo "liberty_files:";                                                        \
                 $(foreach lib,$(3),echo "  - '$(lib)'";)                                      \
                 echo "mode: replace";                                                         \
                 echo "golden_x: free";                                                        \
                 echo "coarse_cells: true";                                                    \
                 echo "clock: [$(call equiv_list,$(2))]";                                      \
                 $(if $(filter off,$(9)),echo "control_rule: off";)                            \
                 echo "hints: ['in/stages']";                                                  \
                 echo "budget_wall_s: $(EQUIV_WALL_S)";                                        \
                 echo "report_json: 'report.json'";                                            \
                 echo "log_file: 'equiv.log'"; } > $$out/job.yaml &&                           \
               cd $$out && { $(EQUIV_TOOL) --config job.yaml > run.log 2>&1; rc=$$?;           \
                 grep -h -m 1 'Verdict:' run.log | sed 's/^.*Verdict: //'; exit $$rc; }
