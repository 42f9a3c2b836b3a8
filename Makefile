# Copertino-TLB build and checks

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:
.SECONDARY:

include tools/tools.mk

NPROC := $(shell nproc)
BUILD := build

# File lists
TOP_LIST := rtl/cpt_top.f
CHECKER_LIST := rtl/cpt_checkers.f
UNIT_LIST := dv/unit/units.list
TESTS_LIST := dv/tests.list
KNOWN_LIST := dv/known_failures.list
TOP_TB_LIST := dv/tb/tb.f
RING_LIST := dv/ring16/tests.list
RING_TB_LIST := dv/ring16/tb.f
PERSIST_TOP_LIST := rtl/cpt_persist_top.f
PERSIST_CHECKER_LIST := rtl/cpt_persist_checkers.f
PERSIST_TESTS_LIST := dv/persist/tests.list
PERSIST_TB_LIST := dv/persist/tb.f

# Open lint tools
VERILATOR_LINT := verilator --lint-only -Wall lint/verilator.vlt
SLANG_LINT := slang -f lint/slang.args

# Every .sv file under rtl/ must match Verible's default format
FORMAT_CHECK := lint/format_check.sh rtl

# Verilator test builds start every register from a random value. Verilator
# draws its own seed when given 0, so runs use the test seed plus one. The C++
# is compiled without optimization, which halves the build time, and the runs
# are short.
VERILATOR_BUILD := verilator --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique --build-jobs 2 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VERILATOR_RUN_OPTS = +verilator+rand+reset+2 +verilator+seed+$$(( $(1) + 1 ))

# Wall-clock limits, in seconds, of one run and of one Verilator build. The
# top-level testbench's build compiles one large C++ file on one core, which
# takes longer than 900 s when every other build and run of make test shares
# the machine, and it was seen to pass 1,800 s on a machine loaded by other
# work as well.
RUN_LIMIT := 900
BUILD_LIMIT := 3600

.PHONY: ci check-tools lint test test-runs elab mutants targets targets-ring targets-persist model FORCE

ci:
	@rc=0; \
	for step in lint xcheck test elab formal coverage mutants; do \
	  $(MAKE) --no-print-directory $$step || { echo "ci: $$step failed"; rc=1; }; \
	done; \
	exit $$rc

# The team tools and the open tools come with the machine and are never
# installed here
check-tools:
	@rc=0; \
	for tool in $(TEAM_TOOLS) verilator slang verible-verilog-format eqy yosys; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool is not on PATH" >&2; rc=1; }; \
	done; \
	exit $$rc

# Lint

LINT_DIR := $(BUILD)/lint

lint:
	@mkdir -p $(LINT_DIR)
	@rc=0; \
	check() { \
	  name=$$1; shift; \
	  if timeout $(RUN_LIMIT) "$$@" >$(LINT_DIR)/$$name.log 2>&1; then \
	    echo "PASS lint $$name"; \
	  else \
	    cat $(LINT_DIR)/$$name.log; echo "FAIL lint $$name"; rc=1; \
	  fi; \
	}; \
	check verilator $(VERILATOR_LINT) -f $(TOP_LIST) --top-module cpt_top; \
	check verilator-checkers $(VERILATOR_LINT) -f $(TOP_LIST) -f $(CHECKER_LIST) --top-module cpt_top; \
	check slang $(SLANG_LINT) -f $(TOP_LIST) --top cpt_top; \
	check slang-checkers $(SLANG_LINT) -f $(TOP_LIST) -f $(CHECKER_LIST) --top cpt_top; \
	check verilator-persist $(VERILATOR_LINT) -f $(PERSIST_TOP_LIST) --top-module cpt_persist_top; \
	check verilator-persist-checkers $(VERILATOR_LINT) -f $(PERSIST_TOP_LIST) -f $(PERSIST_CHECKER_LIST) \
	  --top-module cpt_persist_top; \
	check slang-persist $(SLANG_LINT) -f $(PERSIST_TOP_LIST) --top cpt_persist_top; \
	check slang-persist-checkers $(SLANG_LINT) -f $(PERSIST_TOP_LIST) -f $(PERSIST_CHECKER_LIST) \
	  --top cpt_persist_top; \
	check format $(FORMAT_CHECK); \
	exit $$rc

# Tests

TEST_DIR := $(BUILD)/test
VL_DIR := $(TEST_DIR)/verilator

UNITS := $(sort \
  $(if $(wildcard $(UNIT_LIST)),$(shell sed -e 's/#.*//' $(UNIT_LIST))) \
  $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)))

# One word per line of the tests list: top.NAME.SEED, or bad.N where a line
# cannot be read
TOP_RUNS := $(if $(wildcard $(TESTS_LIST)),$(shell awk \
  '{ sub(/\#.*/, "") } NF == 0 { next } \
   $$1 ~ /^[A-Za-z0-9_-]+$$/ && $$2 ~ /^[0-9]+$$/ { print "top." $$1 "." $$2; next } \
   { print "bad." NR }' $(TESTS_LIST)),nolist)

# The 16-node ring testbench has a list of its own: ring16.NAME.SEED, or ring16bad.N
RING_RUNS := $(if $(wildcard $(RING_LIST)),$(shell awk \
  '{ sub(/\#.*/, "") } NF == 0 { next } \
   $$1 ~ /^[A-Za-z0-9_-]+$$/ && $$2 ~ /^[0-9]+$$/ { print "ring16." $$1 "." $$2; next } \
   { print "ring16bad." NR }' $(RING_LIST)),ring16nolist)

