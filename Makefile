SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= $(ROOT)/rtl
LINT_DIR := $(ROOT)/rtl/lint
BUILD_DIR ?= $(ROOT)/build/infra
TOP ?= cph_top
JOBS ?= $(shell nproc)

# yosys abc can hang with a long TMPDIR
export TMPDIR := /tmp

ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

# shipped builds, the anti-jam front end with its own top
BUILDS ?= default l1 aj
FLIST_default := $(RTL_DIR)/cph.f
FLIST_l1 := $(RTL_DIR)/cph_l1.f
FLIST_aj := $(RTL_DIR)/cph_aj.f
TOP_aj := cph_aj_top
top_of = $(or $(TOP_$(1)),$(TOP))

# paths inside a file list are relative to the list itself
FLIST_OPT ?= -F

TEST_DIRS ?= $(patsubst %/Makefile,%,$(wildcard $(ROOT)/dv/unit/*/Makefile $(ROOT)/dv/top/Makefile $(ROOT)/dv/track/Makefile \
  $(ROOT)/dv/aj/*/Makefile))

# anti-jam tests run as aj-<folder>, so their names never meet the engine's
test_name = $(if $(findstring /dv/aj/,$(1)),aj-$(notdir $(1)),$(notdir $(1)))
TEST_NAMES = $(foreach dir,$(TEST_DIRS),$(call test_name,$(dir)))
SBY_FILES ?= $(wildcard $(ROOT)/formal/*/*.sby)

need_flist = test -f $(FLIST_$(1)) || { echo "$(2) $(1): file list $(FLIST_$(1)) is missing"; exit 1; }

.PHONY: all lint elab test formal mutants synth synth-aj synth-reduced pnr gate clean

all: lint elab test

# lint

lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@mkdir -p $(BUILD_DIR)/lint
	@$(call need_flist,$*,verilator)
	@log=$(BUILD_DIR)/lint/verilator-$*.log; \
	if verilator --lint-only -Wall --assert --top-module $(call top_of,$*) $(LINT_DIR)/cph.vlt \
	    $(FLIST_OPT) $(FLIST_$*) > $$log 2>&1; then \
	  echo "lint verilator $*: clean"; \
	else \
	  cat $$log; echo "lint verilator $*: FAILED"; exit 1; \
	fi

lint-slang-%:
	@mkdir -p $(BUILD_DIR)/lint
	@$(call need_flist,$*,slang)
	@log=$(BUILD_DIR)/lint/slang-$*.log; \
	if slang --top $(call top_of,$*) -F $(LINT_DIR)/slang.f $(FLIST_OPT) $(FLIST_$*) > $$log 2>&1; then \
	  echo "lint slang $*: clean"; \
	else \
	  cat $$log; echo "lint slang $*: FAILED"; exit 1; \
	fi

# elaboration checks

# read_slang drives a variable that is never assigned from an x buffer, and
# setundef marks top-level outputs that nothing drives. check covers the rest.
define find_undriven
awk '/^  cell /{type=$$2; bad=0} /^  end$$/{type=""} \
  /^  connect / && /[0-9]+'"'"'[01z]*x/ {print "undriven " $$2; n++} \
  type == "$$buf" && /^    connect \\A / && /[0-9]+'"'"'[01z]*x/ {bad=1} \
  type == "$$buf" && bad && /^    connect \\Y / {print "undriven " $$3; n++; bad=0} \
  END{exit n > 0}'
endef

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@$(call need_flist,$*,elab)
	@out=$(BUILD_DIR)/elab/$*; \
	if ! yosys -q -l $$out.log -p "read_slang -D SYNTHESIS --compat=vcs --ignore-assertions \
	    --top $(call top_of,$*) $(FLIST_OPT) $(FLIST_$*); \
	    hierarchy -check -top $(call top_of,$*); proc; flatten; \
	    tee -q -o $$out.latch dump t:\$$dlatch t:\$$adlatch t:\$$sr t:\$$dlatchsr; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr t:\$$dlatchsr; \
	    check -assert; scc -expect 0; \
	    tee -q -o $$out.stat stat; \
	    setundef -undriven -undef o:*; write_rtlil $$out.il" > /dev/null 2>&1; then \
	  grep -E -A12 "ERROR|Warning|found logic loop|conflicting" $$out.log | head -80 || true; \
	  sed -n 's/.*attribute .src "\(.*\)"/latch at \1/p' $$out.latch 2>/dev/null | sort -u || true; \
	  echo "elab $*: FAILED (log $$out.log)"; exit 1; \
	fi; \
	if ! $(find_undriven) $$out.il > $$out.undriven; then \
	  head -40 $$out.undriven; echo "elab $*: FAILED, undriven nets in $$out.il"; exit 1; \
	fi; \
	cells=$$(awk '$$2 == "cells" {print $$1; exit}' $$out.stat); \
	echo "elab $*: $(call top_of,$*) $$cells cells after flatten, no latch, loop, undriven or multiply driven net"

# unit and top-level tests

define summarize_tests
status=0; passed=0; failed=0; skipped=0; known=0; \
printf '%-52s %s\n' test result; \
for pair in $(foreach dir,$(TEST_DIRS),$(dir):$(call test_name,$(dir))); do \
  dir=$${pair%%:*}; name=$${pair##*:}; \
  out=$(BUILD_DIR)/test/$$name; rc=$$(cat $$out.rc); \
  files=$$(find $$out $$dir -maxdepth 4 -name 'results*.xml' -newer $$out.stamp 2>/dev/null || true); \
  rows=$$(for f in $$files; do \
    awk 'BEGIN{RS="<testcase "} NR>1 { \
      match($$0, /classname="[^"]*"/); cls=substr($$0, RSTART+11, RLENGTH-12); \
      match($$0, / name="[^"]*"/); tn=substr($$0, RSTART+7, RLENGTH-8); \
      split($$0, parts, "</testcase>"); body=parts[1]; \
      st="pass"; if (body ~ /<failure|<error/) st="FAIL"; \
      else if (body ~ /<skipped[^>]*type="pytest.xfail"/) st="expected-fail"; else if (body ~ /<skipped/) st="skipped"; \
      print cls "." tn "\t" st }' $$f; done); \
  if [ -z "$$rows" ]; then \
    printf '%-52s %s\n' "$$name (no results)" "FAIL (exit $$rc)"; failed=$$((failed+1)); status=1; continue; \
  fi; \
  dirfail=0; \
  while IFS=$$'\t' read -r test st; do \
    if [ "$$st" = pass ] && grep -qF -e "$$test passed: failed as expected" -e "$$test passed: errored as expected" \
        -e "$$test xfailed: failed as expected" -e "$$test xfailed: errored as expected" $$out.log; then \
      st=expected-fail; \
    fi; \
    case $$st in \
      pass) passed=$$((passed+1));; \
      expected-fail) known=$$((known+1));; \
      skipped) skipped=$$((skipped+1));; \
      *) failed=$$((failed+1)); dirfail=1; status=1;; \
    esac; \
    printf '%-52s %s\n' "$$name/$$test" "$$st"; \
  done <<< "$$rows"; \
  if [ "$$rc" != 0 ]; then \
    printf '%-52s %s\n' "$$name (make)" "FAIL (exit $$rc, log $$out.log)"; status=1; \
    [ $$dirfail = 1 ] || failed=$$((failed+1)); \
  fi; \
done; \
echo "known failures (expect_fail): $$known"; \
echo "test: $$passed passed, $$failed failed, $$skipped skipped"; \
exit $$status
endef

test: $(addprefix run-test-,$(TEST_NAMES))
	@test -n "$(strip $(TEST_DIRS))" || { echo "test: no test directory under dv/unit or dv/top"; exit 1; }
	@$(summarize_tests)

define test_rule
run-test-$(call test_name,$(1)):
	@mkdir -p $(BUILD_DIR)/test/$(call test_name,$(1))
	@touch $(BUILD_DIR)/test/$(call test_name,$(1)).stamp
	@echo "test $(call test_name,$(1)): started"
	@rm -f $(BUILD_DIR)/test/$(call test_name,$(1))/results.xml
	+@rc=0; NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 COCOTB_RESULTS_FILE=$(BUILD_DIR)/test/$(call test_name,$(1))/results.xml \
	  $(MAKE) --no-print-directory -C $(1) BUILD_DIR=$(BUILD_DIR)/test/$(call test_name,$(1)) \
	    > $(BUILD_DIR)/test/$(call test_name,$(1)).log 2>&1 || rc=$$$$?; \
	  echo $$$$rc > $(BUILD_DIR)/test/$(call test_name,$(1)).rc; \
	  echo "test $(call test_name,$(1)): finished, exit $$$$rc"
endef
$(foreach dir,$(TEST_DIRS),$(eval $(call test_rule,$(dir))))

# formal proofs

SBY_JOBS := $(patsubst $(ROOT)/%.sby,%,$(abspath $(SBY_FILES)))

formal: $(addprefix run-sby-,$(subst /,~,$(SBY_JOBS)))
	@test -n "$(strip $(SBY_JOBS))" || { echo "formal: no formal/*/*.sby file"; exit 1; }
	@status=0; for job in $(SBY_JOBS); do \
	  found=0; \
	  for dir in $(BUILD_DIR)/$$job $(BUILD_DIR)/$${job}_*; do \
	    [ -f $$dir/status ] || continue; \
	    found=1; \
	    result=$$(head -1 $$dir/status 2>/dev/null || true); \
	    printf '%-48s %s\n' "$${dir#$(BUILD_DIR)/}" "$${result:-no status}"; \
	    case "$$result" in PASS*) ;; *) status=1;; esac; \
	  done; \
	  [ $$found = 1 ] || { echo "$$job: no task status"; status=1; }; \
	  rc=$$(cat $(BUILD_DIR)/$$job.rc); \
	  [ "$$rc" = 0 ] || { echo "$$job: sby exit $$rc (log $(BUILD_DIR)/$$job.log)"; status=1; }; \
	done; exit $$status

