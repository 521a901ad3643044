SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci
.SUFFIXES:

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
# A make started by a make with -j takes its job slots from that one, so that
# stages run side by side in ci share one limit.
sub_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(1))
TEST_TIMEOUT ?= 600
MODEL_TIMEOUT ?= 300
UNIT_SEED ?= 1

RTL_LIST := rtl/kz_top.f
SVA_LIST := rtl/sva/kz_sva.f
TOP_TB_LIST := dv/tb/kz_tb.f
TESTS_LIST := dv/tests/tests.list
KNOWN_ISSUES := dv/known_issues.list
DPI_SOURCES := $(sort $(wildcard dv/dpi/*.c))

include tools/tools.mk

# ==============================================================================
# FILE LISTS
# ==============================================================================
# Both lists are kept by hand, in compile order. The check fails when a source
# file of rtl/ or rtl/sva/ is missing from its list, so that a new file is
# never left out of lint, synthesis and the tests.
RTL_SOURCES = $(sort $(wildcard rtl/*.sv))
SVA_SOURCES = $(sort $(wildcard rtl/sva/*.sv))

.PHONY: filelists-check
filelists-check:
	@check() { \
	  list=$$1; shift; \
	  [ -f $$list ] || { echo "$$list is missing"; return 1; }; \
	  names=$$(sed -e '/^[[:space:]]*$$/d' $$list); \
	  missing=$$(comm -23 <(printf '%s\n' "$$@" | sort) <(sort -u <<< "$$names")); \
	  unknown=$$(comm -13 <(printf '%s\n' "$$@" | sort) <(sort -u <<< "$$names")); \
	  twice=$$(sort <<< "$$names" | uniq -d); \
	  for file in $$missing; do echo "$$file is not in $$list: add it to the list in compile order"; done; \
	  for file in $$unknown; do echo "$$list names $$file, which is not a source file of its folder"; done; \
	  for file in $$twice; do echo "$$list names $$file twice"; done; \
	  [ -z "$$missing$$unknown$$twice" ]; \
	}; \
	status=0; \
	check $(RTL_LIST) $(RTL_SOURCES) || status=1; \
	check $(SVA_LIST) $(SVA_SOURCES) || status=1; \
	exit $$status

# Per-unit file lists for synthesis, equivalence and coverage: packages and
# shared blocks in a fixed order, then the unit's files by name, with its own
# package ahead of the rest.
RTL_HEAD := rtl/kz_pkg.sv rtl/kz_crc_tables_pkg.sv rtl/kz_ram_1p.sv rtl/kz_ram_2p.sv \
            rtl/kz_fifo.sv rtl/kz_axis_slice.sv rtl/kz_rst_sync.sv rtl/kz_sync.sv rtl/kz_icg.sv rtl/kz_crc32_d8.sv \
            rtl/kz_crc32_d64.sv rtl/kz_crc16_hdr.sv
RTL_UNITS := regs power ingest ts_enc cam frame_build hot tier migrate read_port decomp cold_fetch
unit_files = $(sort $(filter %_pkg.sv,$(wildcard rtl/kz_$(1)*.sv))) \
             $(sort $(filter-out %_pkg.sv,$(wildcard rtl/kz_$(1)*.sv)))

# ==============================================================================
# LINT
# ==============================================================================
# The checkers read rst_ni in disable iff, which Verilator reports as a reset
# used both ways (SYNCASYNCNET). They build no logic, so that rule is off for
# the run with checkers only.
VERILATOR_LINT := verilator --lint-only -Wall --top-module kz_top
SLANG_LINT := slang -Werror --top kz_top

.PHONY: lint lint-tb
lint: filelists-check
	@status=0; \
	for command in "$(VERILATOR_LINT) -f $(RTL_LIST)" \
	               "$(VERILATOR_LINT) -Wno-SYNCASYNCNET -f $(RTL_LIST) -f $(SVA_LIST)" \
	               "$(SLANG_LINT) -f $(RTL_LIST)" \
	               "$(SLANG_LINT) -f $(RTL_LIST) -f $(SVA_LIST)"; do \
	  echo "== $$command"; \
	  $$command || { status=1; echo "lint step failed: $$command"; }; \
	done; \
	echo "== format check"; \
	$(MAKE) --no-print-directory format-check || { status=1; echo "lint step failed: format check"; }; \
	exit $$status

# Verilator must also build every testbench, for coverage. Its warnings are
# shown but do not fail this target, which is not part of ci.
VERILATOR_TB := verilator --lint-only --timing --assert --timescale 1ns/1ps -Wno-fatal

lint-tb: filelists-check
	@status=0; \
	for list in $(wildcard dv/unit/*/tb.f); do \
	  echo "== $$list"; \
	  $(VERILATOR_TB) --top-module tb -f $$list || status=1; \
	done; \
	echo "== $(TOP_TB_LIST)"; \
	$(VERILATOR_TB) --top-module kz_tb -f $(TOP_TB_LIST) $(DPI_SOURCES) || status=1; \
	exit $$status

# format-check fails when a file of rtl/ or rtl/sva/ differs from what the
# formatter writes with the committed settings, or when the formatter cannot
# parse it. The generated CRC table package is checked too, because its
# generator already writes it in this format.
FORMAT_FLAGS := rtl/verible_format.flags
FORMAT_FILES = $(sort $(wildcard rtl/*.sv rtl/sva/*.sv))
FORMAT_RUN = verible-verilog-format --flagfile=$(FORMAT_FLAGS) --failsafe_success=false

.PHONY: format format-check
format:
	$(FORMAT_RUN) --inplace $(FORMAT_FILES)

format-check:
	@test -f $(FORMAT_FLAGS) || { echo "$(FORMAT_FLAGS) is missing"; exit 1; }
	@status=0; count=0; \
	for file in $(FORMAT_FILES); do \
	  count=$$((count + 1)); \
	  $(FORMAT_RUN) $$file | diff -u $$file - \
	    || { status=1; echo "$$file differs from the formatter's output or does not parse"; }; \
	done; \
	if [ $$count -eq 0 ]; then echo "no files to check"; exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "format check failed, run make format"; exit 1; fi; \
	echo "format check: $$count files as the formatter writes them"

# ==============================================================================
# ELABORATION CHECK
# ==============================================================================
.PHONY: elab
elab: filelists-check
	@for dir in $(ELAB_PDK_DIRS); do \
	  test -d "$$dir" || { echo "PDK models not found in '$$dir', set PDK_ROOT"; exit 1; }; \
	done
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_RUN) 2>&1 | tee $(BUILD_DIR)/elab/elab.log

# ==============================================================================
# TESTS
# ==============================================================================
# Unit tests are the folders of dv/unit. Top-level tests are the lines of the
# tests list: name, seed and, optionally, random-start for a random initial
# state of the design.
TEST_DIR := $(BUILD_DIR)/test
UNIT_TESTS := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
TOP_TESTS := $(shell sed -e 's/\#.*//' $(TESTS_LIST) 2>/dev/null | awk 'NF { print $$1 }')
ACTIVITY_TEST := idle_activity
ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS) $(ACTIVITY_TEST)
FAIL_PATTERN := FAIL|Error|$(SIM_FAIL_PATTERN)

# make starts the tests in this order, the slowest first, so that none of them
# is left to run alone at the end. TEST_SLOW lists the longest tests, longest
# first, by the CPU time of a run of make test. The file time in each test's
# folder holds its wall, user and system seconds.
TEST_SLOW := idle_activity ts_bits_streams ts_read_offsets ts_read_resume_match ts_read_cold cold_read \
             ts_read_interleave ts_bits urgent_migration tiering_random_3 rate_ts_input tiering_random_2 \
             read_interleave_2 rate_lzss ts_ramp_streams tiering_random lzss_windows read_interleave \
             migrate_drain rate_decode_cold_ts q_full_hot rate_cold pressure_modes
in_order = $(foreach name,$(1),$(filter $(name),$(2))) $(filter-out $(1),$(2))
TEST_ORDER = $(call in_order,$(TEST_SLOW),$(ALL_TESTS))

top_field = $(shell sed -e 's/\#.*//' $(TESTS_LIST) | awk '$$1 == "$(1)" { print $$$(2) }')

# RTL_ROOT can name a copy of rtl/ whose own file lists point into it, such as
# a mutant's. Each test's list is then rewritten into the test's folder.
RTL_ROOT ?= rtl
test_list = $(if $(filter rtl,$(RTL_ROOT)),$(1),$(TEST_DIR)/$(2)/files.f)
copy_list = $(if $(filter rtl,$(RTL_ROOT)),:,mkdir -p $(TEST_DIR)/$(2) && { test ! -f $(1) \
  || sed -E 's|^(-f +)?rtl/|\1$(RTL_ROOT)/|' $(1) > $(TEST_DIR)/$(2)/files.f; })

# Every run must close with its test's own pass line, printed by the testbench
# after its final checks, so that a run which ends early fails even on exit 0.
# Unit testbenches and the activity test print PASS and their name, and
# top-level tests TEST <name> PASSED.
unit_pass = ^PASS $(1)(:.*)?$$
top_pass = ^TEST $(1) PASSED$$
pass_line = $(if $(filter $(1),$(UNIT_TESTS) $(ACTIVITY_TEST)),$(call unit_pass,$(1)),$(call top_pass,$(1)))

# run_test(name, file list, top module, seed, extra words) leaves PASS or FAIL
# in the test's result file and never stops make.
define run_test
mkdir -p $(TEST_DIR)/$(1); \
log=$(TEST_DIR)/$(1)/sim.log; \
if [ ! -f $(2) ]; then \
  echo "file list $(2) is missing" > $$log; status=1; \
else \
  echo "$(strip $(call SIM_RUN,$(2),$(3),$(4),$(5)))" > $$log; \
  TIMEFORMAT='%R %U %S'; \
  { time timeout -k 30 $(TEST_TIMEOUT) $(call SIM_RUN,$(2),$(3),$(4),$(5)) >> $$log 2>&1; } 2> $(TEST_DIR)/$(1)/time; \
  status=$$?; \
  [ $$status -ne 124 ] || echo "time-out after $(TEST_TIMEOUT) s" >> $$log; \
fi; \
if [ $$status -eq 0 ] && ! grep -E '$(call pass_line,$(1))' $$log > /dev/null; then \
  echo "no closing line '$(call pass_line,$(1))'" >> $$log; status=1; \
fi; \
if [ $$status -eq 0 ] && ! tail -n +2 $$log | grep -E '$(FAIL_PATTERN)' > /dev/null; then \
  echo PASS > $(TEST_DIR)/$(1)/result; \
else \
  echo FAIL > $(TEST_DIR)/$(1)/result; \
fi
endef

.PHONY: test test-run tests-check FORCE
test: tests-check
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory $(call sub_jobs,$(JOBS)) test-run
	@passed=0; failed=0; known=0; \
	for name in $(ALL_TESTS); do \
	  result=$$(cat $(TEST_DIR)/$$name/result 2>/dev/null || echo FAIL); \
	  reason=$$(sed -e 's/#.*//' $(KNOWN_ISSUES) 2>/dev/null \
	            | awk -v name=$$name '$$1 == name { $$1 = ""; print substr($$0, 2); exit }'); \
	  if [ "$$result" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    printf 'PASS        %s%s\n' $$name "$${reason:+  (listed as a known issue)}"; \
	  elif [ -n "$$reason" ]; then \
	    known=$$((known + 1)); printf 'KNOWN-FAIL  %s  (%s)\n' $$name "$$reason"; \
	  else \
	    failed=$$((failed + 1)); printf 'FAIL        %s  (%s)\n' $$name $(TEST_DIR)/$$name/sim.log; \
	  fi; \
	  [ ! -f $(TEST_DIR)/$$name/figure ] || sed -e 's/^/            /' $(TEST_DIR)/$$name/figure; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known issues failed as listed"; \
	[ $$((passed + failed + known)) -gt 0 ] || echo "no test ran"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$((passed + known)) -gt 0 ]

test-run: $(TEST_ORDER:%=$(TEST_DIR)/%/result)

$(UNIT_TESTS:%=$(TEST_DIR)/%/result): $(TEST_DIR)/%/result: FORCE
	@$(call copy_list,dv/unit/$*/tb.f,$*)
	@$(call run_test,$*,$(call test_list,dv/unit/$*/tb.f,$*),tb,$(UNIT_SEED),)

$(TOP_TESTS:%=$(TEST_DIR)/%/result): $(TEST_DIR)/%/result: FORCE
	@$(call copy_list,$(TOP_TB_LIST),$*)
	@$(call run_test,$*,$(call test_list,$(TOP_TB_LIST),$*),kz_tb,$(call top_field,$*,2),+TEST=$* \
	  $(if $(call top_field,$*,3),$(call SIM_RANDOM_START,$(call top_field,$*,2),kz_top)))

# idle_activity counts enabled flop bits in a netlist copy of the design,
# written by the synthesis front end and instrumented by script, while the
# simulator runs traffic and then the idle state. Its count of flop bits is
# checked against a whole-design synthesis that runs beside it, so that no
# register is left out. A failed synthesis, build or simulation fails it.
ACTIVITY_DIR := $(TEST_DIR)/$(ACTIVITY_TEST)

$(ACTIVITY_DIR)/synth/status: FORCE
	@rm -rf $(ACTIVITY_DIR)/synth
	@mkdir -p $(ACTIVITY_DIR)/synth
	@timeout -k 30 $(TEST_TIMEOUT) $(call SYNTH_RUN,kz_top,$(RTL_LIST),$(SYNTH_SDC),$(SYNTH_RESET),$(ACTIVITY_DIR)/synth) \
	  > $(ACTIVITY_DIR)/synth/synth.log 2>&1 \
	  && $(call SYNTH_SUMMARY,$(ACTIVITY_DIR)/synth,$(ACTIVITY_DIR)/synth/synth.log) > $(ACTIVITY_DIR)/synth/summary.log 2>&1; \
	echo $$? > $@

$(ACTIVITY_DIR)/netlist/status: FORCE
	@rm -rf $(ACTIVITY_DIR)/netlist
	@mkdir -p $(ACTIVITY_DIR)/netlist
	@{ python3 dv/activity/activity.py build --rtl-list $(RTL_LIST) --out $(ACTIVITY_DIR)/netlist \
	  && timeout -k 30 $(TEST_TIMEOUT) $(call SIM_RUN,$(ACTIVITY_DIR)/netlist/files.f,kz_act_tb,1,); } \
	  > $(ACTIVITY_DIR)/netlist/sim.log 2>&1; \
	echo $$? > $@

$(ACTIVITY_DIR)/result: $(ACTIVITY_DIR)/synth/status $(ACTIVITY_DIR)/netlist/status
	@rm -f $@ $(ACTIVITY_DIR)/figure
	@log=$(ACTIVITY_DIR)/sim.log; \
	cp $(ACTIVITY_DIR)/netlist/sim.log $$log; \
	status=0; \
	[ "$$(cat $(ACTIVITY_DIR)/netlist/status)" = 0 ] || { status=1; echo "netlist build or simulation failed" >> $$log; }; \
	[ "$$(cat $(ACTIVITY_DIR)/synth/status)" = 0 ] || { status=1; echo "synthesis failed, see $(ACTIVITY_DIR)/synth" >> $$log; }; \
	! grep -E '$(FAIL_PATTERN)' $$log > /dev/null || status=1; \
	grep -E '$(call pass_line,$(ACTIVITY_TEST))' $$log > /dev/null \
	  || { status=1; echo "no closing line '$(call pass_line,$(ACTIVITY_TEST))'" >> $$log; }; \
	python3 dv/activity/activity.py check --sim-log $$log --units $(ACTIVITY_DIR)/netlist/units.json \
	  --synth-summary $(ACTIVITY_DIR)/synth/summary.txt --figure $(ACTIVITY_DIR)/figure >> $$log 2>&1 || status=1; \
	if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; fi

FORCE:

# The tests list must parse whole: a line it cannot read would drop a test.
# The known-issues list may be empty, and each of its lines names a test and
# gives the reason.
tests-check:
	@test -f $(TESTS_LIST) || { echo "$(TESTS_LIST) is missing"; exit 1; }
	@sed -e 's/#.*//' $(TESTS_LIST) | awk ' \
	  NF == 0 { next } \
	  NF > 3 || $$1 !~ /^[A-Za-z0-9_]+$$/ || $$2 !~ /^[0-9]+$$/ \
	    || (NF == 3 && $$3 != "random-start") { print "$(TESTS_LIST): cannot read: " $$0; bad = 1 } \
	  seen[$$1]++ { print "$(TESTS_LIST): " $$1 " twice"; bad = 1 } \
	  END { exit bad }'
	@for name in $(UNIT_TESTS); do \
	  if printf '%s\n' $(TOP_TESTS) | grep -x "$$name" > /dev/null; then \
	    echo "test $$name is both a unit test and a top-level test"; exit 1; \
	  fi; \
	done
	@test -z "$(DPI_SOURCES)" || [[ "$(SIM_LIBZ)" == */* ]] \
	  || { echo "zlib shared library not found, install zlib1g-dev"; exit 1; }
	@test -f $(KNOWN_ISSUES) || { echo "$(KNOWN_ISSUES) is missing"; exit 1; }
	@sed -e 's/#.*//' $(KNOWN_ISSUES) | awk -v tests="$(ALL_TESTS) $(FORMAL_TASKS)" ' \
	  BEGIN { split(tests, names, " "); for (i in names) listed[names[i]] = 1 } \
	  NF == 0 { next } \
	  !($$1 in listed) { print "$(KNOWN_ISSUES): " $$1 " is neither a test nor a proof task"; bad = 1; next } \
	  NF == 1 { print "$(KNOWN_ISSUES): no reason given for " $$1; bad = 1 } \
	  seen[$$1]++ { print "$(KNOWN_ISSUES): " $$1 " twice"; bad = 1 } \
	  END { exit bad }'

# ==============================================================================
# VERILATOR RUNS
# ==============================================================================
# The simulator counts no coverage, so every test also runs in Verilator. One
# build of the top-level testbench and one of each unit testbench, all with
# line, branch and user coverage, serve test-verilator, coverage and
# cover-points, and each run leaves its result, log and data file in VL_RUNS.
# A run passes on exit 0 with its closing pass line and no failure report.
# Top-level tests start every variable from random values drawn from their
# seed. In unit tests every X is zero, because the RAM scoreboards expect the
# X of a word never written, or of the read data after a write, to match an X
# of their own, which two random values would not.
VL_DIR := $(BUILD_DIR)/verilator
VL_RUNS := $(VL_DIR)/run
VL_JOBS ?= 4
VL_BUILD := verilator --main --exe --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
            --coverage-line --coverage-user
# The longest runs, longest first by CPU time, start first
VL_SLOW := ts_bits_streams ts_read_offsets ts_bits ts_read_interleave ts_read_cold ts_read_resume_match \
           urgent_migration cold_read
known_reason = sed -e 's/\#.*//' $(KNOWN_ISSUES) 2>/dev/null | awk -v name=$(1) '$$1 == name { $$1 = ""; print substr($$0, 2); exit }'

# Verilator writes the C++ and its make file, and the C++ is compiled by a
# make below this one, so that the compilers take job slots like the runs.
# The C++ is joined into a few large files, because each of the 550 files of
# the top-level testbench reads the same headers again, and compiled one by
# one they took several times the CPU time of eight groups. The unit
# testbenches are compiled without optimization, because their runs are short:
# the builds and runs of all of them took 1,505 s of CPU time so, against
# about 2,000 s at -Os, with the same coverage figures.
# Verilator links its DPI library only into a testbench that imports a
# function, so the C files go only to those that use the model or import one.
cov_dpi = $(if $(shell grep -l -e 'DPI-C' -e 'dv/model/' dv/unit/$(1)/* 2> /dev/null),$(DPI_SOURCES))

$(VL_DIR)/top/Vkz_tb:
	@mkdir -p $(@D)
	@{ $(VL_BUILD) --x-initial unique --x-assign unique --top-module kz_tb -f $(TOP_TB_LIST) $(DPI_SOURCES) \
	     -LDFLAGS -lz --output-groups 8 -Mdir $(@D) \
	   && $(MAKE) --no-print-directory $(call sub_jobs,$(VL_JOBS)) -C $(@D) -f Vkz_tb.mk; } > $(@D)/build.log 2>&1 \
	  || { echo "Verilator build failed, see $(@D)/build.log"; exit 1; }

$(UNIT_TESTS:%=$(VL_DIR)/unit/%/Vtb): $(VL_DIR)/unit/%/Vtb:
	@mkdir -p $(@D)
	@{ $(VL_BUILD) --x-initial 0 --x-assign 0 --top-module tb -f dv/unit/$*/tb.f $(call cov_dpi,$*) \
	     -LDFLAGS -lz --output-groups 2 -Mdir $(@D) \
	   && $(MAKE) --no-print-directory $(call sub_jobs,$(VL_JOBS)) -C $(@D) -f Vtb.mk OPT_FAST=-O0 OPT_SLOW=-O0; } > $(@D)/build.log 2>&1 \
	  || { echo "Verilator build of $* failed, see $(@D)/build.log"; exit 1; }

vl_run_args = +verilator+seed+$(2) +verilator+coverage+file+$(VL_RUNS)/$(1).dat

$(TOP_TESTS:%=$(VL_RUNS)/%.result): $(VL_RUNS)/%.result: $(VL_DIR)/top/Vkz_tb
	@mkdir -p $(@D)
	@log=$(VL_RUNS)/$*.log; \
	timeout -k 30 $(TEST_TIMEOUT) $< +TEST=$* +verilator+rand+reset+2 $(call vl_run_args,$*,$(call top_field,$*,2)) \
	  > $$log 2>&1 \
	  && grep -E '$(call pass_line,$*)' $$log > /dev/null && ! grep -E '$(FAIL_PATTERN)' $$log > /dev/null \
	  && echo PASS > $@ || echo FAIL > $@

$(UNIT_TESTS:%=$(VL_RUNS)/%.result): $(VL_RUNS)/%.result: $(VL_DIR)/unit/%/Vtb
	@mkdir -p $(@D)
	@log=$(VL_RUNS)/$*.log; \
	timeout -k 30 $(TEST_TIMEOUT) $< $(call vl_run_args,$*,$(UNIT_SEED)) > $$log 2>&1 \
	  && grep -E '$(call pass_line,$*)' $$log > /dev/null && ! grep -E '$(FAIL_PATTERN)' $$log > /dev/null \
	  && echo PASS > $@ || echo FAIL > $@

# vl-runs runs the tests named in VL_NAMES from fresh builds, and never fails.
# vl_results(names, label, passes) prints the failed runs, and the passed ones
# too when the third word is given, and fails on a failed run that is not a
# known issue.
.PHONY: vl-runs test-verilator test-verilator-report coverage coverage-report cover-points cover-points-report
vl-runs: tests-check
	@rm -rf $(VL_DIR)
	@$(MAKE) --no-print-directory -k $(call sub_jobs,$(VL_JOBS)) \
	  $(patsubst %,$(VL_RUNS)/%.result,$(call in_order,$(VL_SLOW),$(VL_NAMES))) || true

define vl_results
failed=0; known=0; \
for name in $(1); do \
  result=$$(cat $(VL_RUNS)/$$name.result 2>/dev/null || echo FAIL); \
  reason=$$($(call known_reason,$$name)); \
  if [ "$$result" = PASS ]; then \
    $(if $(3),printf 'PASS        %s (Verilator%s)\n' $$name "$(2)",:); \
  elif [ -n "$$reason" ]; then \
    known=$$((known + 1)); printf 'KNOWN-FAIL  %s (Verilator%s)  (%s)\n' $$name "$(2)" "$$reason"; \
  else \
    failed=$$((failed + 1)); printf 'FAIL        %s (Verilator%s, %s)\n' $$name "$(2)" $(VL_RUNS)/$$name.log; \
  fi; \
done; \
echo "Verilator: $(words $(1)) tests run, $$failed failed, $$known known issues"; \
[ $$failed -eq 0 ]
endef

# ==============================================================================
# TOP-LEVEL TESTS IN VERILATOR
# ==============================================================================
# The top-level testbench must keep building and passing in Verilator, where
# coverage is measured.
VL_TESTS ?= raw_random read_errors read_race q_deny rate_read random_init irq_sources cold_read cold_errors \
            first_access rate_decode_random ts_read_resume_match

test-verilator:
	@$(MAKE) --no-print-directory vl-runs VL_NAMES="$(VL_TESTS)"
	@$(MAKE) --no-print-directory test-verilator-report

test-verilator-report:
	@$(call vl_results,$(VL_TESTS),,passes)

# ==============================================================================
# LINE AND BRANCH COVERAGE
# ==============================================================================
# Every unit test and top-level test runs once in Verilator on its fixed seed,
# and util/coverage.py merges the data and prints the figures of each unit.
# The covergroup bins of all the runs are listed too.
COV_EXCLUSIONS := dv/coverage_exclusions.list
COV_MERGED := $(VL_DIR)/merged.dat
COV_TESTS = $(TOP_TESTS) $(UNIT_TESTS)
COV_GROUPS = --unit shared $(RTL_HEAD) rtl/kz_top.sv \
             $(foreach unit,$(RTL_UNITS),--unit $(unit) $(call unit_files,$(unit)))
COVER_BINS = python3 util/cover_bins.py $(1) --groups dv/tb/kz_tb_cov.svh dv/tb/kz_tb_cam_probe.sv \
             dv/tb/kz_tb_build_probe.sv --plan doc/verification.rst

coverage:
	@$(MAKE) --no-print-directory vl-runs VL_NAMES="$(COV_TESTS)"
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@status=0; \
	{ $(call vl_results,$(COV_TESTS),,); } || status=1; \
	python3 util/coverage.py --data $(VL_RUNS) --tests $(COV_TESTS) --exclusions $(COV_EXCLUSIONS) \
	  --merged $(COV_MERGED) $(COV_GROUPS) || status=1; \
	$(call COVER_BINS,$(COV_MERGED)) > $(VL_DIR)/bins.txt || status=1; \
	grep -v '^hit ' $(VL_DIR)/bins.txt; \
	exit $$status

# ==============================================================================
# COVER POINTS
# ==============================================================================
# The covergroups of a set of tests alone, merged and listed bin by bin as hit
# or missed. A missed bin without its reason in the plan, a covergroup with no
# data, a failed build or a failed test that is not a known issue fails it.
COVER_TESTS ?= raw_random frame_limit timeout_flush overflow_backpressure overflow_drop malformed \
               read_errors pressure modes_random lzss_windows lzss_matches mode_change mode_size \
               ts_codes ts_wrap ts_lzss_segments ts_class_edges ts_value_edges ts_time_back \
               ts_wrap_mid_frame migrate_retry migrate_fault migrate_read_slverr cold_read \
               cold_errors cold_prefetch q_accept q_flush q_deny_open q_timeout q_bursts \
               q_flush_deny q_accept_age q_deny_activity q_timeout_policy dispatch_drop eviction \
               irq_sources read_wide_unaligned migrate_decerr q_bursts_count pressure_closes

cover-points:
	@$(MAKE) --no-print-directory vl-runs VL_NAMES="$(COVER_TESTS)"
	@$(MAKE) --no-print-directory cover-points-report

cover-points-report:
	@status=0; \
	{ $(call vl_results,$(COVER_TESTS), coverage,passes); } || status=1; \
	verilator_coverage --write $(VL_DIR)/cover.dat $(COVER_TESTS:%=$(VL_RUNS)/%.dat) \
	  > $(VL_DIR)/cover-merge.log 2>&1 || { echo "coverage merge failed, see $(VL_DIR)/cover-merge.log"; status=1; }; \
	$(call COVER_BINS,$(VL_DIR)/cover.dat) > $(VL_DIR)/cover-bins.txt || status=1; \
	grep -v '^hit ' $(VL_DIR)/cover-bins.txt; \
	exit $$status

# ==============================================================================
# CLOCK GATE CHECK
# ==============================================================================
# Each test runs twice on its seed, with the clock gates as designed and with
# every gate held open, and the outputs of kz_top are recorded cycle by cycle.
# A missing wake term shows as the first cycle where the two records differ.
# A test that fails in either run, or a trace that is missing or cut short,
# fails the check. GATE_RTL can name a copy of rtl/, such as one with a
# deliberate fault, and GATE_DIR then a folder of its own.
GATE_DIR ?= $(BUILD_DIR)/gate
GATE_RTL ?= rtl
GATE_TESTS ?= $(TOP_TESTS)
GATE_CI_TESTS := raw_random cold_read q_accept tiering_random ts_codes irq_sources
GATE_MODES := gated open

gate_rtl_paths = sed -E 's|^(-f +)?rtl/|\1$(GATE_RTL)/|'
gate_run = rm -f $(GATE_DIR)/$(2)/$(1)/trace.txt; \
  $(call run_test,$(1),$(GATE_DIR)/$(2).f,kz_tb,$(call top_field,$(1),2),+TEST=$(1) \
    +GATE_TRACE=$(GATE_DIR)/$(2)/$(1)/trace.txt \
    $(if $(call top_field,$(1),3),$(call SIM_RANDOM_START,$(call top_field,$(1),2),kz_top)))

.PHONY: gate-check gate-check-ci

gate-check: tests-check
	@test -n "$(strip $(GATE_TESTS))" || { echo "GATE_TESTS names no test"; exit 1; }
	@for name in $(GATE_TESTS); do \
	  printf '%s\n' $(TOP_TESTS) | grep -x "$$name" > /dev/null || { echo "$$name is not a top-level test"; exit 1; }; \
	done
	@rm -rf $(GATE_DIR)
	@$(MAKE) --no-print-directory $(call sub_jobs,$(JOBS)) $(GATE_TESTS:%=$(GATE_DIR)/compare/%/result)
	@passed=0; failed=0; \
	for name in $(GATE_TESTS); do \
	  log=$(GATE_DIR)/compare/$$name/compare.log; \
	  if [ "$$(cat $(GATE_DIR)/compare/$$name/result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); printf 'PASS        %s  (%s)\n' $$name "$$(tail -n 1 $$log)"; \
	  else \
	    failed=$$((failed + 1)); printf 'FAIL        %s\n' $$name; \
	    sed -e 's/^/            /' $$log 2>/dev/null || echo "            no comparison was made"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

gate-check-ci:
	@$(MAKE) --no-print-directory gate-check GATE_TESTS="$(GATE_CI_TESTS)"

# The open list takes the always-open model in place of the gate wrapper, so
# the wrapper must be on the design's list for the swap to mean anything.
$(GATE_DIR)/lists: FORCE
	@mkdir -p $(GATE_DIR)
	@grep -qx 'rtl/kz_icg.sv' $(GATE_RTL)/kz_top.f || { echo "rtl/kz_icg.sv is not in $(GATE_RTL)/kz_top.f"; exit 1; }
	@$(gate_rtl_paths) $(GATE_RTL)/kz_top.f > $(GATE_DIR)/gated_rtl.f
	@sed -e 's|^rtl/kz_icg.sv$$|dv/gate/kz_icg_open.sv|' $(GATE_RTL)/kz_top.f | $(gate_rtl_paths) > $(GATE_DIR)/open_rtl.f
	@$(gate_rtl_paths) $(GATE_RTL)/sva/kz_sva.f > $(GATE_DIR)/sva.f
	@for mode in $(GATE_MODES); do \
	  sed -e "s|^-f rtl/kz_top.f$$|-f $(GATE_DIR)/$${mode}_rtl.f|" -e 's|^-f rtl/sva/kz_sva.f$$|-f $(GATE_DIR)/sva.f|' \
	    $(TOP_TB_LIST) > $(GATE_DIR)/$$mode.f; \
	  grep -qx -- "-f $(GATE_DIR)/$${mode}_rtl.f" $(GATE_DIR)/$$mode.f || { echo "$(TOP_TB_LIST) does not read rtl/kz_top.f"; exit 1; }; \
	  echo dv/gate/kz_gate_rec.sv >> $(GATE_DIR)/$$mode.f; \
	done
	@touch $@

$(TOP_TESTS:%=$(GATE_DIR)/gated/%/result): TEST_DIR = $(GATE_DIR)/gated
$(TOP_TESTS:%=$(GATE_DIR)/gated/%/result): $(GATE_DIR)/gated/%/result: $(GATE_DIR)/lists
	@$(call gate_run,$*,gated)

$(TOP_TESTS:%=$(GATE_DIR)/open/%/result): TEST_DIR = $(GATE_DIR)/open
$(TOP_TESTS:%=$(GATE_DIR)/open/%/result): $(GATE_DIR)/open/%/result: $(GATE_DIR)/lists
	@$(call gate_run,$*,open)

$(TOP_TESTS:%=$(GATE_DIR)/compare/%/result): $(GATE_DIR)/compare/%/result: $(GATE_DIR)/gated/%/result \
                                                                         $(GATE_DIR)/open/%/result
	@mkdir -p $(dir $@)
	@log=$(dir $@)compare.log; \
	status=0; \
	for mode in $(GATE_MODES); do \
	  [ "$$(cat $(GATE_DIR)/$$mode/$*/result 2>/dev/null)" = PASS ] \
	    || { status=1; echo "FAIL: the test failed in the $$mode run, see $(GATE_DIR)/$$mode/$*/sim.log"; }; \
	done > $$log; \
	python3 dv/gate/gate_compare.py $(GATE_DIR)/gated/$*/trace.txt $(GATE_DIR)/open/$*/trace.txt >> $$log 2>&1 \
	  || status=1; \
	if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; fi

# ==============================================================================
# SEED REGRESSION
# ==============================================================================
# Not part of ci. Each random top-level test runs on SEEDS new seeds, each in
# its own folder. Seed k of a test is 100000 * k plus a hash of its name below
# 100000, so a run can be repeated from its folder name, and seeds of the
# tests list are skipped. Runs are ordered seed by seed, so that a run cut
# short has covered every test. regress-report sums up the runs that have
# ended, for example while a long regression is still going.
REGRESS_DIR := $(BUILD_DIR)/regress
REGRESS_TESTS := raw_random random_init modes_random tiering_random cold_read cold_errors q_deny reset_traffic \
                 read_wide_unaligned migrate_decerr q_bursts_count pressure_closes
SEEDS ?= 10

regress_runs = $(shell for test in $(REGRESS_TESTS); do \
                         hash=$$(printf '%s' $$test | cksum | cut -d ' ' -f 1); \
                         fixed=" $$(sed -e 's/\#.*//' $(TESTS_LIST) | awk '{ print $$2 }' | tr '\n' ' ') "; \
                         k=0; n=0; \
                         while [ $$n -lt $(SEEDS) ]; do \
                           k=$$((k + 1)); seed=$$((100000 * k + hash % 100000)); \
                           [[ "$$fixed" == *" $$seed "* ]] && continue; \
                           n=$$((n + 1)); echo "$$n $$test/$$seed"; \
                         done; \
                       done | sort -n -s -k 1,1 | cut -d ' ' -f 2)
regress_test = $(patsubst %/,%,$(dir $(1)))
regress_seed = $(notdir $(1))

.PHONY: regress regress-run regress-report

regress: tests-check
	@[[ "$(SEEDS)" =~ ^[1-9][0-9]*$$ ]] || { echo "SEEDS must be a positive number"; exit 1; }
	@for name in $(REGRESS_TESTS); do \
	  printf '%s\n' $(TOP_TESTS) | grep -x "$$name" > /dev/null || { echo "$$name is not in $(TESTS_LIST)"; exit 1; }; \
	done
	@rm -rf $(REGRESS_DIR)
	@mkdir -p $(REGRESS_DIR)
	@printf '%s\n' $(regress_runs) > $(REGRESS_DIR)/runs
	@$(MAKE) --no-print-directory -j$(JOBS) regress-run
	@$(MAKE) --no-print-directory regress-report REGRESS_FINAL=1

regress-run: $(addprefix $(REGRESS_DIR)/,$(addsuffix /result,$(shell cat $(REGRESS_DIR)/runs 2>/dev/null)))

$(REGRESS_DIR)/%/result: TEST_DIR = $(REGRESS_DIR)
$(REGRESS_DIR)/%/result: FORCE
	@$(call run_test,$*,$(TOP_TB_LIST),kz_tb,$(call regress_seed,$*),+TEST=$(call regress_test,$*) \
	  $(if $(call top_field,$(call regress_test,$*),3),$(call SIM_RANDOM_START,$(call regress_seed,$*),kz_top)))

# A run with no result counts as failed in the final summary and as not yet
# ended in a summary taken while the regression runs.
regress-report:
	@test -f $(REGRESS_DIR)/runs || { echo "no regression in $(REGRESS_DIR)"; exit 1; }
	@passed=0; failed=0; pending=0; \
	for name in $(REGRESS_TESTS); do \
	  runs=0; good=0; open=0; bad=""; \
	  for run in $$(grep "^$$name/" $(REGRESS_DIR)/runs); do \
	    result=$$(cat $(REGRESS_DIR)/$$run/result 2>/dev/null); \
	    if [ -z "$$result" ] && [ -z "$(REGRESS_FINAL)" ]; then open=$$((open + 1)); continue; fi; \
	    runs=$$((runs + 1)); \
	    if [ "$$result" = PASS ]; then good=$$((good + 1)); else bad="$$bad $${run#*/}"; fi; \
	  done; \
	  passed=$$((passed + good)); failed=$$((failed + runs - good)); pending=$$((pending + open)); \
	  note=""; [ $$open -eq 0 ] || note=" ($$open not ended)"; \
	  printf '%-16s %4d run %4d passed%s%s\n' $$name $$runs $$good "$${bad:+, failed on seeds$$bad}" "$$note"; \
	  for seed in $$bad; do \
	    log=$(REGRESS_DIR)/$$name/$$seed/sim.log; \
	    line=$$(tail -n +2 $$log 2>/dev/null | grep -m 1 -E '$(FAIL_PATTERN)|error'); \
	    [ -n "$$line" ] || line=$$(tail -n 1 $$log 2>/dev/null || echo "$$log is missing"); \
	    printf '    %s: %s\n' $$seed "$$line"; \
	  done; \
	done; \
	[ $$pending -eq 0 ] || echo "$$pending runs not ended yet"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# ==============================================================================
# SYNTHESIS
# ==============================================================================
# The whole design is built at the slow corner with the SRAM macros. Every
# unit keeps its ports as written and is optimized inside, so that each unit
# of the netlist can be proved against its own RTL and the top against the
# units' ports. Each unit can also be built alone from its own files, for
# example while the top does not build, with the constraints of the top on
# its ports.
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_SDC := syn/kz_top.sdc
SYNTH_RESET := rst_ni
SYNTH_KEEP := $(RTL_UNITS:%=kz_%)

.PHONY: synth synth-units synth-pdk-check
synth-pdk-check:
	@for dir in $(SYNTH_PDK_DIRS); do \
	  test -d "$$dir" || { echo "PDK libraries not found in '$$dir', set PDK_ROOT"; exit 1; }; \
	done

synth: filelists-check synth-pdk-check
	@rm -rf $(SYNTH_DIR)/kz_top
	@mkdir -p $(SYNTH_DIR)/kz_top
	$(call SYNTH_RUN,kz_top,$(RTL_LIST),$(SYNTH_SDC),$(SYNTH_RESET),$(SYNTH_DIR)/kz_top,,$(SYNTH_KEEP)) \
	  2>&1 | tee $(SYNTH_DIR)/kz_top/synth.log
	@$(call SYNTH_SUMMARY,$(SYNTH_DIR)/kz_top,$(SYNTH_DIR)/kz_top/synth.log)

synth-units: synth-pdk-check
	@$(MAKE) --no-print-directory -k $(RTL_UNITS:%=synth-unit-%)

synth-unit-%:
	@rm -rf $(SYNTH_DIR)/units/kz_$*
	@mkdir -p $(SYNTH_DIR)/units/kz_$*
	@printf '%s\n' $(RTL_HEAD) $(call unit_files,$*) > $(SYNTH_DIR)/units/kz_$*/files.f
	@echo "== kz_$*"
	@$(call SYNTH_RUN,kz_$*,$(SYNTH_DIR)/units/kz_$*/files.f,$(SYNTH_SDC),$(SYNTH_RESET),$(SYNTH_DIR)/units/kz_$*,$(SYNTH_DIR)/units/kz_$*/stages) \
	  > $(SYNTH_DIR)/units/kz_$*/synth.log 2>&1 \
	  || { echo "kz_$* did not build, see $(SYNTH_DIR)/units/kz_$*/synth.log"; exit 1; }
	@$(call SYNTH_SUMMARY,$(SYNTH_DIR)/units/kz_$*,$(SYNTH_DIR)/units/kz_$*/synth.log) \
	  | sed -n '/^DESIGN/,/^$$/p'

# ==============================================================================
# PLACE AND ROUTE
# ==============================================================================
# Not part of ci. PNR_TOP names the design: kz_top takes the netlist of synth,
# a unit (kz_regs) that of synth-units. Every run starts afresh in its own
# folder, with the netlist and constraints put where the flow expects the
# results of its synthesis step.
PNR_TOP ?= kz_top
PNR_TARGET ?= finish
PNR_DIR = $(SYNTH_DIR)/pnr/$(PNR_TOP)
PNR_NETLIST = $(if $(filter kz_top,$(PNR_TOP)),$(SYNTH_DIR)/kz_top/kz_top.v,$(SYNTH_DIR)/units/$(PNR_TOP)/$(PNR_TOP).v)
PNR_RESULTS = $(PNR_DIR)/results/ihp-sg13g2/$(PNR_TOP)/base
PNR_LOGS = $(PNR_DIR)/logs/ihp-sg13g2/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_DIR)/reports/ihp-sg13g2/$(PNR_TOP)/base
PNR_CORES ?= 4

# The sign-off figures are read from the flow's reports once it reached GDS.
# A missing report or figure fails pnr, and so does a missed target.
.PHONY: pnr pnr-report
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "layout flow not found, set FLOW_HOME"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "the router is not installed"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "$(PNR_NETLIST) is missing, run synth or synth-units first"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	$(call PNR_RUN,$(PNR_DIR),$(PNR_TOP),$(PNR_NETLIST),$(PNR_RESULTS),$(PNR_TARGET)) \
	  > $(PNR_DIR)/pnr.log 2>&1; status=$$?; \
	echo "layout flow ended with status $$status after $$(( $$(date +%s) - start )) s, log $(PNR_DIR)/pnr.log"; \
	[ $$status -eq 0 ] || { tail -20 $(PNR_DIR)/pnr.log; exit 1; }
	@[ "$(PNR_TARGET)" != finish ] || $(MAKE) --no-print-directory pnr-report

pnr-report:
	@python3 syn/signoff.py --logs $(PNR_LOGS) --reports $(PNR_REPORTS) | tee $(PNR_REPORTS)/signoff.txt

# ==============================================================================
# DRC AND LVS
# ==============================================================================
# Not part of ci. The kit's KLayout decks check the layout of pnr, or the one
# that LAYOUT_GDS names (with LAYOUT_NETLIST and LAYOUT_DEF for LVS), whose top
# cell is LAYOUT_TOP, the design of pnr unless given. Each deck is killed
# after LAYOUT_CHECK_TIMEOUT seconds. The kill signal goes to the whole group,
# because KLayout defers a plain stop while it computes and the kit's runner
# exits on it alone, which left the deck running. syn/layout_check.py prints the
# violations per rule, each placed in a kit cell, at a macro edge or at the
# top, and fails on a violation, a missing report or a deck that did not
# finish. DRC runs the main rule set in deep mode. DRC_DECKS can add density
# (the fill density rules) and sg13g2_maximal (the extra rules, which run on
# one core).
LAYOUT_GDS ?= $(PNR_RESULTS)/6_final.gds
LAYOUT_TOP ?= $(PNR_TOP)
LAYOUT_NETLIST ?= $(PNR_RESULTS)/6_final.v
LAYOUT_DEF ?= $(PNR_RESULTS)/6_final.def
LAYOUT_CHECK_TIMEOUT ?= 7200
KLAYOUT_TECH = $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
DRC_DIR := $(BUILD_DIR)/drc
DRC_DECKS ?= main
DRC_CORES ?= 3
DRC_TABLES ?=
LVS_DIR := $(BUILD_DIR)/lvs
LVS_MACROS ?= full

# drc-tiles cuts the layout into DRC_TILES cores (columns x rows), each with a
# halo of DRC_TILE_HALO um that covers the longest reach of the rules run, and
# runs the main deck on every tile, DRC_TILE_JOBS at a time, so that a run
# stopped early keeps the report of every tile that finished. The nwell and
# nbulay tables need the well connectivity of the whole chip and are not run,
# nor are the density rules. Each tile is stopped after LAYOUT_CHECK_TIMEOUT
# seconds. DRC_TILE_ONLY runs the tiles it names again and keeps the results
# of the others.
DRC_TILES ?= 6x6
DRC_TILE_HALO ?= 30
DRC_TILE_JOBS ?= 4
DRC_TILE_THREADS ?= 1
DRC_TILE_ONLY ?=
DRC_TILE_DIR = $(BUILD_DIR)/drc_tiles/$(DRC_TILES)_halo$(DRC_TILE_HALO)
DRC_TILE_TABLES = pwellblock activ activfiller thickgateox gatpoly gatpolyfiller psd cont contbar \
  npnsubstratetie schottkydiode latchup metal1 metaln metalnfiller via1 vian topvia1 topmetal1 \
  topmetal1filler topvia2 topmetal2 topmetal2filler passiv copperpillar pad solderbump sealring mim \
  metalslits lbe pin offgrid angle forbidden
DRC_TILE_SWITCHES = $(filter-out threads=% no_offgrid=% no_angle=%,$(DRC_SWITCHES)) \
  threads=$(DRC_TILE_THREADS) no_offgrid=false no_angle=false

# drc_deck(deck) gives the options of the kit's runner for one deck. The
# runner hands --density_thr to every deck as its thread count, and takes all
# cores of the machine without it.
drc_deck = --density_thr=$(DRC_CORES) \
           $(if $(filter main,$(1)),--mp=1 --run_mode=deep --disable_extra_rules --no_density, \
           $(if $(filter density,$(1)),--density_only, \
           $(if $(filter sg13g2_maximal,$(1)),--mp=1 --run_mode=deep --no_density --no_feol --no_beol --no_offgrid --no_angle --no_recommended,$(error unknown DRC deck $(1)))))

# DRC_TABLES runs the main deck on those tables alone, in the folder tables.
# The kit's runner names its report after the tables, which makes too long a
# file name for a long list, so KLayout gets the runner's switches directly.
# Tables other than nwell and nbulay skip the deck's full-chip well
# connectivity.
DRC_SWITCHES = threads=$(DRC_CORES) run_mode=deep precheck_drc=false disable_extra_rules=true \
  no_feol=true no_beol=true no_forbidden=true no_pin=true density=false density_sanity=false \
  no_recommended=false no_offgrid=$(if $(filter offgrid,$(DRC_TABLES)),false,true) \
  no_angle=$(if $(filter angle,$(DRC_TABLES)),false,true) topcell=$(LAYOUT_TOP) \
  drc_json_default=$(KLAYOUT_TECH)/drc/rule_decks/sg13g2_tech_default.json \
  drc_json=$(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/python/sg13g2_pycell_lib/sg13g2_tech_mod.json

.PHONY: drc drc-tables drc-tiles density-map lvs lvs-macro
drc-tables:
	@test -n "$(DRC_TABLES)" || { echo "DRC_TABLES names no table"; exit 1; }
	@test -f $(LAYOUT_GDS) || { echo "$(LAYOUT_GDS) is missing, run pnr or set LAYOUT_GDS"; exit 1; }
	@rm -rf $(DRC_DIR)/tables
	@mkdir -p $(DRC_DIR)/tables
	@start=$$(date +%s); \
	nice -n 5 timeout -s KILL $(LAYOUT_CHECK_TIMEOUT) klayout -b -r $(KLAYOUT_TECH)/drc/ihp-sg13g2.drc \
	  $(foreach switch,$(DRC_SWITCHES),-rd $(switch)) -rd input=$(abspath $(LAYOUT_GDS)) \
	  -rd report=$(abspath $(DRC_DIR))/tables/$(LAYOUT_TOP)_tables.lyrdb -rd log=$(abspath $(DRC_DIR))/tables/$(LAYOUT_TOP)_tables.log \
	  -rd tables="$(DRC_TABLES)" > $(DRC_DIR)/tables/run.log 2>&1; \
	echo "the deck ended with status $$? after $$(( $$(date +%s) - start )) s"
	@python3 syn/layout_check.py drc $(DRC_DIR)/tables --deck main --layout $(LAYOUT_GDS) --top $(LAYOUT_TOP)

drc:
	@test -f $(LAYOUT_GDS) || { echo "$(LAYOUT_GDS) is missing, run pnr or set LAYOUT_GDS"; exit 1; }
	@rm -rf $(DRC_DIR)
	@mkdir -p $(DRC_DIR)
	@python3 syn/gds_check.py $(LAYOUT_GDS) --top $(LAYOUT_TOP)
	@for deck in $(DRC_DECKS); do \
	  mkdir -p $(DRC_DIR)/$$deck; start=$$(date +%s); \
	  nice -n 5 timeout -s KILL $(LAYOUT_CHECK_TIMEOUT) python3 $(KLAYOUT_TECH)/drc/run_drc.py \
	    --path=$(abspath $(LAYOUT_GDS)) --topcell=$(LAYOUT_TOP) --run_dir=$(abspath $(DRC_DIR))/$$deck \
	    $$(case $$deck in main) echo "$(call drc_deck,main)";; density) echo "$(call drc_deck,density)";; \
	      sg13g2_maximal) echo "$(call drc_deck,sg13g2_maximal)";; esac) \
	    > $(DRC_DIR)/$$deck/run.log 2>&1; \
	  echo "$$deck deck ended with status $$? after $$(( $$(date +%s) - start )) s"; \
	done
	@status=0; for deck in $(DRC_DECKS); do \
	  python3 syn/layout_check.py drc $(DRC_DIR)/$$deck --deck $$deck --layout $(LAYOUT_GDS) --top $(LAYOUT_TOP) || status=1; \
	done; exit $$status

# The manifest is written last, so tiles cut by a stopped run are cut again.
$(DRC_TILE_DIR)/tiles.txt: $(wildcard $(LAYOUT_GDS)) syn/gds_tiles.py
	@test -f $(LAYOUT_GDS) || { echo "$(LAYOUT_GDS) is missing, run pnr or set LAYOUT_GDS"; exit 1; }
	@rm -rf $(DRC_TILE_DIR)
	@mkdir -p $(DRC_TILE_DIR)
	python3 syn/gds_tiles.py $(LAYOUT_GDS) $(DRC_TILE_DIR) --top kz_top --grid $(DRC_TILES) --halo $(DRC_TILE_HALO)

drc-tiles: $(DRC_TILE_DIR)/tiles.txt
	@cd $(DRC_TILE_DIR) && rm -f $(foreach tile,$(or $(DRC_TILE_ONLY),*),$(tile)/kz_top_tile.* $(tile)/run.log)
	@awk '$$1 == "tile" {print $$2}' $< $(if $(DRC_TILE_ONLY),| grep -x $(foreach tile,$(DRC_TILE_ONLY),-e $(tile))) | \
	xargs -P $(DRC_TILE_JOBS) -n 1 sh -c 'dir=$(abspath $(DRC_TILE_DIR))/$$0; start=$$(date +%s); \
	  nice -n 5 timeout -s KILL $(LAYOUT_CHECK_TIMEOUT) klayout -b -r $(KLAYOUT_TECH)/drc/ihp-sg13g2.drc \
	    $(foreach switch,$(DRC_TILE_SWITCHES),-rd $(switch)) -rd input=$$dir/kz_top.gds \
	    -rd report=$$dir/kz_top_tile.lyrdb -rd log=$$dir/kz_top_tile.log \
	    -rd tables="$(DRC_TILE_TABLES)" > $$dir/run.log 2>&1; \
	  echo "$$0: the deck ended with status $$? after $$(( $$(date +%s) - start )) s"' || true
	@python3 syn/layout_check.py tiles $(DRC_TILE_DIR) --list $(DRC_TILE_DIR)/violations.txt

# LVS_MACROS=abstract compares the design with every SRAM macro reduced to its
# signal pins, in a copy of the layout and in the CDL, so the macros' insides
# and power pins are not compared. LVS_MACROS=none takes the macros out of both,
# and the wires to their pins are then compared only up to the pin.
LVS_LAYOUT = $(if $(filter abstract none,$(LVS_MACROS)),$(LVS_DIR)/$(LAYOUT_TOP).gds,$(LAYOUT_GDS))
lvs_macro_options = $(if $(filter abstract,$(LVS_MACROS)),--abstract RM_IHPSG13_) \
                    $(if $(filter none,$(LVS_MACROS)),--leave-out RM_IHPSG13_)

lvs:
	@for file in $(LAYOUT_GDS) $(LAYOUT_NETLIST) $(LAYOUT_DEF); do \
	  test -f $$file || { echo "$$file is missing, run pnr or set LAYOUT_GDS, LAYOUT_NETLIST and LAYOUT_DEF"; exit 1; }; \
	done
	@case "$(LVS_MACROS)" in full|abstract|none) ;; *) echo "LVS_MACROS must be full, abstract or none"; exit 1;; esac
	@rm -rf $(LVS_DIR)
	@mkdir -p $(LVS_DIR)
	@[ "$(LVS_MACROS)" = full ] || python3 syn/lvs_abstract.py $(LAYOUT_GDS) --top $(LAYOUT_TOP) \
	  $(if $(filter none,$(LVS_MACROS)),--remove) -o $(LVS_LAYOUT)
	@python3 syn/lvs_netlist.py --verilog $(LAYOUT_NETLIST) --def $(LAYOUT_DEF) --top $(LAYOUT_TOP) \
	  --cdl $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/cdl/sg13g2_stdcell.cdl \
	    $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/cdl/RM_IHPSG13_*.cdl) \
	  $(lvs_macro_options) -o $(LVS_DIR)/$(LAYOUT_TOP).cdl
	@start=$$(date +%s); \
	nice -n 5 timeout -s KILL $(LAYOUT_CHECK_TIMEOUT) python3 $(KLAYOUT_TECH)/lvs/run_lvs.py \
	  --layout=$(abspath $(LVS_LAYOUT)) --netlist=$(abspath $(LVS_DIR))/$(LAYOUT_TOP).cdl --topcell=$(LAYOUT_TOP) \
	  --run_dir=$(abspath $(LVS_DIR)) --run_mode=deep > $(LVS_DIR)/run.log 2>&1; \
	echo "LVS deck ended with status $$? after $$(( $$(date +%s) - start )) s"
	@python3 syn/layout_check.py lvs $(LVS_DIR)

# lvs-macro checks one SRAM macro of the kit alone, as top cell, against its
# own CDL as syn/lvs_netlist.py prepares it for the chip. LVS_MACRO_GDS and
# LVS_MACRO_CDL can name copies, for example with a planted fault.
SRAM_VIEWS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
LVS_MACRO ?= RM_IHPSG13_1P_64x64_c2_bm_bist
LVS_MACRO_GDS ?= $(SRAM_VIEWS)/gds/$(LVS_MACRO).gds
LVS_MACRO_CDL ?= $(SRAM_VIEWS)/cdl/$(LVS_MACRO).cdl
LVS_MACRO_DIR ?= $(BUILD_DIR)/lvs_macro/$(LVS_MACRO)

lvs-macro:
	@for file in $(LVS_MACRO_GDS) $(LVS_MACRO_CDL); do test -f $$file || { echo "$$file is missing"; exit 1; }; done
	@rm -rf $(LVS_MACRO_DIR)
	@mkdir -p $(LVS_MACRO_DIR)
	@python3 syn/lvs_netlist.py --macro $(LVS_MACRO) --cdl $(LVS_MACRO_CDL) -o $(LVS_MACRO_DIR)/$(LVS_MACRO).cdl
	@start=$$(date +%s); \
	nice -n 5 timeout -s KILL $(LAYOUT_CHECK_TIMEOUT) /usr/bin/time -f %M -o $(LVS_MACRO_DIR)/peak_kb \
	  python3 $(KLAYOUT_TECH)/lvs/run_lvs.py --layout=$(abspath $(LVS_MACRO_GDS)) \
	  --netlist=$(abspath $(LVS_MACRO_DIR))/$(LVS_MACRO).cdl --topcell=$(LVS_MACRO) \
	  --run_dir=$(abspath $(LVS_MACRO_DIR)) --run_mode=deep > $(LVS_MACRO_DIR)/run.log 2>&1; \
	status=$$?; peak=$$(awk '{printf "%.1f GB", $$1 / 1048576}' $(LVS_MACRO_DIR)/peak_kb 2>/dev/null); \
	echo "LVS deck ended with status $$status after $$(( $$(date +%s) - start )) s, peak memory $${peak:-not recorded}"
	@python3 syn/layout_check.py lvs $(LVS_MACRO_DIR)

# density-map sums each layer of the density rules over LAYOUT_GDS tile by
# tile, one layer to a process and DRC_CORES processes at once, and checks the
# kit's global and windowed density limits, because the deck takes hours on
# the whole chip. LAYOUT_EXTENT (x1,y1,x2,y2 in um) sets the chip area where
# the density layers alone do not reach the extent that the deck logs.
# DENSITY_LAYERS limits the run to some layers (Activ, GatPoly, Metal1 to
# Metal5, TopMetal1, TopMetal2).
LAYOUT_EXTENT ?=
DENSITY_LAYERS ?=
density-map:
	@test -f $(LAYOUT_GDS) || { echo "$(LAYOUT_GDS) is missing, run pnr or set LAYOUT_GDS"; exit 1; }
	@mkdir -p $(DRC_DIR)
	@start=$$(date +%s); \
	nice -n 5 python3 syn/density_map.py $(LAYOUT_GDS) --top $(LAYOUT_TOP) \
	  --rules $(KLAYOUT_TECH)/drc/rule_decks/sg13g2_tech_default.json \
	    $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/python/sg13g2_pycell_lib/sg13g2_tech_mod.json \
	  $(if $(LAYOUT_EXTENT),--extent $(LAYOUT_EXTENT)) $(if $(DENSITY_LAYERS),--layers $(DENSITY_LAYERS)) \
	  --jobs $(DRC_CORES) > $(DRC_DIR)/density_map.log 2>&1; \
	status=$$?; cat $(DRC_DIR)/density_map.log; echo "density map ended after $$(( $$(date +%s) - start )) s"; exit $$status

# fill writes a copy of LAYOUT_GDS with Activ and Metal1 to Metal5 fill added
# by the rules of the kit's filler tables, as FILL_GDS (beside it by default).
# The layout of pnr is left as it is. FILL_LAYERS limits the run to some
# layers, and FILL_JOBS tile processes run at once.
FILL_GDS ?= $(basename $(LAYOUT_GDS))_fill.gds
FILL_LAYERS ?=
FILL_JOBS ?= $(DRC_CORES)

.PHONY: fill
fill:
	@test -f $(LAYOUT_GDS) || { echo "$(LAYOUT_GDS) is missing, run pnr or set LAYOUT_GDS"; exit 1; }
	@mkdir -p $(dir $(FILL_GDS))
	@start=$$(date +%s); \
	nice -n 5 python3 syn/gds_fill.py $(LAYOUT_GDS) $(FILL_GDS) --top $(LAYOUT_TOP) \
	  $(if $(FILL_LAYERS),--layers $(FILL_LAYERS)) --jobs $(FILL_JOBS) > $(basename $(FILL_GDS)).log 2>&1; \
	status=$$?; cat $(basename $(FILL_GDS)).log; echo "fill ended after $$(( $$(date +%s) - start )) s"; exit $$status

# ==============================================================================
# EQUIVALENCE
# ==============================================================================
# Not part of ci. The netlist of synth is proved against the RTL in parts:
# each unit module of the netlist against that unit's RTL, and the top module
# against the RTL of kz_top with the units as black boxes, compared at their
# pins. The routed netlist of pnr is proved against the whole netlist of
# synth. Every module of the netlist must be the subject of a job. A job
# passes only when the checker proves it. A difference, no answer within
# EQ_BUDGET seconds or a missing input fails it, and its reason goes into the
# summary. EQ_PARALLEL jobs run at once, each on EQ_THREADS threads.
EQ_DIR := $(BUILD_DIR)/eq
EQ_BUDGET ?= 3600
EQ_THREADS ?= 2
EQ_PARALLEL ?= 3
EQ_NETLIST := $(SYNTH_DIR)/kz_top/kz_top.v
EQ_JOBS := kz_top $(SYNTH_KEEP) kz_top_routed

.PHONY: eq
eq: synth-pdk-check
	@rm -rf $(EQ_JOBS:%=$(EQ_DIR)/%)
	@$(MAKE) --no-print-directory -k -j$(EQ_PARALLEL) $(EQ_JOBS:%=$(EQ_DIR)/%/result) || true
	@status=0; \
	for job in $(EQ_JOBS); do \
	  result=$(EQ_DIR)/$$job/result; \
	  printf '%-8s %s  %s\n' "$$(head -1 $$result 2>/dev/null || echo FAILED)" $$job "$$(tail -n +2 $$result 2>/dev/null)"; \
	  [ "$$(head -1 $$result 2>/dev/null)" = PROVED ] || status=1; \
	done; \
	for module in $$(sed -n -e 's/^module \([^ (]*\).*/\1/p' $(EQ_NETLIST) 2>/dev/null); do \
	  case " $(EQ_JOBS) " in *" $$module "*) ;; *) echo "FAILED   $$module  no job proves this module of the netlist"; status=1 ;; esac; \
	done; \
	exit $$status