# The persist-ordering controller's tests: persist.NAME.SEED, or persistbad.N
PERSIST_RUNS := $(if $(wildcard $(PERSIST_TESTS_LIST)),$(shell awk \
  '{ sub(/\#.*/, "") } NF == 0 { next } \
   $$1 ~ /^[A-Za-z0-9_-]+$$/ && $$2 ~ /^[0-9]+$$/ { print "persist." $$1 "." $$2; next } \
   { print "persistbad." NR }' $(PERSIST_TESTS_LIST)),persistnolist)

SIMULATORS := $(SIM_NAME) verilator

RESULTS := $(foreach r,$(addprefix unit.,$(UNITS)) $(filter top.%,$(TOP_RUNS)) \
  $(filter ring16.%,$(RING_RUNS)) $(filter persist.%,$(PERSIST_RUNS)), \
  $(foreach s,$(SIMULATORS),$(TEST_DIR)/$(r).$(s).res)) \
  $(addprefix $(TEST_DIR)/,$(addsuffix .res,$(filter-out top.%,$(TOP_RUNS)))) \
  $(addprefix $(TEST_DIR)/,$(addsuffix .res,$(filter-out ring16.%,$(RING_RUNS)))) \
  $(addprefix $(TEST_DIR)/,$(addsuffix .res,$(filter-out persist.%,$(PERSIST_RUNS))))

# The C model files named in the top-level file list are compiled as C and
# linked into the Verilator build, which would otherwise compile them as C++
VERILATOR_ROOT_DIR := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
MODEL_CFLAGS := -O2 -I dv/model -I $(VERILATOR_ROOT_DIR)/include/vltstd
PERSIST_MODEL_CFLAGS := -O2 -I dv/persist -I dv/persist/model -I $(VERILATOR_ROOT_DIR)/include/vltstd
C_FILE := '\.(c|cc|cpp)[[:space:]]*$$'

# $(1) name, $(2) seed, $(3) simulator, $(4) result file, $(5) command
define run_test
mkdir -p $(dir $(4)); \
log=$(4:.res=.log); \
timeout $(RUN_LIMIT) $(5) >$$log 2>&1; rc=$$?; \
if [ $$rc -eq 124 ]; then detail="wall-clock limit of $(RUN_LIMIT) s"; \
elif [ $$rc -ne 0 ]; then detail="exit $$rc"; \
elif ! grep -q 'TEST PASSED' $$log; then detail="no TEST PASSED"; \
else detail=; fi; \
printf '%s\t%s\t%s\t%s\t%s\t%s\n' '$(1)' '$(2)' '$(3)' \
  "$$([ -z "$$detail" ] && echo PASS || echo FAIL)" "$$detail" "$$log" >$(4)
endef

# $(1) name, $(2) seed, $(3) simulator, $(4) result file, $(5) reason
define fail_test
mkdir -p $(dir $(4)); \
printf '%s\t%s\t%s\t%s\t%s\t%s\n' '$(1)' '$(2)' '$(3)' FAIL "$(5)" - >$(4)
endef

# Verilator builds, one per testbench
$(VL_DIR)/unit.%.status: FORCE
	@mkdir -p $(@D)
	@if [ ! -f dv/unit/$*/tb.f ]; then echo "missing dv/unit/$*/tb.f" >$@; \
	elif timeout $(BUILD_LIMIT) $(VERILATOR_BUILD) -f dv/unit/$*/tb.f --top-module tb_$* \
	  -Mdir $(VL_DIR)/unit.$* -o sim >$(VL_DIR)/unit.$*.log 2>&1; then echo ok >$@; \
	else echo "build failed, see $(VL_DIR)/unit.$*.log" >$@; fi