run-sby-%:
	@job=$(subst ~,/,$*); mkdir -p $(BUILD_DIR)/$$(dirname $$job); \
	rc=0; cd $(ROOT)/$$(dirname $$job) && \
	  sby -f --prefix $(BUILD_DIR)/$$job $$(basename $$job).sby > $(BUILD_DIR)/$$job.log 2>&1 || rc=$$?; \
	echo $$rc > $(BUILD_DIR)/$$job.rc; \
	echo "formal $$job: finished, exit $$rc"

# mutants

MUTANT_JOBS ?= $(JOBS)

mutants:
	@$(ROOT)/dv/mutants/run.sh -j $(MUTANT_JOBS)

# coverage

COV_DIR ?= $(ROOT)/build/cov

.PHONY: coverage

coverage: $(addprefix cov-test-,$(TEST_NAMES))
	@test -n "$(strip $(TEST_DIRS))" || { echo "coverage: no test directory under dv/unit or dv/top"; exit 1; }
	@python3 $(ROOT)/dv/cov/report.py --root $(ROOT) --out $(COV_DIR) \
	  $(addprefix $(COV_DIR)/test/,$(TEST_NAMES))

define cov_rule
cov-test-$(call test_name,$(1)):
	@rm -rf $(COV_DIR)/test/$(call test_name,$(1))
	@mkdir -p $(COV_DIR)/test/$(call test_name,$(1))
	@echo "coverage $(call test_name,$(1)): started"
	+@rc=0; NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 $(MAKE) --no-print-directory -C $(1) COVERAGE=1 \
	    BUILD_DIR=$(COV_DIR)/test/$(call test_name,$(1)) > $(COV_DIR)/test/$(call test_name,$(1)).log 2>&1 || rc=$$$$?; \
	  echo $$$$rc > $(COV_DIR)/test/$(call test_name,$(1)).rc; \
	  echo "coverage $(call test_name,$(1)): finished, exit $$$$rc"