# eq_module(module, netlist, file) copies one module out of a netlist
eq_module = awk -v name='$(1)' '$$1 == "module" { keep = ($$2 == name || index($$2, name "(") == 1) } \
              keep { print } $$1 == "endmodule" { keep = 0 }' $(2) > $(3)

# eq_run(job folder) leaves PROVED or FAILED, then the reason, in result.
define eq_run
start=$$(date +%s); \
timeout -k 30 $$(( $(EQ_BUDGET) + 600 )) bash -c '$(call EQ_RUN,$(1)) > check.log 2>&1'; status=$$?; \
seconds=$$(( $$(date +%s) - start )); \
verdict=$$(grep -h '$(EQ_VERDICT_PATTERN)' $(1)/check.log | tail -1 | sed -e 's/.*$(EQ_VERDICT_PATTERN) *//' | cut -c1-160); \
case $$status in \
  0) echo PROVED ;; \
  1) echo FAILED; echo "a difference was found after $$seconds s: $$verdict" ;; \
  2) echo FAILED; echo "no answer after $$seconds s: $$verdict" ;; \
  124|137) echo FAILED; echo "stopped after $$seconds s" ;; \
  *) echo FAILED; echo "the checker could not run (exit $$status), see $(1)/check.log" ;; \
esac > $(1)/result; \
[ $$status -ne 0 ] || echo "in $$seconds s: $$verdict" >> $(1)/result
endef