$(VL_DIR)/top.status: FORCE
	@mkdir -p $(@D) $(VL_DIR)/model
	@rm -f $(VL_DIR)/model/*.o
	@if [ ! -f $(TOP_TB_LIST) ]; then echo "missing $(TOP_TB_LIST)" >$@; \
	elif ! (for c in $$(grep -E '\.c[[:space:]]*$$' $(TOP_TB_LIST)); do \
	  cc $(MODEL_CFLAGS) -c -o $(VL_DIR)/model/$$(basename $$c .c).o $$c || exit 1; \
	done) >$(VL_DIR)/model.log 2>&1; then echo "model build failed, see $(VL_DIR)/model.log" >$@; \
	elif ! { grep -vE $(C_FILE) $(TOP_TB_LIST) >$(VL_DIR)/tb_top.f || true; \
	  timeout $(BUILD_LIMIT) $(VERILATOR_BUILD) -f $(VL_DIR)/tb_top.f \
	  $$(ls $(abspath $(VL_DIR))/model/*.o 2>/dev/null) \
	  $$(grep -E '\.(cc|cpp)[[:space:]]*$$' $(TOP_TB_LIST) | sed 's|^|$(CURDIR)/|') \
	  -CFLAGS -I$(CURDIR)/dv/model --top-module tb_top \
	  -Mdir $(VL_DIR)/top -o sim >$(VL_DIR)/top.log 2>&1; }; then echo "build failed, see $(VL_DIR)/top.log" >$@; \
	else echo ok >$@; fi

$(VL_DIR)/ring16.status: FORCE
	@mkdir -p $(@D) $(VL_DIR)/ring16-model
	@rm -f $(VL_DIR)/ring16-model/*.o
	@if [ ! -f $(RING_TB_LIST) ]; then echo "missing $(RING_TB_LIST)" >$@; \
	elif ! (for c in $$(grep -E '\.c[[:space:]]*$$' $(RING_TB_LIST)); do \
	  cc $(MODEL_CFLAGS) -c -o $(VL_DIR)/ring16-model/$$(basename $$c .c).o $$c || exit 1; \
	done) >$(VL_DIR)/ring16-model.log 2>&1; then echo "model build failed, see $(VL_DIR)/ring16-model.log" >$@; \
	elif ! { grep -vE $(C_FILE) $(RING_TB_LIST) >$(VL_DIR)/tb_ring16.f || true; \
	  timeout $(BUILD_LIMIT) $(VERILATOR_BUILD) -f $(VL_DIR)/tb_ring16.f \
	  $$(ls $(abspath $(VL_DIR))/ring16-model/*.o 2>/dev/null) \
	  -CFLAGS -I$(CURDIR)/dv/model --top-module tb_ring16 \
	  -Mdir $(VL_DIR)/ring16 -o sim >$(VL_DIR)/ring16.log 2>&1; }; then echo "build failed, see $(VL_DIR)/ring16.log" >$@; \
	else echo ok >$@; fi

$(VL_DIR)/persist.status: FORCE
	@mkdir -p $(@D) $(VL_DIR)/persist-model
	@rm -f $(VL_DIR)/persist-model/*.o
	@if [ ! -f $(PERSIST_TB_LIST) ]; then echo "missing $(PERSIST_TB_LIST)" >$@; \
	elif ! (for c in $$(grep -E '\.c[[:space:]]*$$' $(PERSIST_TB_LIST)); do \
	  cc $(PERSIST_MODEL_CFLAGS) -c -o $(VL_DIR)/persist-model/$$(basename $$c .c).o $$c || exit 1; \
	done) >$(VL_DIR)/persist-model.log 2>&1; then echo "model build failed, see $(VL_DIR)/persist-model.log" >$@; \
	elif ! { grep -vE $(C_FILE) $(PERSIST_TB_LIST) >$(VL_DIR)/tb_persist.f || true; \
	  timeout $(BUILD_LIMIT) $(VERILATOR_BUILD) -f $(VL_DIR)/tb_persist.f \
	  $$(ls $(abspath $(VL_DIR))/persist-model/*.o 2>/dev/null) \
	  -CFLAGS -I$(CURDIR)/dv/persist -CFLAGS -I$(CURDIR)/dv/persist/model --top-module tb_persist \
	  -Mdir $(VL_DIR)/persist -o sim >$(VL_DIR)/persist.log 2>&1; }; then echo "build failed, see $(VL_DIR)/persist.log" >$@; \
	else echo ok >$@; fi

# Unit testbenches
$(TEST_DIR)/unit.%.$(SIM_NAME).res: FORCE
	@if [ ! -f dv/unit/$*/tb.f ]; then \
	  $(call fail_test,unit:$*,1,$(SIM_NAME),$@,missing dv/unit/$*/tb.f); \
	else \
	  $(call run_test,unit:$*,1,$(SIM_NAME),$@,$(call SIM,dv/unit/$*/tb.f,tb_$*,1) +seed=1); \
	fi

$(TEST_DIR)/unit.%.verilator.res: $(VL_DIR)/unit.%.status
	@if [ "$$(cat $<)" != ok ]; then \
	  $(call fail_test,unit:$*,1,verilator,$@,$$(cat $<)); \
	else \
	  $(call run_test,unit:$*,1,verilator,$@,$(VL_DIR)/unit.$*/sim $(call VERILATOR_RUN_OPTS,1) +seed=1); \
	fi

# Top-level tests: the stem is NAME.SEED
plusargs = $$(awk -v n=$(1) -v s=$(2) '{ sub(/\#.*/, "") } $$1 == n && $$2 == s \
  { for (i = 3; i <= NF; i++) printf " %s", $$i; exit }' $(TESTS_LIST))

$(TEST_DIR)/bad.%.res: FORCE
	@$(call fail_test,$(TESTS_LIST):$*,-,-,$@,line is not NAME SEED [PLUSARGS])

$(TEST_DIR)/nolist.res: FORCE
	@$(call fail_test,$(TESTS_LIST),-,-,$@,missing $(TESTS_LIST))

$(TEST_DIR)/top.%.$(SIM_NAME).res: FORCE
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	if [ ! -f $(TOP_TB_LIST) ]; then \
	  $(call fail_test,$(basename $*),$(subst .,,$(suffix $*)),$(SIM_NAME),$@,missing $(TOP_TB_LIST)); \
	else \
	  $(call run_test,$(basename $*),$(subst .,,$(suffix $*)),$(SIM_NAME),$@,\
	    $(call SIM,$(TOP_TB_LIST),tb_top,$$seed) +test=$$name +seed=$$seed \
	    $(call plusargs,$$name,$$seed)); \
	fi

$(TEST_DIR)/top.%.verilator.res: $(VL_DIR)/top.status
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	if [ "$$(cat $<)" != ok ]; then \
	  $(call fail_test,$(basename $*),$(subst .,,$(suffix $*)),verilator,$@,$$(cat $<)); \
	else \
	  $(call run_test,$(basename $*),$(subst .,,$(suffix $*)),verilator,$@,\
	    $(VL_DIR)/top/sim $(call VERILATOR_RUN_OPTS,$$seed) +test=$$name +seed=$$seed \
	    $(call plusargs,$$name,$$seed)); \
	fi

# 16-node ring tests: the stem is NAME.SEED
ring_plusargs = $$(awk -v n=$(1) -v s=$(2) '{ sub(/\#.*/, "") } $$1 == n && $$2 == s \
  { for (i = 3; i <= NF; i++) printf " %s", $$i; exit }' $(RING_LIST))

$(TEST_DIR)/ring16bad.%.res: FORCE
	@$(call fail_test,$(RING_LIST):$*,-,-,$@,line is not NAME SEED [PLUSARGS])

$(TEST_DIR)/ring16nolist.res: FORCE
	@$(call fail_test,$(RING_LIST),-,-,$@,missing $(RING_LIST))

