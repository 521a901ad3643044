TEAM_TOOLS := poppy gatesyn laypnr eqcheck
EMPTY :=
SPACE := $(EMPTY) $(EMPTY)
COMMA := ,

# ==============================================================================
# SIMULATION
# ==============================================================================
# SIM_RUN(file list, top module, seed, extra words) compiles and runs at once.
# The DPI sources are compiled by the simulator, and zlib is loaded beside them
# as a shared library because the simulator takes no linker flags.
SIM_LIBZ = $(basename $(abspath $(shell $(CC) -print-file-name=libz.so)))
SIM_DPI = $(if $(DPI_SOURCES),$(DPI_SOURCES) -sv_lib $(SIM_LIBZ))
SIM_RUN = poppy sim -f $(1) $(SIM_DPI) --top $(2) --seed $(3) $(4)

# SIM_RANDOM_START(seed, module) starts every instance of the module from
# random two-state register and memory contents.
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# SIM_GATE_LEVEL runs a netlist with the cell models' timing left out.
SIM_GATE_LEVEL := -nospecify

# Report words of the simulator for $error, $fatal and failed assertions
SIM_FAIL_PATTERN := ERROR:|FATAL:|assertion failed

# ==============================================================================
# ELABORATION CHECK
# ==============================================================================
# The SRAM macros and the clock gate cell are read from the PDK as trusted
# models. The clock gate wrapper stays a black box, so the latch of its
# simulation model is not seen.
ELAB_PDK_DIRS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog \
                $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
ELAB_MODELS = $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_*.v) \
              $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
              $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v
ELAB_RUN = gatesyn lint --top kz_top --rules chip --no-latches --blackbox kz_icg \
           $(addprefix --ours ,$(ELAB_MODELS)) -f $(RTL_LIST)

# ==============================================================================
# SYNTHESIS
# ==============================================================================
# SYNTH_RUN(top, file list, constraints, reset port, output folder, stages
# folder, kept modules) writes the netlist <top>.v and the reports that
# SYNTH_SUMMARY(output folder, log) checks and sums up into summary.txt. The
# last two are optional. The stages guide the equivalence checker. Modules
# named in the last one keep their ports, and the netlist its hierarchy.
SYNTH_PDK_DIRS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib \
                 $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
SYNTH_RUN = gatesyn tools/synth.tcl top=$(1) list=$(2) sdc=$(3) reset=$(4) out=$(5) threads=$(JOBS) \
            $(if $(6),stages=$(6)) $(if $(7),keep=$(subst $(SPACE),$(COMMA),$(strip $(7))))
SYNTH_SUMMARY = python3 tools/synth_summary.py $(1) $(2)

# ==============================================================================
# PLACE AND ROUTE
# ==============================================================================
# PNR_RUN(work folder, design, netlist, results folder, target) runs the
# OpenROAD flow scripts on our netlist. The flow's synthesis results must be
# in the results folder already. They are named with -o, so that make takes
# them as they are and does not run the flow's own synthesis.
PNR_EXE = $(shell command -v laypnr)
PNR_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(1)) \
            DESIGN_NAME=$(2) SYNTH_NETLIST_FILES=$(abspath $(3)) \
            OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
            -o $(abspath $(4))/1_2_yosys.v -o $(abspath $(4))/1_2_yosys.sdc $(5)

# ==============================================================================
# EQUIVALENCE
# ==============================================================================
# The checker is run in the folder of the job, with every input in the folder
# in/ below it, because it refuses inputs in its working folder and paths
# through links. The SRAM macros are library cells without a function, so
# they are compared at their pins.
EQ_KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref
EQ_LIBS = $(EQ_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
          $(sort $(wildcard $(EQ_KIT)/sg13g2_sram/lib/RM_IHPSG13_*_bm_bist_slow_1p08V_125C.lib))

# EQ_REF(top, file list, job folder, boxed modules) writes the RTL as the
# reference in/ref.v, with the checker's notes on it in in/findings.txt. The
# modules of the last argument are black boxes, whose ports go to
# in/ref.v.boxes and are compared at their pins.
EQ_REF = gatesyn ref --top $(1) $(addprefix --lib ,$(EQ_LIBS)) $(addprefix --blackbox ,$(4)) -f $(2) \
           -o $(3)/in/ref.v --findings $(3)/in/findings.txt

# EQ_JOB(top, golden file, candidate file, hints folder, job folder) writes the
# job. The files are named as in in/. Reads past the end of an array are x in
# the RTL (findings kind x), and the netlist may give any value there.
EQ_JOB = { \
  echo "input_paths:"; \
  echo "  - ['in/$(2)', 'in/ref.v.boxes']"; \
  echo "  - ['in/$(3)', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(subst $(SPACE),$(COMMA)$(SPACE),$(patsubst %,'%',$(EQ_LIBS)))]"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "coarse_cells: $(if $(filter ref.v,$(2)),true,false)"; \
  echo "clock: ['clk_i']"; \
  $(if $(4),echo "hints: ['in/$(4)']";) \
  echo "budget_wall_s: $(EQ_BUDGET)"; \
  echo "threads: $(EQ_THREADS)"; \
  echo "report_json: 'report.json'"; \
  } > $(5)/job.yaml

# EQ_RUN(job folder) exits 0 only for a proof. 1 is a difference and 2 no
# answer. EQ_VERDICT_PATTERN finds the verdict line in the log.
EQ_RUN = cd $(1) && eqcheck --config job.yaml
EQ_VERDICT_PATTERN := Verdict:

# ==============================================================================
# VERSIONS
# ==============================================================================
TEAM_TOOL_VERSIONS = for tool in $(TEAM_TOOLS); do $$tool --version | head -1; done