$(EQ_DIR)/kz_top/result:
	@mkdir -p $(@D)/in
	@test -f $(EQ_NETLIST) || { printf 'FAILED\nno netlist, run synth first\n' > $@; exit 1; }
	@$(call eq_module,kz_top,$(EQ_NETLIST),$(@D)/in/kz_top.v)
	@test -s $(@D)/in/kz_top.v || { printf 'FAILED\nthe netlist holds no module kz_top\n' > $@; exit 1; }
	@$(call EQ_REF,kz_top,$(RTL_LIST),$(@D),$(SYNTH_KEEP)) > $(@D)/ref.log 2>&1 \
	  || { printf 'FAILED\nthe reference was not written, see $(@D)/ref.log\n' > $@; exit 1; }
	@$(call EQ_JOB,kz_top,ref.v,kz_top.v,,$(@D))
	@$(call eq_run,$(@D))

$(SYNTH_KEEP:%=$(EQ_DIR)/%/result): $(EQ_DIR)/%/result:
	@mkdir -p $(@D)/in
	@test -f $(EQ_NETLIST) || { printf 'FAILED\nno netlist, run synth first\n' > $@; exit 1; }
	@$(call eq_module,$*,$(EQ_NETLIST),$(@D)/in/$*.v)
	@test -s $(@D)/in/$*.v || { printf 'FAILED\nthe netlist holds no module $*\n' > $@; exit 1; }
	@printf '%s\n' $(RTL_HEAD) $(call unit_files,$(*:kz_%=%)) > $(@D)/files.f
	@$(call EQ_REF,$*,$(@D)/files.f,$(@D)) > $(@D)/ref.log 2>&1 \
	  || { printf 'FAILED\nthe reference was not written, see $(@D)/ref.log\n' > $@; exit 1; }
	@$(call EQ_JOB,$*,ref.v,$*.v,,$(@D))
	@$(call eq_run,$(@D))