$(TEST_DIR)/ring16.%.$(SIM_NAME).res: FORCE
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	if [ ! -f $(RING_TB_LIST) ]; then \
	  $(call fail_test,ring16:$(basename $*),$(subst .,,$(suffix $*)),$(SIM_NAME),$@,missing $(RING_TB_LIST)); \
	else \
	  $(call run_test,ring16:$(basename $*),$(subst .,,$(suffix $*)),$(SIM_NAME),$@,\
	    $(call SIM,$(RING_TB_LIST),tb_ring16,$$seed) +test=$$name +seed=$$seed \
	    $(call ring_plusargs,$$name,$$seed)); \
	fi

$(TEST_DIR)/ring16.%.verilator.res: $(VL_DIR)/ring16.status
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	if [ "$$(cat $<)" != ok ]; then \
	  $(call fail_test,ring16:$(basename $*),$(subst .,,$(suffix $*)),verilator,$@,$$(cat $<)); \
	else \
	  $(call run_test,ring16:$(basename $*),$(subst .,,$(suffix $*)),verilator,$@,\
	    $(VL_DIR)/ring16/sim $(call VERILATOR_RUN_OPTS,$$seed) +test=$$name +seed=$$seed \
	    $(call ring_plusargs,$$name,$$seed)); \
	fi

# Persist-ordering controller tests: the stem is NAME.SEED
persist_plusargs = $$(awk -v n=$(1) -v s=$(2) '{ sub(/\#.*/, "") } $$1 == n && $$2 == s \
  { for (i = 3; i <= NF; i++) printf " %s", $$i; exit }' $(PERSIST_TESTS_LIST))

$(TEST_DIR)/persistbad.%.res: FORCE
	@$(call fail_test,$(PERSIST_TESTS_LIST):$*,-,-,$@,line is not NAME SEED [PLUSARGS])

$(TEST_DIR)/persistnolist.res: FORCE
	@$(call fail_test,$(PERSIST_TESTS_LIST),-,-,$@,missing $(PERSIST_TESTS_LIST))

$(TEST_DIR)/persist.%.$(SIM_NAME).res: FORCE
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	if [ ! -f $(PERSIST_TB_LIST) ]; then \
	  $(call fail_test,persist:$(basename $*),$(subst .,,$(suffix $*)),$(SIM_NAME),$@,missing $(PERSIST_TB_LIST)); \
	else \
	  $(call run_test,persist:$(basename $*),$(subst .,,$(suffix $*)),$(SIM_NAME),$@,\
	    $(call SIM,$(PERSIST_TB_LIST),tb_persist,$$seed) +test=$$name +seed=$$seed \
	    $(call persist_plusargs,$$name,$$seed)); \
	fi

$(TEST_DIR)/persist.%.verilator.res: $(VL_DIR)/persist.status
	@name=$(basename $*); seed=$(subst .,,$(suffix $*)); \
	if [ "$$(cat $<)" != ok ]; then \
	  $(call fail_test,persist:$(basename $*),$(subst .,,$(suffix $*)),verilator,$@,$$(cat $<)); \
	else \
	  $(call run_test,persist:$(basename $*),$(subst .,,$(suffix $*)),verilator,$@,\
	    $(VL_DIR)/persist/sim $(call VERILATOR_RUN_OPTS,$$seed) +test=$$name +seed=$$seed \
	    $(call persist_plusargs,$$name,$$seed)); \
	fi

test-runs: $(RESULTS)

# Known failures still run. Their result is printed and counted apart, and a
# known failure that passes is reported so that its line can be removed.
test:
	@rm -f $(TEST_DIR)/*.res $(TEST_DIR)/*.log
	@$(MAKE) --no-print-directory -k -j$(NPROC) test-runs || true
	@for r in $(RESULTS); do \
	  [ -f $$r ] || printf '%s\t-\t-\tFAIL\tdid not run\t-\n' $$(basename $$r .res) >$$r; \
	done
	@awk -F '\t' -v known_list=$(KNOWN_LIST) ' \
	  BEGIN { \
	    while ((getline line < known_list) > 0) { \
	      sub(/#.*/, "", line); \
	      if (split(line, words, " ") == 0) continue; \
	      reason = line; sub(/^[ \t]*[^ \t]+[ \t]*/, "", reason); \
	      if (reason == "") { printf "FAIL        %s: no reason for %s\n", known_list, words[1]; failed++; continue } \
	      known[words[1]] = reason; \
	    } \
	  } \
	  { \
	    label = $$1 ($$1 ~ /^unit:/ || $$2 == "-" ? "" : " seed=" $$2) ($$3 == "-" ? "" : " [" $$3 "]"); \
	    if ($$4 == "PASS" && ($$1 in known)) { printf "KNOWN PASS  %s: known failure now passes\n", label; passed++; fixed++ } \
	    else if ($$4 == "PASS") { printf "PASS        %s\n", label; passed++ } \
	    else if ($$1 in known) { printf "KNOWN FAIL  %s: %s (%s)\n", label, $$5, known[$$1]; known_failed++ } \
	    else { printf "FAIL        %s: %s%s\n", label, $$5, $$6 == "-" ? "" : " (" $$6 ")"; failed++ } \
	  } \
	  END { \
	    printf "%d known failures still failing, %d known failures now passing\n", known_failed, fixed; \
	    printf "%d passed, %d failed\n", passed, failed; \
	    exit (failed > 0) \
	  }' $(sort $(RESULTS)) /dev/null

# Line and branch coverage over the Verilator runs of make test

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_BUILD := $(VERILATOR_BUILD) --coverage-line --coverage-user
COVERAGE_TARGET := 90

.PHONY: coverage

