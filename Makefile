SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci
.SUFFIXES:

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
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
# Packages and shared blocks come first in a fixed order. Each unit adds its
# files by name, with its own package ahead of the rest.
RTL_HEAD := rtl/kz_pkg.sv rtl/kz_crc_tables_pkg.sv rtl/kz_ram_1p.sv rtl/kz_ram_2p.sv \
            rtl/kz_fifo.sv rtl/kz_rst_sync.sv rtl/kz_icg.sv rtl/kz_crc32_d8.sv \
            rtl/kz_crc32_d64.sv
RTL_UNITS := regs power ingest frame_build hot tier read_port decomp
unit_files = $(sort $(filter %_pkg.sv,$(wildcard rtl/kz_$(1)*.sv))) \
             $(sort $(filter-out %_pkg.sv,$(wildcard rtl/kz_$(1)*.sv)))
RTL_FILES = $(RTL_HEAD) $(foreach unit,$(RTL_UNITS),$(call unit_files,$(unit))) rtl/kz_top.sv
SVA_FILES = $(sort $(wildcard rtl/sva/*.sv))

.PHONY: filelists filelists-check
filelists:
	@printf '%s\n' $(RTL_FILES) > $(RTL_LIST)
	@printf '%s\n' $(SVA_FILES) > $(SVA_LIST)

filelists-check:
	@diff -u $(RTL_LIST) <(printf '%s\n' $(RTL_FILES)) \
	  && diff -u $(SVA_LIST) <(printf '%s\n' $(SVA_FILES)) \
	  || { echo "file lists are out of date, run make filelists"; exit 1; }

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
ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)
FAIL_PATTERN := FAIL|Error|$(SIM_FAIL_PATTERN)

top_field = $(shell sed -e 's/\#.*//' $(TESTS_LIST) | awk '$$1 == "$(1)" { print $$$(2) }')

# run_test(name, file list, top module, seed, extra words) leaves PASS or FAIL
# in the test's result file and never stops make.
define run_test
mkdir -p $(TEST_DIR)/$(1); \
log=$(TEST_DIR)/$(1)/sim.log; \
if [ ! -f $(2) ]; then \
  echo "file list $(2) is missing" > $$log; status=1; \
else \
  echo "$(strip $(call SIM_RUN,$(2),$(3),$(4),$(5)))" > $$log; \
  timeout -k 30 $(TEST_TIMEOUT) $(call SIM_RUN,$(2),$(3),$(4),$(5)) >> $$log 2>&1; status=$$?; \
  [ $$status -ne 124 ] || echo "time-out after $(TEST_TIMEOUT) s" >> $$log; \
fi; \
if [ $$status -eq 0 ] && ! tail -n +2 $$log | grep -Eq '$(FAIL_PATTERN)'; then \
  echo PASS > $(TEST_DIR)/$(1)/result; \
else \
  echo FAIL > $(TEST_DIR)/$(1)/result; \
fi
endef

.PHONY: test test-run tests-check FORCE
test: tests-check
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) test-run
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
	done; \
	[ $$known -eq 0 ] || echo "$$known known issues failed as listed"; \
	[ $$((passed + failed + known)) -gt 0 ] || echo "no test ran"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$((passed + known)) -gt 0 ]

test-run: $(ALL_TESTS:%=$(TEST_DIR)/%/result)

$(UNIT_TESTS:%=$(TEST_DIR)/%/result): $(TEST_DIR)/%/result: FORCE
	@$(call run_test,$*,dv/unit/$*/tb.f,tb,$(UNIT_SEED),)

$(TOP_TESTS:%=$(TEST_DIR)/%/result): $(TEST_DIR)/%/result: FORCE
	@$(call run_test,$*,$(TOP_TB_LIST),kz_tb,$(call top_field,$*,2),+TEST=$* \
	  $(if $(call top_field,$*,3),$(call SIM_RANDOM_START,$(call top_field,$*,2),kz_top)))

FORCE:

# The tests list must parse whole: a line it cannot read would drop a test.
tests-check:
	@test -f $(TESTS_LIST) || { echo "$(TESTS_LIST) is missing"; exit 1; }
	@sed -e 's/#.*//' $(TESTS_LIST) | awk ' \
	  NF == 0 { next } \
	  NF > 3 || $$1 !~ /^[A-Za-z0-9_]+$$/ || $$2 !~ /^[0-9]+$$/ \
	    || (NF == 3 && $$3 != "random-start") { print "$(TESTS_LIST): cannot read: " $$0; bad = 1 } \
	  seen[$$1]++ { print "$(TESTS_LIST): " $$1 " twice"; bad = 1 } \
	  END { exit bad }'
	@for name in $(UNIT_TESTS); do \
	  if printf '%s\n' $(TOP_TESTS) | grep -qx "$$name"; then \
	    echo "test $$name is both a unit test and a top-level test"; exit 1; \
	  fi; \
	done
	@test -z "$(DPI_SOURCES)" || [[ "$(SIM_LIBZ)" == */* ]] \
	  || { echo "zlib shared library not found, install zlib1g-dev"; exit 1; }
	@test ! -f $(KNOWN_ISSUES) || sed -e 's/#.*//' $(KNOWN_ISSUES) | awk ' \
	  NF == 1 { print "$(KNOWN_ISSUES): no reason given for " $$1; bad = 1 } \
	  END { exit bad }'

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
# CI AND HOUSEKEEPING
# ==============================================================================
OPEN_TOOLS := verilator slang verible-verilog-format verible-verilog-lint

.PHONY: ci check-tools clean
ci:
	@status=0; \
	$(MAKE) --no-print-directory lint || { status=1; echo "lint failed"; }; \
	$(MAKE) --no-print-directory elab || { status=1; echo "elab failed"; }; \
	$(MAKE) --no-print-directory test || status=1; \
	exit $$status

check-tools:
	@missing=""; \
	for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "missing tools:$$missing"; exit 1; fi
	@verilator --version
	@slang --version
	@$(TEAM_TOOL_VERSIONS)

clean:
	rm -rf $(BUILD_DIR)