# eq-units proves each unit's own netlist of synth-units against its RTL, with
# the stages of that run as hints, for example while the top does not build.
.PHONY: eq-units
eq-units: synth-pdk-check
	@rm -rf $(EQ_DIR)/units
	@$(MAKE) --no-print-directory -k $(RTL_UNITS:%=$(EQ_DIR)/units/kz_%/result) || true
	@status=0; \
	for unit in $(RTL_UNITS:%=kz_%); do \
	  result=$(EQ_DIR)/units/$$unit/result; \
	  printf '%-8s %s  %s\n' "$$(head -1 $$result 2>/dev/null || echo FAILED)" $$unit "$$(tail -n +2 $$result 2>/dev/null)"; \
	  [ "$$(head -1 $$result 2>/dev/null)" = PROVED ] || status=1; \
	done; \
	exit $$status

$(RTL_UNITS:%=$(EQ_DIR)/units/kz_%/result): $(EQ_DIR)/units/kz_%/result:
	@mkdir -p $(@D)/in
	@test -f $(SYNTH_DIR)/units/kz_$*/kz_$*.v && test -d $(SYNTH_DIR)/units/kz_$*/stages \
	  || { printf 'FAILED\nno netlist with stages, run synth-units first\n' > $@; exit 1; }
	@cp -r $(SYNTH_DIR)/units/kz_$*/kz_$*.v $(SYNTH_DIR)/units/kz_$*/stages $(@D)/in/
	@$(call EQ_REF,kz_$*,$(SYNTH_DIR)/units/kz_$*/files.f,$(@D)) > $(@D)/ref.log 2>&1 \
	  || { printf 'FAILED\nthe reference was not written, see $(@D)/ref.log\n' > $@; exit 1; }
	@$(call EQ_JOB,kz_$*,ref.v,kz_$*.v,stages,$(@D))
	@$(call eq_run,$(@D))