coverage:
	@BUILD_DIR=$(COVERAGE_DIR) JOBS=$(NPROC) RUN_LIMIT=$(RUN_LIMIT) BUILD_LIMIT=$(BUILD_LIMIT) TARGET=$(COVERAGE_TARGET) \
	  RUNS='$(addprefix unit.,$(UNITS)) $(TOP_RUNS) $(RING_RUNS) $(PERSIST_RUNS)' \
	  VERILATOR_BUILD='$(COVERAGE_BUILD)' RUN_OPTS='$(call VERILATOR_RUN_OPTS,$$seed)' \
	  TESTS_LIST=$(TESTS_LIST) TOP_TB_LIST=$(TOP_TB_LIST) RING_LIST=$(RING_LIST) \
	  RING_TB_LIST=$(RING_TB_LIST) MODEL_CFLAGS='$(MODEL_CFLAGS)' \
	  PERSIST_TESTS_LIST=$(PERSIST_TESTS_LIST) PERSIST_TB_LIST=$(PERSIST_TB_LIST) \
	  PERSIST_MODEL_CFLAGS='$(PERSIST_MODEL_CFLAGS)' KNOWN_LIST=$(KNOWN_LIST) \
	  dv/coverage/run.sh

# Elaboration check

ELAB_DIR := $(BUILD)/elab

elab:
	@mkdir -p $(ELAB_DIR)
	@rc=0; \
	for pair in cpt_top:$(TOP_LIST) cpt_persist_top:$(PERSIST_TOP_LIST); do \
	  top=$${pair%%:*}; list=$${pair#*:}; log=$(ELAB_DIR)/$$top.log; \
	  if timeout $(RUN_LIMIT) $(call ELAB_CHECK,$$top,$$list) >$$log 2>&1; then \
	    cat $$log; echo "PASS elab $$top"; \
	  else \
	    cat $$log; echo "FAIL elab $$top"; rc=1; \
	  fi; \
	done; \
	exit $$rc

# Mutants, all rows or those of the units that MUTANT_UNITS matches (for
# example MUTANT_UNITS=persist_)

MUTANT_UNITS ?=

mutants:
	@SIM_GUARDED=$(CURDIR)/$(SIM_GUARDED) BUILD_DIR=$(BUILD)/mutants JOBS=$(NPROC) \
	  UNITS='$(MUTANT_UNITS)' dv/mutants/run.sh

# Measured figures

TARGETS_DIR := $(BUILD)/targets

# Page hits (targets) and range hits (range_targets)
targets:
	@mkdir -p $(TARGETS_DIR)
	@failed=0; \
	for test in targets range_targets; do \
	  seed=$$(awk -v t=$$test '{ sub(/#.*/, "") } $$1 == t { print $$2; exit }' $(TESTS_LIST) 2>/dev/null); \
	  seed=$${seed:-1}; log=$(TARGETS_DIR)/$$test.log; \
	  timeout $(RUN_LIMIT) $(call SIM,$(TOP_TB_LIST),tb_top,$$seed) \
	    +test=$$test +seed=$$seed $(call plusargs,$$test,$$seed) >$$log 2>&1; rc=$$?; \
	  grep '^TARGET' $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q 'TEST PASSED' $$log || ! grep -q '^TARGET' $$log; then \
	    echo "FAIL $$test (exit $$rc, see $$log)"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# Average walker reads per nested walk, one line per page-size setup

.PHONY: targets-nested

targets-nested:
	@mkdir -p $(TARGETS_DIR)
	@seed=$$(awk '{ sub(/#.*/, "") } $$1 == "nested_targets" { print $$2; exit }' $(TESTS_LIST) 2>/dev/null); \
	seed=$${seed:-1}; log=$(TARGETS_DIR)/nested_targets.log; \
	timeout $(RUN_LIMIT) $(call SIM,$(TOP_TB_LIST),tb_top,$$seed) \
	  +test=nested_targets +seed=$$seed >$$log 2>&1; rc=$$?; \
	grep '^TARGET' $$log; \
	if [ $$rc -ne 0 ] || ! grep -q 'TEST PASSED' $$log || \
	  [ $$(grep -c '^TARGET nested_reads_per_walk=[0-9.]* (' $$log) -ne 2 ]; then \
	  echo "FAIL targets-nested (exit $$rc, see $$log)"; exit 1; \
	fi

# Node shootdown time for a probe, a scan and INV_ALL under random walks

.PHONY: targets-shootdown

targets-shootdown:
	@mkdir -p $(TARGETS_DIR)
	@seed=$$(awk '{ sub(/#.*/, "") } $$1 == "shootdown_targets" { print $$2; exit }' $(TESTS_LIST) 2>/dev/null); \
	seed=$${seed:-1}; log=$(TARGETS_DIR)/shootdown_targets.log; \
	timeout $(RUN_LIMIT) $(call SIM,$(TOP_TB_LIST),tb_top,$$seed) \
	  +test=shootdown_targets +seed=$$seed $(call plusargs,shootdown_targets,$$seed) >$$log 2>&1; rc=$$?; \
	grep '^TARGET' $$log; \
	if [ $$rc -ne 0 ] || ! grep -q 'TEST PASSED' $$log || \
	  ! grep -q '^TARGET shootdown_cycles probe=[0-9]* scan=[0-9]* all=[0-9]*' $$log; then \
	  echo "FAIL targets-shootdown (exit $$rc, see $$log)"; exit 1; \
	fi

targets-ring:
	@mkdir -p $(TARGETS_DIR)
	@seed=$$(awk '{ sub(/#.*/, "") } $$1 == "ring_target" { print $$2; exit }' $(RING_LIST) 2>/dev/null); \
	seed=$${seed:-1}; log=$(TARGETS_DIR)/ring_target.log; \
	timeout $(RUN_LIMIT) $(call SIM,$(RING_TB_LIST),tb_ring16,$$seed) \
	  +test=ring_target +seed=$$seed >$$log 2>&1; rc=$$?; \
	grep '^TARGET' $$log; \
	if [ $$rc -ne 0 ] || ! grep -q 'TEST PASSED' $$log || \
	  ! grep -q '^TARGET ring16_cycles probe=[0-9]* scan=[0-9]*' $$log; then \
	  echo "FAIL targets-ring (exit $$rc, see $$log)"; exit 1; \
	fi
	@seed=$$(awk '{ sub(/#.*/, "") } $$1 == "ring_fair" { print $$2; exit }' $(RING_LIST) 2>/dev/null); \
	seed=$${seed:-1}; log=$(TARGETS_DIR)/ring_fair.log; \
	timeout $(RUN_LIMIT) $(call SIM,$(RING_TB_LIST),tb_ring16,$$seed) \
	  +test=ring_fair +seed=$$seed >$$log 2>&1; rc=$$?; \
	grep '^TARGET' $$log; \
	if [ $$rc -ne 0 ] || ! grep -q 'TEST PASSED' $$log || \
	  ! grep -q '^TARGET ring16_cycles_loaded worst=[0-9]* mean=[0-9]*' $$log; then \
	  echo "FAIL targets-ring (exit $$rc, see $$log)"; exit 1; \
	fi
	@echo "TARGET ring16_cycles target=5000 (one command, idle ring)"

# Persist-ordering controller figures, from its targets test. Each pattern
# must match one TARGET line, and the rate is measured at six B latencies.
PERSIST_TARGET_LINES := 'issue_latency=[0-9]+ ' 'durable_answer=[0-9]+ next_epoch_awvalid=[0-9]+ ' \
  'order_answer=[0-9]+ ' 'rate latency=[0-9]+ in=[0-9.]+ out=[0-9.]+ '
PERSIST_RATE_POINTS := 6

targets-persist:
	@mkdir -p $(TARGETS_DIR)
	@seed=$$(awk '{ sub(/#.*/, "") } $$1 == "targets" { print $$2; exit }' $(PERSIST_TESTS_LIST) 2>/dev/null); \
	seed=$${seed:-1}; log=$(TARGETS_DIR)/persist_targets.log; \
	timeout $(RUN_LIMIT) $(call SIM,$(PERSIST_TB_LIST),tb_persist,$$seed) \
	  +test=targets +seed=$$seed $(call persist_plusargs,targets,$$seed) >$$log 2>&1; rc=$$?; \
	grep '^TARGET' $$log; failed=0; \
	for line in $(PERSIST_TARGET_LINES); do \
	  grep -qE "^TARGET $$line" $$log || { echo "missing TARGET line: $$line"; failed=1; }; \
	done; \
	[ $$(grep -cE '^TARGET rate latency=' $$log) -eq $(PERSIST_RATE_POINTS) ] || \
	  { echo "expected $(PERSIST_RATE_POINTS) rate lines"; failed=1; }; \
	if [ $$rc -ne 0 ] || ! grep -q 'TEST PASSED' $$log || [ $$failed -ne 0 ]; then \
	  echo "FAIL targets-persist (exit $$rc, see $$log)"; exit 1; \
	fi

# Synthesis

SYNTH_TOP ?= cpt_top
SYNTH_KEEP ?=
SYNTH_LIST ?= $(TOP_LIST)
SYNTH_SDC ?= syn/cpt_top.sdc
SYNTH_RESETS ?= rst_n axi_rst_n
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_TOP)$(if $(strip $(SYNTH_KEEP)),-kept)

