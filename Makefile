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

.PHONY: all lint elab test formal mutants synth synth-aj synth-reduced pnr sta-top gate gate-rtl clean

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

# the longest folders go first, so that make starts them before the short ones
LONG_TESTS ?= loop aj-system top track aj-targets acq
TEST_ORDER = $(foreach name,$(LONG_TESTS),$(filter $(name),$(TEST_NAMES))) $(filter-out $(LONG_TESTS),$(TEST_NAMES))

test: $(addprefix run-test-,$(TEST_ORDER))
	@test -n "$(strip $(TEST_DIRS))" || { echo "test: no test directory under dv/unit or dv/top"; exit 1; }
	@$(summarize_tests)

# every folder runs once with coverage collection on, and make coverage reports from those runs
COVERAGE ?= 1

# the longest folders run in shards on one build, which the folder keeps in $(BUILD_DIR)/sim_build.
# A shard runs a comma-separated list of tests, and the last shard (rest) runs every test that no
# list names. Every test of a sharded folder must stand alone, which rules out dv/aj/system, whose
# shift tests read the run of its first test.
SHARDS_loop ?= test_jitter_ca test_jitter_l5 test_coherent_ca_20ms test_coherent_ca_5ms,test_coherent_l5_10ms \
  test_coherent_l5_20ms test_cn0_estimator \
  test_late_posts_keep_bit_edges,test_long_gap_alias,test_skip_before_first_long,test_skipped_nh_phase_dump,test_first_long_one_epoch,test_partial_first_long_block,test_length_post_lost \
  test_random_skips_keep_alignment
SHARDS_acq ?= test_full_search test_detection_rate
SHARDS_track ?= test_long_coherent_ca test_handover_ca,test_handover_l5_l2c

comma := ,
space := $(subst ,, )
shard_id = $(firstword $(subst $(comma), ,$(1)))
shard_ids = $(foreach spec,$(SHARDS_$(1)),$(call shard_id,$(spec))) rest
shard_names = $(subst $(comma),|,$(subst $(space),$(comma),$(strip $(1))))

# cocotb's makefile puts the filter on a shell line unquoted, so the filter carries its own quotes
shard_filter = '$(if $(filter rest,$(2)),^(?!.*\.($(call shard_names,$(SHARDS_$(1))))\b),\.($(call shard_names,$(2)))\b)'

define test_rule
run-test-$(2):
	@mkdir -p $(BUILD_DIR)/test/$(2)
	@touch $(BUILD_DIR)/test/$(2).stamp
	@echo "test $(2): started"
	@rm -f $(BUILD_DIR)/test/$(2)/results.xml
	@find $(BUILD_DIR)/test/$(2) -name coverage.dat -delete
	+@rc=0; NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 COCOTB_RESULTS_FILE=$(BUILD_DIR)/test/$(2)/results.xml \
	  $(MAKE) --no-print-directory -C $(1) COVERAGE=$(COVERAGE) BUILD_DIR=$(BUILD_DIR)/test/$(2) \
	    > $(BUILD_DIR)/test/$(2).log 2>&1 || rc=$$$$?; \
	  echo $$$$rc > $(BUILD_DIR)/test/$(2).rc; \
	  echo "test $(2): finished, exit $$$$rc"
endef

define sharded_rule
build-test-$(2):
	@mkdir -p $(BUILD_DIR)/test/$(2)
	@touch $(BUILD_DIR)/test/$(2).stamp
	@echo "test $(2): started"
	@find $(BUILD_DIR)/test/$(2) \( -name 'results*.xml' -o -name coverage.dat \) -delete
	+@rc=0; $(MAKE) --no-print-directory -C $(1) COVERAGE=$(COVERAGE) BUILD_DIR=$(BUILD_DIR)/test/$(2) \
	    $(BUILD_DIR)/test/$(2)/sim_build/Vtop > $(BUILD_DIR)/test/$(2)/build.log 2>&1 || rc=$$$$?; \
	  echo $$$$rc > $(BUILD_DIR)/test/$(2)/build.rc