$(EQ_DIR)/kz_top_routed/result:
	@mkdir -p $(@D)/in
	@test -f $(EQ_NETLIST) && test -f $(PNR_RESULTS)/6_final.v \
	  || { printf 'FAILED\nno netlist or no routed netlist, run synth and pnr first\n' > $@; exit 1; }
	@cp $(EQ_NETLIST) $(@D)/in/kz_top.v
	@cp $(PNR_RESULTS)/6_final.v $(@D)/in/kz_top_routed.v
	@touch $(@D)/in/ref.v.boxes
	@$(call EQ_JOB,kz_top,kz_top.v,kz_top_routed.v,,$(@D))
	@$(call eq_run,$(@D))

# ==============================================================================
# GATE-LEVEL SIMULATION
# ==============================================================================
# Not part of ci. The design is synthesized again with the ports of every unit
# kept as written, because the testbench's frame monitor reads the ports of
# the hot tier and the tier table. The netlist runs with the PDK's cell models,
# without timing, and with our own models of the SRAM macros, from unknown
# values and the reset port alone. A watch bound to the top fails a test on an
# unknown output after the reset. The CAM probe reads a net inside the CAM, so
# cam_quarter cannot run here.
GLS_DIR := $(BUILD_DIR)/gls
GLS_TIMEOUT ?= 3600
GLS_JOBS ?= 2
GLS_TESTS ?= raw_random lzss_windows ts_lzss_segments migrate_retry cold_read q_deny_open q_flush q_accept
GLS_NETLIST := $(GLS_DIR)/synth/kz_top.v
GLS_LIST := $(GLS_DIR)/files.f
GLS_CELL_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v