# The persist-ordering controller, flat, or with PERSIST_KEEP=1 each unit kept
PERSIST_UNITS := cpt_persist_ingress cpt_persist_slots cpt_persist_egress cpt_persist_epoch \
  cpt_persist_regs cpt_persist_buffer
PERSIST_KEEP ?=

.PHONY: synth synth-persist

synth-persist:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=cpt_persist_top SYNTH_LIST=$(PERSIST_TOP_LIST) \
	  SYNTH_SDC=syn/cpt_persist_top.sdc SYNTH_RESETS=rst_n \
	  SYNTH_KEEP="$(if $(PERSIST_KEEP),$(PERSIST_UNITS))"

synth:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@if ! timeout $(RUN_LIMIT) $(call SYNTH,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_KEEP),$(SYNTH_RESETS)) \
	  >$(SYNTH_DIR)/synth.log 2>&1; then \
	  tail -n 20 $(SYNTH_DIR)/synth.log; echo "FAIL synth $(SYNTH_TOP), see $(SYNTH_DIR)/synth.log"; exit 1; \
	fi
	@$(SYNTH_REPORT) $(SYNTH_DIR) $(SYNTH_DIR)/synth.log | tee $(SYNTH_DIR)/report.txt

# Layout and sign-off, outside CI
#
# Synthesis of the block decides the layout: whole up to PNR_CELL_LIMIT cells,
# and unit by unit past it, each unit with the same config and SDC (the TLB's
# top itself holds only wiring and the two reset synchronizers). PNR_TOPS
# names the tops to lay out instead. Each routed netlist is then proved equal to its
# RTL, and the synthesized block runs the gate-level tests. The TLB is the
# default block, and pnr-persist and gate-persist run the same rules on the
# persist-ordering controller.

PNR_DIR ?= $(BUILD)/pnr
PNR_BLOCK ?= cpt_top
PNR_LIST ?= $(TOP_LIST)
PNR_SDC_FILE ?= syn/cpt_top.sdc
PNR_MACROS ?= fakeram_256x128
# The equivalence run of the whole block starts from these resets, because the
# TLB's synchronizer flops have no reset pin and only a reset gives them a value
PNR_RESETS ?= rst_n axi_rst_n
# Reset inputs named to synthesis of the whole block (units laid out alone get none)
PNR_SYNTH_RESETS ?= rst_n axi_rst_n
PNR_UNITS ?= cpt_lookup cpt_context_table cpt_page_tlb cpt_page_walker cpt_axi_read \
  cpt_range_tlb cpt_range_walker cpt_shootdown cpt_ring_node cpt_regs
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
PNR_REPORT := python3 syn/pnr/report.py
PNR_CELL_LIMIT := 40000
PNR_TOPS ?=
PNR_LIMIT := 5400
PNR_RESULTS = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base