run-test-$(2): $(foreach id,$(call shard_ids,$(2)),run-test-$(2)~$(id))
	@cd $(BUILD_DIR)/test/$(2) && cat build.log $(addsuffix .log,$(call shard_ids,$(2))) > ../$(2).log
	@rc=$$$$(cd $(BUILD_DIR)/test/$(2) && cat $(addsuffix .rc,build $(call shard_ids,$(2))) | awk '$$$$1 != 0 {print; exit}'); \
	  echo $$$${rc:-0} > $(BUILD_DIR)/test/$(2).rc; \
	  echo "test $(2): finished, exit $$$${rc:-0}"
endef

# a shard runs on the folder's build, or records the build's failure
define shard_rule
run-test-$(2)~$(3): build-test-$(2)
	@mkdir -p $(BUILD_DIR)/test/$(2)/$(3)
	+@rc=$$$$(cat $(BUILD_DIR)/test/$(2)/build.rc); \
	  if [ $$$$rc = 0 ]; then \
	    NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 $(MAKE) --no-print-directory -C $(1) COVERAGE=$(COVERAGE) \
	      BUILD_DIR=$(BUILD_DIR)/test/$(2)/$(3) SIM_BUILD=$(BUILD_DIR)/test/$(2)/sim_build \
	      "COCOTB_TEST_FILTER=$(call shard_filter,$(2),$(4))" \
	      $(if $(filter 1,$(COVERAGE)),SIM_ARGS=+verilator+coverage+file+$(BUILD_DIR)/test/$(2)/$(3)/coverage.dat) \
	      > $(BUILD_DIR)/test/$(2)/$(3).log 2>&1 || rc=$$$$?; \
	    for test in $(subst $(comma), ,$(filter-out rest,$(4))); do \
	      grep -qs " name=\"$$$$test\"" $(BUILD_DIR)/test/$(2)/$(3)/results*.xml || \
	        { echo "shard $(3): no result for $$$$test" >> $(BUILD_DIR)/test/$(2)/$(3).log; rc=1; }; \
	    done; \
	  else \
	    echo "shard $(3) not run, the build failed" > $(BUILD_DIR)/test/$(2)/$(3).log; \
	  fi; \
	  echo $$$$rc > $(BUILD_DIR)/test/$(2)/$(3).rc
endef

$(foreach dir,$(TEST_DIRS),$(eval $(call $(if $(SHARDS_$(call test_name,$(dir))),sharded_rule,test_rule),$(dir),$(call test_name,$(dir)))))
$(foreach dir,$(TEST_DIRS),$(foreach spec,$(SHARDS_$(call test_name,$(dir))) rest,$(if $(SHARDS_$(call test_name,$(dir))), \
  $(eval $(call shard_rule,$(dir),$(call test_name,$(dir)),$(call shard_id,$(spec)),$(spec))))))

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

# make hands a free job slot to the next target in its list before it returns to the shards of a
# finished build, so in a whole run the short folders and the proofs wait for the sharded builds
ifneq ($(filter all test coverage,$(or $(MAKECMDGOALS),all)),)
$(foreach target,$(addprefix run-test-,$(filter-out $(LONG_TESTS),$(TEST_NAMES))) \
  $(addprefix run-sby-,$(subst /,~,$(SBY_JOBS))),$(eval $(target): | \
  $(foreach name,$(TEST_NAMES),$(if $(SHARDS_$(name)),build-test-$(name)))))
endif

# mutants

MUTANT_JOBS ?= $(JOBS)

mutants:
	@$(ROOT)/dv/mutants/run.sh -j $(MUTANT_JOBS)

# coverage

COV_DIR ?= $(ROOT)/build/cov

.PHONY: coverage