# gls_summary(folder) lists each test's result and time and fails on any miss.
define gls_summary
failed=0; \
for name in $(GLS_TESTS); do \
  result=$$(cat $(1)/$$name/result 2>/dev/null || echo FAIL); \
  printf '%-5s %s  (%s)\n' $$result $$name "$$(cat $(1)/$$name/time 2>/dev/null)"; \
  [ "$$result" = PASS ] || failed=$$((failed + 1)); \
done; \
echo "gate-level: $$failed of $(words $(GLS_TESTS)) failed"; \
[ $$failed -eq 0 ]
endef

# gls_test(file list, test) runs one test and leaves PASS or FAIL in result.
define gls_test
@mkdir -p $(@D)
@log=$(@D)/sim.log; start=$$(date +%s); \
nice -n 10 timeout -k 30 $(GLS_TIMEOUT) $(call SIM_RUN,$(1),kz_tb,$(call top_field,$(2),2),+TEST=$(2) $(SIM_GATE_LEVEL)) \
  > $$log 2>&1; status=$$?; \
echo "$$(( $$(date +%s) - start )) s" > $(@D)/time; \
[ $$status -ne 124 ] || echo "time-out after $(GLS_TIMEOUT) s" >> $$log; \
if [ $$status -eq 0 ] && grep -q "^TEST $(2) PASSED" $$log && ! grep -E '$(FAIL_PATTERN)' $$log > /dev/null; then \
  echo PASS > $@; else echo FAIL > $@; fi