# Gate-level tests of the block's synthesized netlist
GATE_DIR ?= $(BUILD)/gate
GATE_PKG ?= rtl/cpt_pkg.sv
GATE_MODELS ?= dv/gate/fakeram_256x128.sv
GATE_TB_LIST ?= $(TOP_TB_LIST)
GATE_TB_TOP ?= tb_top
GATE_RESET_TB ?= tb_gate_reset
GATE_TEST := random
GATE_SEED := 1

PERSIST_PNR_VARS := PNR_DIR=$(BUILD)/pnr-persist PNR_BLOCK=cpt_persist_top \
  PNR_LIST=$(PERSIST_TOP_LIST) PNR_SDC_FILE=syn/cpt_persist_top.sdc PNR_MACROS=fakeregfile_64x64 PNR_RESETS= PNR_SYNTH_RESETS=rst_n \
  PNR_UNITS="$(PERSIST_UNITS)" GATE_DIR=$(BUILD)/gate-persist GATE_PKG=rtl/persist/cpt_persist_pkg.sv \
  GATE_MODELS=dv/gate/fakeregfile_64x64.sv GATE_TB_LIST=$(PERSIST_TB_LIST) GATE_TB_TOP=tb_persist \
  GATE_RESET_TB=tb_gate_persist_reset

.PHONY: pnr pnr-tops gate pnr-persist gate-persist

pnr-persist:
	@$(MAKE) --no-print-directory pnr $(PERSIST_PNR_VARS)

gate-persist:
	@$(MAKE) --no-print-directory gate $(PERSIST_PNR_VARS)

pnr:
	@for tool in $(SIGNOFF_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "FAIL pnr: $$tool is not on PATH"; exit 1; }; \
	done
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory $(PNR_DIR)/$(PNR_BLOCK)/synth.status
	@if [ "$$(cat $(PNR_DIR)/$(PNR_BLOCK)/synth.status)" != ok ]; then \
	  echo "FAIL pnr: $$(cat $(PNR_DIR)/$(PNR_BLOCK)/synth.status)"; exit 1; \
	fi
	@cells=$$(awk '$$1 == "cells" { c = $$2 } $$1 == "macros" { m = $$2 } END { print c - m }' \
	  $(PNR_DIR)/$(PNR_BLOCK)/synth/summary.txt); \
	if [ -n "$(strip $(PNR_TOPS))" ]; then tops="$(strip $(PNR_TOPS))"; \
	elif [ "$$cells" -le $(PNR_CELL_LIMIT) ]; then tops=$(PNR_BLOCK); \
	else tops="$(PNR_UNITS)"; fi; \
	echo "pnr: synthesis gives $$cells cells (limit $(PNR_CELL_LIMIT)), laying out $$tops"; \
	echo "$$tops" >$(PNR_DIR)/tops.txt; \
	$(MAKE) --no-print-directory -k pnr-tops PNR_RUN_TOPS="$$tops" || true
	@rc=0; reports=; \
	for top in $$(cat $(PNR_DIR)/tops.txt); do \
	  status=$$(cat $(PNR_DIR)/$$top/layout.status 2>/dev/null || echo "did not run"); \
	  case "$$status" in \
	    ok*) echo "PASS pnr $$top: layout ran in $${status#ok } s"; \
	      reports="$$reports $$top $(PNR_DIR)/$$top/flow";; \
	    *) echo "FAIL pnr $$top: $$status"; rc=1;; \
	  esac; \
	done; \
	if [ -n "$$reports" ]; then \
	  $(PNR_REPORT) $$reports >$(PNR_DIR)/report.txt 2>&1 || rc=1; cat $(PNR_DIR)/report.txt; \
	fi; \
	for top in $$(cat $(PNR_DIR)/tops.txt); do \
	  status=$$(cat $(PNR_DIR)/$$top/equivalence.status 2>/dev/null || echo "did not run"); \
	  case "$$status" in \
	    ok*) echo "PASS pnr $$top: routed netlist equal to the RTL, proved in $${status#ok } s";; \
	    *) echo "FAIL pnr $$top: equivalence $$status"; rc=1;; \
	  esac; \
	done; \
	$(MAKE) --no-print-directory gate || rc=1; \
	exit $$rc

pnr-tops: $(foreach top,$(PNR_RUN_TOPS),$(PNR_DIR)/$(top)/equivalence.status)

$(PNR_DIR)/%/synth.status:
	@rm -rf $(PNR_DIR)/$*/synth
	@mkdir -p $(PNR_DIR)/$*/synth
	@if timeout $(RUN_LIMIT) $(call SYNTH,$*,$(PNR_LIST),$(PNR_SDC_FILE),$(PNR_DIR)/$*/synth,,$(if $(filter $*,$(PNR_BLOCK)),$(PNR_SYNTH_RESETS))) \
	  >$(PNR_DIR)/$*/synth/synth.log 2>&1; then echo ok; \
	else echo "synthesis failed, see $(PNR_DIR)/$*/synth/synth.log"; fi >$@