coverage: $(addprefix run-test-,$(TEST_ORDER))
	@test -n "$(strip $(TEST_DIRS))" || { echo "coverage: no test directory under dv/unit or dv/top"; exit 1; }
	@mkdir -p $(COV_DIR)
	@python3 $(ROOT)/dv/cov/report.py --root $(ROOT) --out $(COV_DIR) \
	  $(addprefix $(BUILD_DIR)/test/,$(TEST_NAMES))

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

# both blocks, the engine at full size
synth:
	$(call orfs_run,synth,$(SYN_CONFIG),synth)
	+@$(MAKE) --no-print-directory synth-aj

# the anti-jam front end, from its own file list
synth-aj:
	$(call orfs_run,synth-aj,$(AJ_SYN_CONFIG),synth,,aj)

# one unit at a time, because a layout run takes most of the memory
PNR_UNITS ?= cph_code cph_fe cph_acq cph_corr cph_loop cph_meas cph_host \
  cph_aj_in cph_aj_blank cph_aj_notch cph_aj_quant cph_aj_regs

pnr:
	+@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory sta-top || status=1; exit $$status

pnr-%:
	$(call orfs_run,pnr-$*,$(PNR_CONFIG),finish,CPH_PNR_UNIT=$*,$(if $(filter cph_aj_%,$*),aj))

# The unit layouts of each block joined under its top's own logic (synthesized with the units as
# black boxes) and timed at each corner. STA_TOP_STAGE=synth joins the synthesized units instead,
# with ideal clocks.
STA_TOP_STAGE ?= route
STA_TOP_CORNERS ?= WC BC
STA_TOPS ?= cph_top cph_aj_top

sta-top:
	@test -d $(FLOW_HOME) || { echo "sta-top: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@mkdir -p $(ROOT)/build/syn
	+@status=0; for top in $(STA_TOPS); do \
	  log=$(ROOT)/build/syn/sta-$$top.log; \
	  echo "sta-top: joining the $(STA_TOP_STAGE) results of the units of $$top, log build/syn/sta-$$top.log"; \
	  if $(ORFS) DESIGN_CONFIG=$(PNR_CONFIG) CPH_PNR_GLUE=$$top do-yosys-canonicalize do-yosys > $$log 2>&1; then \
	    for corner in $(STA_TOP_CORNERS); do \
	      CPH_STA_CORNER=$$corner CPH_STA_STAGE=$(STA_TOP_STAGE) $(ORFS) DESIGN_CONFIG=$(PNR_CONFIG) \
	        CPH_PNR_GLUE=$$top OPENROAD_EXE=$$(command -v sta) run RUN_SCRIPT=$(ROOT)/syn/sta_top.tcl \
	        RUN_LOG_NAME_STEM=sta_top_$$corner >> $$log 2>&1 || status=1; \
	    done; \
	  else \
	    tail -40 $$log; status=1; \
	  fi; \
	  grep -E '^sta-top[: ]' $$log || true; \
	done; \
	if [ $$status != 0 ]; then echo "sta-top: FAILED"; exit 1; fi

# the whole block at reduced size, synthesized only, for the gate-level run
synth-reduced:
	$(call orfs_run,synth-reduced,$(PNR_CONFIG),synth,CPH_PNR_UNIT=cph_top)

# gate-level checks of the reduced build, outside CI

gate: $(if $(NETLIST),,synth-reduced)
	+@$(MAKE) --no-print-directory -C $(ROOT)/dv/gate FLOW_HOME=$(FLOW_HOME) BUILD_DIR=$(ROOT)/build/gate \
	  $(if $(NETLIST),NETLIST=$(abspath $(NETLIST)))

# the model check on the RTL of the reduced build in Icarus, with unwritten macro words unknown
gate-rtl:
	+@$(MAKE) --no-print-directory -C $(ROOT)/dv/gate BUILD_DIR=$(ROOT)/build/gate RTL_DIR=$(RTL_DIR) rtl

clean:
	rm -rf $(BUILD_DIR)