endef

.PHONY: gls
gls: filelists-check synth-pdk-check
	@rm -rf $(GLS_DIR)
	@$(MAKE) --no-print-directory $(GLS_LIST)
	@$(MAKE) --no-print-directory -j$(GLS_JOBS) $(GLS_TESTS:%=$(GLS_DIR)/%/result)
	@$(call gls_summary,$(GLS_DIR))

$(GLS_NETLIST):
	@mkdir -p $(@D)
	@$(call SYNTH_RUN,kz_top,$(RTL_LIST),$(SYNTH_SDC),$(SYNTH_RESET),$(@D),,$(RTL_UNITS:%=kz_%)) \
	  > $(@D)/synth.log 2>&1 || { echo "synthesis failed, see $(@D)/synth.log"; exit 1; }

$(GLS_LIST): $(GLS_NETLIST)
	@{ echo "+incdir+dv/tb"; echo "-f dv/model/model.f"; \
	   printf '%s\n' rtl/kz_pkg.sv dv/tb/kz_tb_if.sv dv/tb/kz_tb_pkg.sv $(GLS_CELL_MODELS) \
	     dv/gls/kz_gls_sram.sv $(GLS_NETLIST) dv/gls/kz_gls_watch.sv dv/tb/kz_tb_frame_probe.sv \
	     dv/tb/kz_tb.sv; } > $@

$(GLS_TESTS:%=$(GLS_DIR)/%/result): $(GLS_DIR)/%/result: $(GLS_LIST)
	$(call gls_test,$(GLS_LIST),$*)

# gls-routed runs the same tests on the routed netlist of pnr, or on the one
# that GLS_ROUTED_NETLIST names. That netlist is flat, so dv/gls/kz_gls_routed_top.sv
# takes the place of kz_top: the netlist drives the ports, and a copy of the RTL
# runs beside it on the same inputs. The frame monitor and the rate counters read
# the unit ports of that copy, and every output of the netlist is compared with
# the copy after the reset. The watch is bound to the stand-in as before.
GLS_ROUTED_DIR := $(BUILD_DIR)/gls_routed
GLS_ROUTED_NETLIST ?= $(PNR_RESULTS)/6_final.v
GLS_ROUTED_LIST := $(GLS_ROUTED_DIR)/files.f

.PHONY: gls-routed
gls-routed: filelists-check synth-pdk-check
	@test -f $(GLS_ROUTED_NETLIST) || { echo "$(GLS_ROUTED_NETLIST) is missing, run pnr or set GLS_ROUTED_NETLIST"; exit 1; }
	@rm -rf $(GLS_ROUTED_DIR)
	@$(MAKE) --no-print-directory $(GLS_ROUTED_LIST)
	@$(MAKE) --no-print-directory -j$(GLS_JOBS) $(GLS_TESTS:%=$(GLS_ROUTED_DIR)/%/result)
	@$(call gls_summary,$(GLS_ROUTED_DIR))

# The netlist and the RTL top are copied under new module names, and a copy
# that did not take the new name stops the run. Every module of a netlist
# that kept its hierarchy is renamed too, as the RTL copy has the same names.
$(GLS_ROUTED_LIST):
	@mkdir -p $(@D)
	@grep -o '^module [A-Za-z_0-9]*' $(GLS_ROUTED_NETLIST) \
	  | awk '{ print "s/^module " $$2 "\\b/module " $$2 "_routed/"; print "s/^\\( *\\)" $$2 " /\\1" $$2 "_routed /" }' \
	  > $(@D)/rename.sed
	@sed -f $(@D)/rename.sed $(GLS_ROUTED_NETLIST) > $(@D)/kz_top_routed.v
	@sed -e 's/^module kz_top$$/module kz_top_ref/' rtl/kz_top.sv > $(@D)/kz_top_ref.sv
	@[ $$(grep -c '^module kz_top_routed\b' $(@D)/kz_top_routed.v) -eq 1 ] \
	  && [ $$(grep -c '^module kz_top_ref$$' $(@D)/kz_top_ref.sv) -eq 1 ] \
	  || { echo "the netlist or the RTL top could not be renamed"; exit 1; }
	@{ echo "+incdir+dv/tb"; echo "-f dv/model/model.f"; \
	   grep -v '^rtl/kz_top.sv$$' $(RTL_LIST); \
	   printf '%s\n' $(@D)/kz_top_ref.sv dv/tb/kz_tb_if.sv dv/tb/kz_tb_pkg.sv $(GLS_CELL_MODELS) \
	     dv/gls/kz_gls_sram.sv $(@D)/kz_top_routed.v dv/gls/kz_gls_routed_top.sv dv/gls/kz_gls_watch.sv \
	     dv/tb/kz_tb_frame_probe.sv dv/tb/kz_tb.sv; } > $@

$(GLS_TESTS:%=$(GLS_ROUTED_DIR)/%/result): $(GLS_ROUTED_DIR)/%/result: $(GLS_ROUTED_LIST)
	$(call gls_test,$(GLS_ROUTED_LIST),$*)