$(PNR_DIR)/%/layout.status: $(PNR_DIR)/%/synth.status
	@if [ "$$(cat $<)" != ok ]; then cat $< >$@; exit 0; fi; \
	echo "pnr: layout of $*"; \
	start=$$(date +%s); \
	if timeout $(PNR_LIMIT) $(call PNR_FLOW,$(PNR_CONFIG),$(CURDIR)/$(PNR_DIR)/$*/flow) \
	  PNR_TOP=$* PNR_NETLIST=$(CURDIR)/$(PNR_DIR)/$*/synth/netlist.v \
	  PNR_SDC=$(CURDIR)/$(PNR_SDC_FILE) PNR_MACROS="$(PNR_MACROS)" \
	  PNR_SCRIPTS=$(CURDIR)/syn/pnr finish \
	  >$(PNR_DIR)/$*/flow.log 2>&1; then echo "ok $$(( $$(date +%s) - start ))"; \
	else echo "layout failed after $$(( $$(date +%s) - start )) s, see $(PNR_DIR)/$*/flow.log"; \
	fi >$@

$(PNR_DIR)/%/equivalence.status: $(PNR_DIR)/%/layout.status
	@if [ "$$(cut -d' ' -f1 $<)" != ok ]; then echo "not run, no routed netlist" >$@; exit 0; fi; \
	echo "pnr: equivalence of $*"; \
	start=$$(date +%s); \
	timeout $(PNR_LIMIT) $(call EQCHECK,$*,$(PNR_LIST),$(call PNR_RESULTS,$*)/6_final.v,$(PNR_DIR)/$*/synth/hints,$(PNR_DIR)/$*/equivalence,$(PNR_MACROS),$(if $(filter $*,$(PNR_BLOCK)),$(PNR_RESETS))) \
	  >$(PNR_DIR)/$*/equivalence.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ]; then echo "ok $$(( $$(date +%s) - start ))"; \
	else echo "failed with exit $$rc after $$(( $$(date +%s) - start )) s, see $(PNR_DIR)/$*/equivalence.log"; \
	fi >$@

# Gate-level tests of the synthesized block: one top-level test, and the
# reset from an unknown state with every control output known after it

GATE_NETLIST = $(PNR_DIR)/$(PNR_BLOCK)/synth/netlist.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

gate:
	@[ -f $(GATE_NETLIST) ] || $(MAKE) --no-print-directory $(PNR_DIR)/$(PNR_BLOCK)/synth.status
	@[ -f $(GATE_NETLIST) ] || { echo "FAIL gate: no netlist, $$(cat $(PNR_DIR)/$(PNR_BLOCK)/synth.status)"; exit 1; }
	@[ -n "$(GATE_CELLS)" ] || { echo "FAIL gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ echo $(GATE_PKG); echo $(GATE_NETLIST); printf '%s\n' $(GATE_CELLS); \
	  printf '%s\n' $(GATE_MODELS); } >$(GATE_DIR)/netlist.f
	@{ echo +define+CPT_GATE_NETLIST; cat $(GATE_DIR)/netlist.f; grep -v '^-f' $(GATE_TB_LIST); } \
	  >$(GATE_DIR)/$(GATE_TB_TOP).f
	@{ cat $(GATE_DIR)/netlist.f; echo dv/gate/$(GATE_RESET_TB).sv; } >$(GATE_DIR)/$(GATE_RESET_TB).f
	@rc=0; \
	run() { \
	  name=$$1; log=$(GATE_DIR)/$$name.log; shift; \
	  timeout $(RUN_LIMIT) "$$@" >$$log 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q 'TEST PASSED' $$log; then echo "PASS gate $$name"; \
	  else echo "FAIL gate $$name (exit $$status, see $$log)"; rc=1; fi; \
	}; \
	run $(GATE_TEST).$(GATE_SEED) $(call GATE_SIM,$(GATE_TB_TOP),$(GATE_SEED)) -f $(GATE_DIR)/$(GATE_TB_TOP).f \
	  +test=$(GATE_TEST) +seed=$(GATE_SEED); \
	run reset_from_x $(call GATE_SIM,$(GATE_RESET_TB),$(GATE_SEED)) -f $(GATE_DIR)/$(GATE_RESET_TB).f \
	  +seed=$(GATE_SEED); \
	exit $$rc

# Model against the instruction-set simulator

XCHECK_SPIKE ?= $(BUILD)/xcheck/venv/bin/spike

.PHONY: xcheck
xcheck:
	@BUILD_DIR=$(BUILD)/xcheck SPIKE=$(XCHECK_SPIKE) dv/xcheck/run.sh

# Formal proofs, one SymbiYosys job per harness in formal/, run side by side.
# Anything but a pass (a counterexample, an undecided induction, an error or
# the wall-clock limit) fails the target.

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS := walker shootdown fill_race persist_order

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.res
	@for job in $(FORMAL_JOBS); do \
	  ( start=$$(date +%s); log=$(FORMAL_DIR)/$$job.log; \
	    if ! command -v sby >/dev/null; then rc=127; echo "sby is not on PATH" >$$log; \
	    else TMPDIR=/tmp timeout $(RUN_LIMIT) sby -f -d $(FORMAL_DIR)/$$job formal/$$job.sby >$$log 2>&1; rc=$$?; fi; \
	    seconds=$$(( $$(date +%s) - start )); \
	    result=$$(grep -a -o 'DONE ([A-Z]*' $$log | tail -n 1 | sed 's/DONE (//'); \
	    if [ $$rc -eq 0 ] && [ "$$result" = PASS ]; then verdict=PASS; \
	    elif [ $$rc -eq 124 ]; then verdict="FAIL (wall-clock limit of $(RUN_LIMIT) s)"; \
	    else verdict="FAIL ($${result:-exit $$rc}, see $$log)"; fi; \
	    echo "$$verdict formal $$job $${seconds}s" >$(FORMAL_DIR)/$$job.res ) & \
	done; wait
	@passed=0; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  if [ -f $(FORMAL_DIR)/$$job.res ]; then line=$$(cat $(FORMAL_DIR)/$$job.res); \
	  else line="FAIL formal $$job (did not run)"; fi; \
	  echo "$$line"; \
	  case "$$line" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Murphi models, outside CI

model:
	$(MAKE) -C model

FORCE:
