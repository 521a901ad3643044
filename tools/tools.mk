TEAM_TOOLS := poppy gatesyn laypnr eqcheck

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
# SYNTH_RUN(top, file list, constraints, reset port, output folder) writes the
# netlist <top>.v and the reports that SYNTH_SUMMARY(output folder, log) checks
# and sums up into summary.txt.
SYNTH_PDK_DIRS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib \
                 $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
SYNTH_RUN = gatesyn tools/synth.tcl top=$(1) list=$(2) sdc=$(3) reset=$(4) out=$(5) threads=$(JOBS)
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
            OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) \
            -o $(abspath $(4))/1_2_yosys.v -o $(abspath $(4))/1_2_yosys.sdc $(5)

# ==============================================================================
# VERSIONS
# ==============================================================================
TEAM_TOOL_VERSIONS = for tool in $(TEAM_TOOLS); do $$tool --version | head -1; done