# ==============================================================================
# PROTOCOL MODELS
# ==============================================================================
MODELS := $(wildcard model/*.m)
MODEL_DIR := $(BUILD_DIR)/model

.PHONY: model
model:
	@test -n "$(MODELS)" || { echo "no models in model/"; exit 1; }
	@command -v rumur > /dev/null || { echo "rumur is not installed"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	@status=0; \
	for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  echo "== $$name"; \
	  rumur --output $(MODEL_DIR)/$$name.c $$source \
	    && $(CC) -std=c11 -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread \
	    && timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$name 2>&1 | tee $(MODEL_DIR)/$$name.log \
	    || { status=1; echo "model $$name failed"; }; \
	done; \
	exit $$status

# ==============================================================================
# FORMAL PROOFS
# ==============================================================================
# Each task of each proof runs in its own folder and writes its status file
# whether it passes or not, so that make -j runs the tasks side by side. A
# task passes only when SymbiYosys ends it with PASS, so a failed, undecided
# or timed-out proof fails. A task name is the proof's file name and its task.
# A failed task named in the known-issues list is reported with its reason and
# does not fail the target, as a listed test does not fail test.
FORMAL_TASKS := kz_cam_prove kz_cam_cover kz_cam_bmc kz_tier_prove kz_tier_cover
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_STATUS := $(FORMAL_TASKS:%=$(FORMAL_DIR)/%/status)

.PHONY: formal
formal: $(FORMAL_STATUS)
	@status=0; \
	for task in $(FORMAL_TASKS); do \
	  cat $(FORMAL_DIR)/$$task/status; \
	  reason=$$($(call known_reason,$$task)); \
	  if grep -q ': PASS' $(FORMAL_DIR)/$$task/status; then \
	    [ -z "$$reason" ] || echo "$$task passes and is listed as a known issue"; \
	  elif [ -n "$$reason" ]; then \
	    echo "KNOWN-FAIL  $$task  ($$reason)"; \
	  else \
	    status=1; \
	  fi; \
	done; \
	exit $$status

$(FORMAL_STATUS): $(FORMAL_DIR)/%/status: FORCE
	@mkdir -p $(FORMAL_DIR)/$*
	@rm -f $@
	@task=$(lastword $(subst _, ,$*)); \
	base=$(patsubst %_$(lastword $(subst _, ,$*)),%,$*); \
	proof=dv/formal/$${base#kz_}/$$base.sby; \
	log=$(FORMAL_DIR)/$*/sby.log; \
	start=$$(date +%s); \
	timeout -k 30 $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$*/run $$proof $$task > $$log 2>&1; \
	result=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "== $*"; \
	grep -E 'summary:|DONE' $$log | sed -e 's/^SBY [0-9:]* \[[^]]*\] //'; \
	if [ $$result -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
	  echo "$*: PASS after $$seconds s" > $@; \
	else \
	  echo "$*: FAIL (exit $$result after $$seconds s), see $$log" > $@; \
	fi

# ==============================================================================
# MUTANTS
# ==============================================================================
# The rows of the mutant table are deliberate test bugs. Each one is applied to
# its own copy of rtl/ under MUTANT_DIR by util/mutants.py, which runs
# mutant-run for it. A unit's rows join CI here once its own tests pass.
MUTANT_DIR := $(BUILD_DIR)/mutants
export MUTANT_DIR
MUTANT_UNITS := kz_regs kz_power kz_ingest kz_ts_enc kz_cam kz_frame_build kz_hot kz_tier kz_migrate kz_read_port kz_decomp kz_cold_fetch
MUTANT_JOBS ?= $(JOBS)

MUTANT_PROOFS := $(sort $(wildcard dv/mutants/*.sby dv/mutants/*.eqy))

.PHONY: mutants mutant-run mutant-proofs
mutants: mutant-proofs
	@python3 util/mutants.py run --check --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

# The proofs behind equivalent and waived rows must still pass on the design as
# it is. An equivalence proof is named after its row and compares the design
# with that row's mutated copy. The proofs name the copies under
# build/mutants, which is rewritten to the build folder in use.
mutant-proofs:
	@mkdir -p $(MUTANT_DIR)/proofs
	@status=0; \
	for proof in $(MUTANT_PROOFS); do \
	  name=$$(basename $$proof); name=$${name%.*}; \
	  case $$proof in \
	    *.sby) sby -f -d $(MUTANT_DIR)/proofs/$$name $$proof ;; \
	    *.eqy) python3 util/mutants.py prepare $$name \
	             && sed 's#build/mutants/#$(MUTANT_DIR)/#g' $$proof > $(MUTANT_DIR)/proofs/$$name.eqy \
	             && eqy -f -j $(MUTANT_JOBS) -d $(MUTANT_DIR)/proofs/$$name $(MUTANT_DIR)/proofs/$$name.eqy ;; \
	  esac > $(MUTANT_DIR)/proofs/$$name.log 2>&1 \
	    && echo "proof $$name passed" \
	    || { status=1; echo "proof $$name failed, see $(MUTANT_DIR)/proofs/$$name.log"; }; \
	done; \
	exit $$status

# mutant-run writes the verdict of MUTANT under MUTANT_TEST: killed, survived,
# no-build or time-out. A kill needs a failure report from the testbench or an
# assertion, so a build the simulator refuses is never counted as one. The
# front end must also accept the copy before the test runs. grep reads the
# whole log here, because under pipefail an early exit of grep -q can fail tail.
mutant_copy = $(MUTANT_DIR)/$(MUTANT)
mutant_top = $(if $(filter $(MUTANT_TEST),$(UNIT_TESTS)),tb,kz_tb)
mutant_list = $(if $(filter $(MUTANT_TEST),$(UNIT_TESTS)),dv/unit/$(MUTANT_TEST)/tb.f,$(TOP_TB_LIST))

mutant-run:
	@test -n "$(MUTANT)" && test -d $(mutant_copy)/rtl || { echo "no mutant copy for MUTANT='$(MUTANT)'"; exit 1; }
	@printf '%s\n' $(ALL_TESTS) | grep -x "$(MUTANT_TEST)" > /dev/null || { echo "no test '$(MUTANT_TEST)'"; exit 1; }
	@rm -f $(mutant_copy)/verdict
	@sed -E 's#^(-f +)?rtl/#\1$(mutant_copy)/rtl/#' $(mutant_list) > $(mutant_copy)/build.f
	@if ! slang --top $(mutant_top) -f $(mutant_copy)/build.f > $(mutant_copy)/build.log 2>&1; then \
	  echo no-build > $(mutant_copy)/verdict; \
	else \
	  $(MAKE) --no-print-directory RTL_ROOT=$(mutant_copy)/rtl TEST_DIR=$(mutant_copy)/test \
	    $(mutant_copy)/test/$(MUTANT_TEST)/result; \
	  log=$(mutant_copy)/test/$(MUTANT_TEST)/sim.log; \
	  if grep -q '^time-out after' $$log; then echo time-out; \
	  elif [ "$$(cat $(mutant_copy)/test/$(MUTANT_TEST)/result)" = PASS ]; then echo survived; \
	  elif tail -n +2 $$log | grep -E '$(FAIL_PATTERN)' > /dev/null; then echo killed; \
	  else echo no-build; fi > $(mutant_copy)/verdict; \
	fi

# ==============================================================================
# CI AND HOUSEKEEPING
# ==============================================================================
OPEN_TOOLS := verilator slang verible-verilog-format verible-verilog-lint yosys sby eqy bitwuzla python3

.PHONY: ci check-tools clean
# The stages of ci run side by side under one make, the longest started first,
# and the makes below take their job slots from it. Each stage writes its own
# log. Once all have ended the logs are printed whole, then the time and
# result of each stage, and the test summary comes last, so that its closing
# line ends the CI log. test-verilator reports its tests from the runs of
# coverage, which builds and runs every test in Verilator.
CI_DIR := $(BUILD_DIR)/ci
CI_STAGES := formal coverage test gate-check-ci mutants lint elab crc-tables ts-bits test-verilator
CI_SHOWN := lint elab crc-tables ts-bits mutants formal coverage test-verilator gate-check-ci

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@date +%s > $(CI_DIR)/start
	@$(MAKE) --no-print-directory $(call sub_jobs,$(JOBS)) $(CI_STAGES:%=$(CI_DIR)/%.status)
	@for stage in $(CI_SHOWN); do echo "== $$stage"; cat $(CI_DIR)/$$stage.log; done
	@status=0; cpu=0; \
	echo "== stages"; \
	printf '%-16s %-7s %8s %8s\n' stage result wall CPU; \
	for stage in $(CI_SHOWN) test; do \
	  code=1; wall=0; user=0; system=0; \
	  { read code wall user system < $(CI_DIR)/$$stage.status; } 2>/dev/null; \
	  if [ "$$code" = 0 ]; then result=passed; else result=FAILED; status=1; fi; \
	  seconds=$$(awk -v user="$$user" -v sys="$$system" 'BEGIN { printf "%.0f", user + sys }'); \
	  cpu=$$((cpu + seconds)); \
	  printf '%-16s %-7s %6.0f s %6d s\n' $$stage $$result $$wall $$seconds; \
	done; \
	echo "all stages: $$(( $$(date +%s) - $$(cat $(CI_DIR)/start) )) s wall, $$cpu s CPU on $(JOBS) job slots"; \
	echo "== test"; \
	cat $(CI_DIR)/test.log; \
	exit $$status

# ci_stage(target, stage) leaves the exit status, then the wall, user and
# system seconds, in the stage's status file.
ci_stage = TIMEFORMAT='%R %U %S'; \
  { time $(MAKE) --no-print-directory $(1) > $(CI_DIR)/$(2).log 2>&1; } 2> $(CI_DIR)/$(2).time; \
  status=$$?; echo "$$status $$(cat $(CI_DIR)/$(2).time)" > $(CI_DIR)/$(2).status

$(CI_DIR)/%.status:
	@$(call ci_stage,$*,$*)

$(CI_DIR)/test-verilator.status: $(CI_DIR)/coverage.status
	@$(call ci_stage,test-verilator-report,test-verilator)

# ==============================================================================
# GENERATED TABLES AND FORMAT STUDIES
# ==============================================================================
# crc-tables fails when the committed CRC tables differ from what the
# generator writes, and prints the XOR count and depth of each network.
# ts-bits codes generated fixed-period streams with the timestamp rule of the
# specification and fails above 1.5 bits per timestamp or on a bad round trip.
.PHONY: crc-tables ts-bits
crc-tables:
	python3 util/crc_gen.py --check

ts-bits:
	python3 util/ts_bits.py

check-tools:
	@missing=""; \
	for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "missing tools:$$missing"; exit 1; fi
	@verilator --version
	@slang --version
	@echo "verible-verilog-format $$(verible-verilog-format --version | tr '\t\n' '  ')"
	@$(TEAM_TOOL_VERSIONS)

clean:
	rm -rf $(BUILD_DIR)