endef
$(foreach dir,$(TEST_DIRS),$(eval $(call cov_rule,$(dir))))

# synthesis and layout

FLOW_HOME ?= /opt/orfs/flow
SYN_CONFIG ?= $(ROOT)/syn/config.mk
AJ_SYN_CONFIG ?= $(ROOT)/syn/config_aj.mk
PNR_CONFIG ?= $(ROOT)/syn/config_pnr.mk
ORFS = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(JOBS) CPH_RTL=$(RTL_DIR)

define orfs_run
	@test -d $(FLOW_HOME) || { echo "$(1): FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@$(call need_flist,$(or $(5),default),$(1))
	@mkdir -p $(ROOT)/build/syn
	@echo "$(1): running the flow, log build/syn/$(1).log"
	+@log=$(ROOT)/build/syn/$(1).log; \
	if ! { $(ORFS) DESIGN_CONFIG=$(2) $(4) $(3) && \
	    $(ORFS) DESIGN_CONFIG=$(2) $(4) run RUN_SCRIPT=$(ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=report; } \
	    > $$log 2>&1; then \
	  grep -v STA-1111 $$log | grep -E '^(synth|route|report) ' || true; \
	  grep -v STA-1111 $$log | tail -40; echo "$(1): FAILED"; exit 1; \
	fi; \
	grep -E '^(synth|route) ' $$log
endef

synth:
	$(call orfs_run,synth,$(SYN_CONFIG),synth)

# the anti-jam front end, from its own file list
synth-aj:
	$(call orfs_run,synth-aj,$(AJ_SYN_CONFIG),synth,,aj)

# one unit at a time, because a layout run takes most of the memory
PNR_UNITS ?= cph_code cph_fe cph_acq cph_corr

pnr:
	+@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; exit $$status

pnr-%:
	$(call orfs_run,pnr-$*,$(PNR_CONFIG),finish,CPH_PNR_UNIT=$*)

# the whole block at reduced size, synthesized only, for the gate-level run
synth-reduced:
	$(call orfs_run,synth-reduced,$(PNR_CONFIG),synth,CPH_PNR_UNIT=cph_top)

# gate-level checks of the reduced build, outside CI

gate: $(if $(NETLIST),,synth-reduced)
	+@$(MAKE) --no-print-directory -C $(ROOT)/dv/gate FLOW_HOME=$(FLOW_HOME) BUILD_DIR=$(ROOT)/build/gate \
	  $(if $(NETLIST),NETLIST=$(abspath $(NETLIST)))

clean:
	rm -rf $(BUILD_DIR)
