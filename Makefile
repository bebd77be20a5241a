# tests run by make test, each a folder under dv/tb (TESTS += NAME adds one)
TESTS := sqr rotate llr egress chstore regs enum kbest tree top top_walk top_ingress top_reduced

# the register testbench again at the reduced build's sizes
TESTS += regs_reduced

# the 8-chain build's tests, each on the testbench of its 4-chain counterpart
TESTS += sqr_rx8 rotate_rx8 chstore_rx8 top_rx8 regs_rx8

# the a priori slice and framing alone, beside the 1R1W RAM wrapper
TESTS += ingress_apriori

# reference model self-tests, each a command
MODEL_TESTS := model model_reduced model_rx8
model_command := python3 dv/model/test_model.py
model_reduced_command := env HSD_REDUCED_BUILD=1 python3 dv/model/test_model.py
model_rx8_command := env HSD_RX8_BUILD=1 python3 dv/model/test_model.py

# failing tests that stay in the suite, each listed with its reason in the README's known issues
KNOWN_ISSUES :=

SEED ?= 1
COVERAGE ?= 1
# The longest runs take five to ten minutes of one core, and on two cores CI runs them beside the others. The
# testbenches stop a run that makes no progress on their own.
TEST_TIMEOUT ?= 3600
JOBS ?= $(shell nproc)
VERILATOR_JOBS ?= $(JOBS)
BUILD := build

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.ONESHELL:
.DELETE_ON_ERROR:
.SILENT:

include tools/tools.mk $(filter-out tools/tools.mk,$(sort $(wildcard tools/*.mk)))

RTL_LIST := rtl/hsd.f
MODEL_LIST := dv/models.f
MODEL_DIR := dv/models
WAIVERS := rtl/lint_waivers.vlt
FORMAT_FILES = $(sort $(wildcard rtl/*.sv rtl/*.svh) $(shell find dv -name '*.sv' -o -name '*.svh'))
FORMAT := verible-verilog-format --indentation_spaces 2 --column_limit 120
OPEN_TOOLS := verilator slang verible-verilog-format yosys yosys-abc yosys-smtbmc sby yices-smt2 bitwuzla python3 g++ timeout
VERILATOR_VERSION := 5.052

# builds that lint and elab read, each a file list whose top is hsd_top
BUILD_LISTS := $(RTL_LIST) rtl/hsd_rx8.f rtl/hsd_reduced.f

VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -j $(VERILATOR_JOBS)
VERILATOR_RUN_FLAGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

# the C++ compiles go through a cache in the build folder, so the Verilator runtime that every testbench links is
# compiled once
export OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# numpy's BLAS threads only spin beside the other jobs, so every Python step keeps to one
export OPENBLAS_NUM_THREADS := 1

# The test builds count coverage, so make test coverage builds and runs each testbench once. Line and branch
# points are counted by the top-level tests and, for the few points that only unit tests reach, by llr and the
# 8-chain rotate, chstore and regs tests. The unit tests below count their cover points only, which makes their C++
# a fifth to two fifths smaller.
LINE_COVERAGE_OFF := sqr sqr_rx8 rotate chstore regs regs_reduced enum kbest tree egress
coverage_flags = $(if $(filter 1,$(COVERAGE)),$(if $(filter $(1),$(LINE_COVERAGE_OFF)),,--coverage-line) --coverage-user)
TEST_VERILATOR_FLAGS = $(VERILATOR_FLAGS) $(call coverage_flags,$*) $(call unroll_flags,$*) $(TEST_BUILD_FLAGS)

# unoptimized C++ unless a test's verilator.flags asks for more, because most runs take less time than the
# optimizer
TEST_BUILD_FLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# Verilator unrolls loops of up to 64 passes unless told otherwise. With four, the top-level testbench compiles to
# half the C++ and runs twice as fast, the enumerator, tree and merge testbenches build in half the time, and every
# line of their logs stays the same. Only these tests take it: in the QR testbench a loop kept rolled loses the
# non-blocking writes that load each merge case, so sqr and sqr_rx8 fail with it.
UNROLL_TESTS := top top_rx8 enum tree kbest
unroll_flags = $(if $(filter $(1),$(UNROLL_TESTS)),--unroll-count 4)

# tests whose chains take longest, started first
LONG_TESTS := top top_rx8 enum tree sqr_rx8
TEST_DIRS := $(addprefix $(BUILD)/test/,$(foreach test,$(LONG_TESTS),$(filter $(test),$(TESTS))) $(filter-out $(LONG_TESTS),$(TESTS)))
VECTOR_STATUS := $(TEST_DIRS:%=%/vectors.status)
VERILATOR_STATUS := $(TEST_DIRS:%=%/verilator.status)
FOURSTATE_STATUS := $(TEST_DIRS:%=%/fourstate.status)

# a test whose tb.f only includes another test's list, with the same flags, runs on that test's build
build_of = $(shell set -- $$(cat dv/tb/$(1)/tb.f 2>/dev/null); base=$${2:-}; base=$${base#dv/tb/}; base=$${base%/tb.f}; \
  if [ $$# = 2 ] && [ "$$1" = -f ] && [ "$$2" = dv/tb/$$base/tb.f ] && [[ $$base != */* ]] && [ -f "$$2" ] && \
    [ "$$(cat dv/tb/$(1)/verilator.flags 2>/dev/null)" = "$$(cat dv/tb/$$base/verilator.flags 2>/dev/null)" ]; \
  then echo $$base; else echo $(1); fi)
BUILD_STATUS :=
$(foreach dir,$(TEST_DIRS),$(eval BUILD_STATUS += $(filter-out $(BUILD_STATUS),$(BUILD)/test/$(call build_of,$(notdir $(dir)))/build.status)))

.PHONY: all lint test elab format format-check mutants mutant-runs accuracy check-tools clean FORCE test-runs synth synth-run synth-split synth-rx8 formal formal-runs pnr

all: lint test elab

check-tools:
	missing=0
	for tool in $(OPEN_TOOLS) $(FLOW_TOOLS); do
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; missing=1; }
	done
	verilator --version | grep -q '^Verilator $(VERILATOR_VERSION) ' || { echo "verilator is not $(VERILATOR_VERSION)"; missing=1; }
	exit $$missing

# The macro models only declare the macros, so their own warnings are waived here and in the waiver file. Lint also
# fails on any RTL or testbench file that the formatter would change.
lint:
	mkdir -p $(BUILD)/lint
	if ! grep -qx 'rtl/hsd_top.sv' $(RTL_LIST); then
	  echo "lint: FAILED, $(RTL_LIST) does not list rtl/hsd_top.sv"; exit 1
	fi
	rm -f $(BUILD)/lint/*.status
	for list in $(BUILD_LISTS); do
	  name=$$(basename $$list .f)
	  verilator --lint-only -Wall $(WAIVERS) -f $$list -f $(MODEL_LIST) --top-module hsd_top \
	    >$(BUILD)/lint/$$name.verilator.log 2>&1 && echo clean >$(BUILD)/lint/$$name.verilator.status &
	  slang -Werror --suppress-warnings '$(MODEL_DIR)/*' -f $$list -f $(MODEL_LIST) --top hsd_top \
	    >$(BUILD)/lint/$$name.slang.log 2>&1 && echo clean >$(BUILD)/lint/$$name.slang.status &
	done
	wait
	failed=0
	for list in $(BUILD_LISTS); do
	  name=$$(basename $$list .f)
	  for tool in verilator slang; do
	    if [ -f $(BUILD)/lint/$$name.$$tool.status ]; then
	      echo "lint $$tool $$name: clean"
	    else
	      cat $(BUILD)/lint/$$name.$$tool.log; echo "lint $$tool $$name: FAILED"; failed=1
	    fi
	  done
	done
	if $(FORMAT) --verify --inplace $(FORMAT_FILES) >$(BUILD)/lint/format.log 2>&1; then
	  echo "lint format: clean"
	else
	  cat $(BUILD)/lint/format.log; echo "lint format: FAILED"; failed=1
	fi
	exit $$failed

elab:
	mkdir -p $(BUILD)/elab
	if ! grep -qx 'rtl/hsd_top.sv' $(RTL_LIST); then
	  echo "elab: FAILED, $(RTL_LIST) does not list rtl/hsd_top.sv, so there is no design to read yet"; exit 1
	fi
	failed=0
	for list in $(BUILD_LISTS); do
	  name=$$(basename $$list .f)
	  if $(call elab_command,$$list) >$(BUILD)/elab/$$name.log 2>&1; then
	    echo "elab $$name: clean"
	  else
	    cat $(BUILD)/elab/$$name.log; echo "elab $$name: FAILED"; failed=1
	  fi
	done
	exit $$failed

format:
	$(FORMAT) --inplace $(FORMAT_FILES)

format-check:
	$(FORMAT) --verify --inplace $(FORMAT_FILES)

# Each row is compared with its test's own four-state run, on the same vectors. Every row is a target of its own
# that waits only for the test it names, so under make test a row starts as soon as that run has passed.
MUTANT_ROWS := $(shell grep -v '^#' dv/mutants/table.tsv | cut -f1,6 | tr '\t' ':')
MUTANT_STATUS := $(BUILD)/mutants/run.status

# rows of the tests that start first come first, rows of tests outside TESTS last
row_id = $(firstword $(subst :, ,$(1)))
row_test = $(word 2,$(subst :, ,$(1)))
MUTANT_IDS := $(strip $(foreach dir,$(TEST_DIRS),$(foreach row,$(MUTANT_ROWS),$(if $(filter $(notdir $(dir)),$(call \
  row_test,$(row))),$(call row_id,$(row))))))
MUTANT_IDS += $(filter-out $(MUTANT_IDS),$(foreach row,$(MUTANT_ROWS),$(call row_id,$(row))))
MUTANT_RESULTS := $(MUTANT_IDS:%=$(BUILD)/mutants/%.result)

mutants: $(if $(filter test,$(MAKECMDGOALS)),test-all-runs,mutant-runs)
	cat $(BUILD)/mutants/run.log 2>/dev/null || echo "mutants: FAILED, the rows did not run"
	[ "$$(cat $(MUTANT_STATUS) 2>/dev/null)" = pass ]

mutant-runs:
	rm -f $(MUTANT_STATUS) $(BUILD)/mutants/*.result
	$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) --output-sync=target $(MUTANT_STATUS) \
	  || echo "mutants: some runs stopped early"

$(foreach row,$(MUTANT_ROWS),$(eval $(BUILD)/mutants/$(call row_id,$(row)).result: \
  $(filter $(FOURSTATE_STATUS),$(BUILD)/test/$(call row_test,$(row))/fourstate.status)))

$(MUTANT_RESULTS): $(BUILD)/mutants/%.result: FORCE
	mkdir -p $(@D)
	dv/mutants/run.sh --row $* || echo run-error >$@

$(MUTANT_STATUS): $(MUTANT_RESULTS)
	rm -f $@
	if dv/mutants/run.sh --report $(MUTANT_IDS) >$(@D)/run.log 2>&1; then echo pass >$@; else echo fail >$@; fi

# detection accuracy of the RTL, with the bit-true model beside it, against the floating-point references, on
# the 4-chain build or with ACCURACY_BUILD=rx8 on the 8-chain build
ACCURACY_BUILD ?= full
ACCURACY_RX8 := $(filter rx8,$(ACCURACY_BUILD))
ACCURACY_DIR := $(BUILD)/accuracy$(if $(ACCURACY_RX8),-rx8)
ACCURACY_MODEL := env HSD_REDUCED_BUILD= HSD_RX8_BUILD=$(if $(ACCURACY_RX8),1) python3 -m dv.model.accuracy

# the model searches the SNRs and writes the vectors while the testbench builds, and it names the build's cases
accuracy:
	if [ "$(ACCURACY_BUILD)" != full ] && [ "$(ACCURACY_BUILD)" != rx8 ]; then
	  echo "accuracy: FAILED, ACCURACY_BUILD is full or rx8, not '$(ACCURACY_BUILD)'"; exit 1
	fi
	rm -rf $(ACCURACY_DIR)
	mkdir -p $(ACCURACY_DIR)
	cases=$$($(ACCURACY_MODEL) --cases)
	start=$$(date +%s)
	{ rc=0; $(ACCURACY_MODEL) --write $(ACCURACY_DIR) || rc=$$?; echo $$(($$(date +%s) - start)) >$(ACCURACY_DIR)/writer.seconds; exit $$rc; } &
	writer=$$!
	built=0
	verilator $(VERILATOR_FLAGS) $$(cat dv/tb/accuracy/verilator.flags) $(if $(ACCURACY_RX8),+define+HSD_RX8_BUILD) \
	  --top-module tb -Mdir $(ACCURACY_DIR)/verilator -o Vtb -f dv/tb/accuracy/tb.f \
	  >$(ACCURACY_DIR)/verilator.build.log 2>&1 && built=1
	echo $$(($$(date +%s) - start)) >$(ACCURACY_DIR)/build.seconds
	wait $$writer || echo "accuracy: the model's vector writer failed"
	if [ $$built = 1 ]; then
	  for name in $$cases; do
	    $(call classify_run,$(ACCURACY_DIR)/verilator/Vtb +vecdir=$(ACCURACY_DIR)/$$name $(VERILATOR_RUN_FLAGS),$(ACCURACY_DIR)/$$name/verilator)
	    echo "$$name: simulation $$(cat $(ACCURACY_DIR)/$$name/verilator.status)"
	  done
	else
	  echo "accuracy: the testbench did not build, see $(ACCURACY_DIR)/verilator.build.log"
	fi
	$(ACCURACY_MODEL) --rtl $(ACCURACY_DIR)

# proofs, each a task of a .sby file under dv/formal, run FORMAL_JOBS at a time with one solver each; enum:order
# also proves the order of the enumerator's two emissions and is left out for its run time
FORMAL_PROOFS := kbest:bmc enum:bmc latency:prove chstore:prove
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 1200

# the proofs read the 4-chain build's package, or another build's with FORMAL_DEFINES=HSD_RX8_BUILD
FORMAL_DEFINES ?=
FORMAL_DIR := $(BUILD)/formal$(addprefix -,$(FORMAL_DEFINES))
FORMAL_STATUS := $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(subst :,_,$(proof)).status)

formal:
	rm -f $(FORMAL_DIR)/summary.txt
	$(MAKE) --no-print-directory -j$(FORMAL_JOBS) --output-sync=target formal-runs || echo "formal: some runs stopped early"
	passed=0; failed=0
	for proof in $(FORMAL_PROOFS); do
	  name=$${proof/:/_}
	  status=$$(cat $(FORMAL_DIR)/$$name.status 2>/dev/null || echo "missing")
	  echo "$$name: $$status"
	  if [[ $$status == pass* ]]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi
	done
	echo "$$passed passed, $$failed failed" | tee $(FORMAL_DIR)/summary.txt
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

formal-runs: $(FORMAL_STATUS)

# a bounded pass names its depth, anything but PASS from sby fails
$(FORMAL_STATUS): $(FORMAL_DIR)/%.status: FORCE
	mkdir -p $(@D)
	rm -rf $@ $(@D)/$*
	proof=$*; file=$${proof%_*}; task=$${proof##*_}
	sed 's/read_slang -DFORMAL/& $(addprefix -D,$(FORMAL_DEFINES))/' dv/formal/$$file.sby >$(@D)/$*.sby
	if [ -n "$(FORMAL_DEFINES)" ] && cmp -s dv/formal/$$file.sby $(@D)/$*.sby; then
	  echo "fail (the proof's script does not take the defines)" >$@; exit 0
	fi
	mode=$$(sed -n "s/^$$task: mode //p" dv/formal/$$file.sby)
	depth=$$(sed -n "s/^$$task: depth //p" dv/formal/$$file.sby)
	start=$$(date +%s); rc=0
	(cd dv/formal && TMPDIR=/tmp timeout --kill-after=10 $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(@D)/$* $(CURDIR)/$(@D)/$*.sby $$task) \
	  >$(@D)/$*.log 2>&1 </dev/null || rc=$$?
	seconds=$$(( $$(date +%s) - start ))
	result=$$(cut -d' ' -f1 $(@D)/$*/status 2>/dev/null || true)
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status="fail (timeout after $$seconds s)"
	elif [ "$$result" != PASS ] || [ $$rc -ne 0 ]; then status="fail ($${result:-no status}, $$seconds s)"
	elif [ $$mode = prove ]; then status="pass (unbounded, $$seconds s)"
	else status="pass (bounded, depth $$depth, $$seconds s)"
	fi
	echo "$$status" >$@

# line, branch and cover-point coverage of the Verilator runs, which make test also counts
.PHONY: coverage coverage-runs test-all-runs
coverage: $(if $(filter test,$(MAKECMDGOALS)),test-all-runs,coverage-runs)
	rm -rf $(BUILD)/coverage
	python3 dv/coverage/report.py --build $(BUILD) --exclusions dv/coverage/exclusions.txt --minimum 90 $(TESTS)

coverage-runs:
	$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) --output-sync=target COVERAGE=1 \
	  $(VERILATOR_STATUS) || echo "coverage: some runs stopped early"

# each run below records one status word and never stops the others
test: test-all-runs
	passed=0; failed=0; known=0
	for name in $(TESTS) $(MODEL_TESTS); do
	  if [[ " $(MODEL_TESTS) " == *" $$name "* ]]; then
	    status=$$(cat $(BUILD)/test/$$name/model.status 2>/dev/null || echo missing)
	    report="model $$status"
	  else
	    verilator_status=$$(cat $(BUILD)/test/$$name/verilator.status 2>/dev/null || echo missing)
	    fourstate_status=$$(cat $(BUILD)/test/$$name/fourstate.status 2>/dev/null || echo missing)
	    report="verilator $$verilator_status, four-state $$fourstate_status"
	    status=fail; [ $$verilator_status = pass ] && [ $$fourstate_status = pass ] && status=pass
	  fi
	  if [[ " $(KNOWN_ISSUES) " == *" $$name "* ]]; then
	    echo "$$name: $$report (known issue)"
	    if [ $$status = pass ]; then passed=$$((passed + 1)); else known=$$((known + 1)); fi
	  else
	    echo "$$name: $$report"
	    if [ $$status = pass ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi
	  fi
	done
	echo "known issues failing: $$known"
	[ -n "$(strip $(TESTS))" ] || echo "test: FAILED, the TESTS list is empty"
	mkdir -p $(BUILD)/test
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test/summary.txt
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

test-all-runs:
	rm -f $(BUILD)/test/summary.txt $(MUTANT_STATUS) $(BUILD)/mutants/*.result
	$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) --output-sync=target test-runs \
	  WITH_MUTANTS=$(filter mutants,$(MAKECMDGOALS)) || echo "test: some runs stopped early"

# each test's two chains side by side, so that the longest start first
test-runs: $(foreach dir,$(TEST_DIRS),$(dir)/fourstate.status $(dir)/verilator.status) \
  $(MODEL_TESTS:%=$(BUILD)/test/%/model.status) $(if $(WITH_MUTANTS),$(MUTANT_STATUS))

$(BUILD)/test/%/model.status: FORCE
	mkdir -p $(@D)
	rm -f $@
	$(call classify_run,$($*_command),$(@D)/model)

FORCE:

# VECTORS=keep leaves vectors that passed in place, as the mutant runs do with their test's vectors
VECTORS ?= write

$(VECTOR_STATUS): $(BUILD)/test/%/vectors.status: FORCE
	mkdir -p $(@D)
	if [ $(VECTORS) = keep ] && [ "$$(cat $@ 2>/dev/null)" = pass ]; then exit 0; fi
	rm -f $@
	if [ ! -f dv/tb/$*/tb.f ]; then echo "$*: dv/tb/$*/tb.f is missing" >$(@D)/vectors.log; echo missing-testbench >$@; exit 0; fi
	if [ ! -f dv/tb/$*/gen.py ]; then echo pass >$@; exit 0; fi
	if python3 dv/tb/$*/gen.py --out $(@D) >$(@D)/vectors.log 2>&1; then echo pass >$@; else echo vectors-error >$@; fi

# status words: pass, fail, unparsed, timeout, crash, build-error, or an earlier step's error
define classify_run
rc=0
start=$$(date +%s)
timeout --kill-after=10 $(TEST_TIMEOUT) $(1) >$(2).log 2>&1 </dev/null || rc=$$?
echo $$(($$(date +%s) - start)) >$(2).seconds
closings=$$(grep -cE '^[0-9]+ passed, [0-9]+ failed$$' $(2).log || true)
if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status=timeout
elif [ $$rc -gt 128 ]; then status=crash
elif [ $$rc -ne 0 ]; then status=fail
elif [ $$closings -ne 1 ]; then status=unparsed
else
  read -r checks_passed _ checks_failed _ < <(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(2).log)
  if [ $$checks_failed -eq 0 ] && [ $$checks_passed -gt 0 ]; then status=pass; else status=fail; fi
fi
echo $$status >$(2).status
endef

$(BUILD_STATUS): $(BUILD)/test/%/build.status: FORCE
	mkdir -p $(@D)
	rm -f $@
	if [ ! -f dv/tb/$*/tb.f ]; then echo missing-testbench >$@; exit 0; fi
	# a test without flags of its own takes those of the testbench whose list it includes
	flags=dv/tb/$*/verilator.flags
	[ -f $$flags ] || flags=$$(sed -n 's|^-f \(dv/tb/[a-z0-9_]*/\)tb\.f$$|\1verilator.flags|p' dv/tb/$*/tb.f | tail -n 1)
	if verilator $(TEST_VERILATOR_FLAGS) $$(cat $${flags:-/dev/null} 2>/dev/null) \
	  --top-module tb -Mdir $(@D)/verilator \
	  -o Vtb -f dv/tb/$*/tb.f >$(@D)/verilator.build.log 2>&1; then echo pass >$@; else echo build-error >$@; fi

.SECONDEXPANSION:
# run.cfg of some scenarios in a folder below the test's own: names, 1 to take the others instead, run.cfg, output
define select_scenarios
awk -v names="$(1)" -v others=$(2) '
    BEGIN { count = split(names, list); for (i = 1; i <= count; i++) wanted[list[i]] = 1 }
    NR == 1 { print; next }
    ($$1 in wanted) != others { if ($$2 != "-") $$2 = "../" $$2; print; found[$$1] = 1 }
    END { if (!others) for (name in wanted) if (!(name in found)) { print name " is not in run.cfg" >"/dev/stderr"; bad = 1 }
          exit bad }' $(3) >$(4)
endef

# A group whose Verilator run is split runs its parts side by side on the same build, so that on many cores its
# longest run does not set the wall time. Each part but the last names its scenarios, and the last takes the rest.
VERILATOR_PARTS_top := backpressure,midamble_swap_frozen,commit_midamble,idle_tables,qam64,framing \
  deadline,ppdu_boundary,random_mix,full_scale_columns ap_framing,ap_late_reset \
  ap_late,ap_enable_switch,ap_zero,ap_fullrate
VERILATOR_PARTS_top_rx8 := backpressure_rx8,midamble_swap_frozen_rx8,full_scale_columns random_mix_rx8,reset \
  ap_framing,ap_late_reset ap_late,ap_enable_switch,ap_zero,ap_fullrate

$(VERILATOR_STATUS): $(BUILD)/test/%/verilator.status: $(BUILD)/test/%/vectors.status $(BUILD)/test/$$(call build_of,$$*)/build.status
	rm -rf $@ $(@D)/coverage.dat $(@D)/part*
	for step in $^; do
	  if [ "$$(cat $$step)" != pass ]; then cat $$step >$@; exit 0; fi
	done
	if [ -z "$(VERILATOR_PARTS_$*)" ]; then
	  $(call classify_run,$(dir $(word 2,$^))verilator/Vtb +vecdir=$(@D) $(VERILATOR_RUN_FLAGS) \
	    $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(@D)/coverage.dat),$(@D)/verilator)
	  exit 0
	fi
	listed=
	part=0
	for names in $(VERILATOR_PARTS_$*) others; do
	  part=$$((part + 1))
	  folder=$(@D)/part$$part
	  mkdir -p $$folder
	  if [ $$names = others ]; then chosen=$$listed; others=1; else chosen=$${names//,/ }; others=0; listed="$$listed $$chosen"; fi
	  if ! $(call select_scenarios,$$chosen,$$others,$(@D)/run.cfg,$$folder/run.cfg) 2>$$folder/verilator.log; then
	    echo vectors-error >$$folder/verilator.status
	    continue
	  fi
	  (
	    $(call classify_run,$(dir $(word 2,$^))verilator/Vtb +vecdir=$$folder $(VERILATOR_RUN_FLAGS) \
	      $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$$folder/coverage.dat),$$folder/verilator)
	  ) &
	done
	wait
	cat $(@D)/part*/verilator.log >$(@D)/verilator.log
	sort -n $(@D)/part*/verilator.seconds 2>/dev/null | tail -n 1 >$(@D)/verilator.seconds
	status=pass
	for folder in $(@D)/part*; do
	  [ "$$(cat $$folder/verilator.status 2>/dev/null)" = pass ] || { status=$$(cat $$folder/verilator.status 2>/dev/null || echo missing); break; }
	done
	if [ $$status = pass ] && [ $(COVERAGE) = 1 ] && \
	  ! verilator_coverage --write $(@D)/coverage.dat $(@D)/part*/coverage.dat >>$(@D)/verilator.log 2>&1; then
	  status=coverage-merge-error
	fi
	echo $$status >$@

# Scenarios of a top-level group that the four-state run keeps, the others run in Verilator only. They start
# from unknown state, reset in traffic, read tables and banks before anything is written, and drive the
# numeric corners where a table or array read out of range gives an unknown that Verilator would not show.
FOURSTATE_SCENARIOS_top := qpsk_ppdu commit_in_apply reset registers framing idle_tables far_point identical_columns \
  min_noise ap_late_reset
FOURSTATE_SCENARIOS_top_rx8 := qpsk_ppdu far_point full_scale_columns min_noise reset registers ap_late_reset

$(FOURSTATE_STATUS): $(BUILD)/test/%/fourstate.status: $(BUILD)/test/%/vectors.status
	rm -f $@
	if [ "$$(cat $<)" != pass ]; then cat $< >$@; exit 0; fi
	vecdir=$(@D)
	if [ -n "$(FOURSTATE_SCENARIOS_$*)" ]; then
	  vecdir=$(@D)/fourstate
	  mkdir -p $$vecdir
	  if ! $(call select_scenarios,$(FOURSTATE_SCENARIOS_$*),0,$(@D)/run.cfg,$$vecdir/run.cfg) 2>$(@D)/fourstate.log; then
	    echo vectors-error >$@; exit 0
	  fi
	fi
	$(call classify_run,$(call fourstate_run,dv/tb/$*/tb.f,$(SEED)) +vecdir=$$vecdir,$(@D)/fourstate)
	if [ "$$(cat $@)" = fail ] && ! $(call fourstate_simulated,$(@D)/fourstate.log); then echo build-error >$@; fi

# synthesis of the whole design of every shipped build, or of one unit (SYNTH_TOP=hsd_llr, SYNTH_PARAMS="LEVEL=7"
# for a tree level) of the 4-chain build or of SYNTH_LIST
SYNTH_TOP ?= hsd_top
SYNTH_PARAMS ?=
SYNTH_THREADS ?= 2
SYNTH_SDC := syn/hsd.sdc

# file list of one run, each build but the 4-chain one in a folder of its own
SYNTH_LIST ?= $(RTL_LIST)
SYNTH_BUILDS ?= $(if $(filter command line,$(origin SYNTH_LIST)),$(SYNTH_LIST),$(if $(filter hsd_top,$(SYNTH_TOP)),$(RTL_LIST) $(SYNTH_RX8_LIST),$(SYNTH_LIST)))
SYNTH_BUILD_DIR = $(BUILD)/synth$(if $(filter-out $(RTL_LIST),$(SYNTH_LIST)),/$(basename $(notdir $(SYNTH_LIST))))

# units left as black boxes, each pin timed as one register stage
SYNTH_BOXES ?=
SYNTH_DIR = $(SYNTH_BUILD_DIR)/$(SYNTH_TOP)$(if $(strip $(SYNTH_PARAMS)),-$(subst =,,$(subst $(space),-,$(strip $(SYNTH_PARAMS)))))$(if $(strip $(SYNTH_BOXES)),-without-$(subst $(space),-,$(strip $(SYNTH_BOXES))))
SYNTH_CLOCK := i_clk
SYNTH_RESET := i_rst_n
SYNTH_APB_PORTS := i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot o_prdata o_pready o_pslverr
SYNTH_UNITS := hsd_ingress hsd_chstore hsd_sqr hsd_rotate hsd_tree hsd_enum hsd_kbest hsd_llr hsd_egress hsd_timing hsd_regs
SYNTH_TREE_UNITS := hsd_enum hsd_kbest

# A whole shipped build does not fit the machine's memory as one flat run, so
# the tree's enumerators and merges are built apart, each once, while the rest
# stays in the whole. A run of that size keeps every port of a kept unit, so
# hsd_timing and hsd_egress stay in the top's own logic: the valid bits of the
# tag line, which only assertions of the egress read, would otherwise keep 354
# flip-flops that no logic reads.
SYNTH_WHOLE_UNKEPT := hsd_timing hsd_egress
SYNTH_KEEP ?= $(if $(filter hsd_top,$(SYNTH_TOP)),$(filter-out $(SYNTH_BOXES) $(if $(filter hsd_tree,$(SYNTH_BOXES)),$(SYNTH_TREE_UNITS)) $(if $(strip $(SYNTH_BOXES)),,$(SYNTH_WHOLE_UNKEPT)),$(SYNTH_UNITS)),$(if $(filter hsd_tree,$(SYNTH_TOP)),$(SYNTH_TREE_UNITS)))
SYNTH_APART ?= $(if $(filter hsd_top hsd_tree,$(SYNTH_TOP)),$(SYNTH_TREE_UNITS))
SYNTH_PERIOD = $(shell sed -n 's/^set clock_period \([0-9.]*\).*/\1/p' $(SYNTH_SDC))

# freeze copies to report: the replicated registers, or the freeze input of a unit that has one
SYNTH_UNFROZEN := hsd_sqr hsd_regs
SYNTH_FREEZE ?= $(if $(filter hsd_top hsd_timing,$(SYNTH_TOP)),*freeze_far_r*,$(if $(filter $(SYNTH_UNFROZEN),$(SYNTH_TOP)),,i_freeze))

# synth-split runs a build as jobs, one after the other: each unit of
# SYNTH_SPLIT_BOXES alone, then the rest of the top with those units as boxes.
# synth-rx8 does the same for the 8-chain build, with a tree job of its own.
SYNTH_SPLIT_BOXES ?= hsd_sqr hsd_tree
SYNTH_SPLIT_APART := hsd_tree
SYNTH_SPLIT_LIST ?= $(RTL_LIST)
SYNTH_SPLIT_JOBS ?= $(SYNTH_SPLIT_BOXES) rest
SYNTH_SPLIT_DIR = $(BUILD)/synth$(if $(filter-out $(RTL_LIST),$(SYNTH_SPLIT_LIST)),/$(basename $(notdir $(SYNTH_SPLIT_LIST))))
SYNTH_SPLIT_REST_DIR = $(SYNTH_SPLIT_DIR)/hsd_top-without-$(subst $(space),-,$(strip $(SYNTH_SPLIT_BOXES)))
SYNTH_BOX_RUN_DIR = $(SYNTH_SPLIT_DIR)/$(1)
SYNTH_RX8_LIST := rtl/hsd_rx8.f

space := $(subst ,, )

# every build of SYNTH_BUILDS runs, and synth fails if any did
synth:
	status=0
	for list in $(SYNTH_BUILDS); do
	  $(MAKE) --no-print-directory synth-run SYNTH_LIST=$$list || status=1
	done
	exit $$status

synth-run:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	echo "synth: $(SYNTH_TOP) $(SYNTH_PARAMS) $(if $(strip $(SYNTH_BOXES)),without $(SYNTH_BOXES) )from $(SYNTH_LIST) into $(SYNTH_DIR)"
	start=$$(date +%s)
	if ! $(SYNTH_BOX_COMMAND) >$(SYNTH_DIR)/boxes.txt 2>&1; then
	  cat $(SYNTH_DIR)/boxes.txt; echo "synth: FAILED, no model of the boxes"; exit 1
	fi
	if ! $(SYNTH_COMMAND) >$(SYNTH_DIR)/log.txt 2>&1; then
	  tail -20 $(SYNTH_DIR)/log.txt; echo "synth: FAILED, synthesis stopped (log in $(SYNTH_DIR)/log.txt)"; exit 1
	fi
	echo "wall $$(($$(date +%s) - start)) s" >$(SYNTH_DIR)/wall.txt
	$(SYNTH_REPORT_COMMAND)

# every job runs, and the joint report fails if any did
synth-split:
	status=0
	for job in $(SYNTH_SPLIT_JOBS); do
	  case " $(SYNTH_SPLIT_BOXES) rest " in
	    *" $$job "*) ;;
	    *) echo "synth-split: FAILED, unknown job $$job"; exit 1 ;;
	  esac
	  if [ $$job = rest ]; then
	    $(MAKE) --no-print-directory synth-run SYNTH_LIST=$(SYNTH_SPLIT_LIST) SYNTH_BOXES="$(SYNTH_SPLIT_BOXES)" || status=1
	  else
	    apart=$$(case " $(SYNTH_SPLIT_APART) " in *" $$job "*) echo 1 ;; esac)
	    $(MAKE) --no-print-directory synth-run SYNTH_LIST=$(SYNTH_SPLIT_LIST) SYNTH_TOP=$$job SYNTH_KEEP_APART=$$apart || status=1
	  fi
	done
	$(SYNTH_JOINT_REPORT_COMMAND) || status=1
	exit $$status

synth-rx8:
	$(MAKE) --no-print-directory synth-split SYNTH_SPLIT_LIST=$(SYNTH_RX8_LIST)

# layout of the reduced build with syn/config.mk, from an empty folder, then the
# equivalence of the routed netlist and the gate-level runs of the synthesized one
PNR_BUILD := $(BUILD)/pnr
PNR_STAGE_PATH := asap7/hsd_reduced/base
PNR_RESULTS := $(PNR_BUILD)/results/$(PNR_STAGE_PATH)
PNR_REPORTS := $(PNR_BUILD)/reports/$(PNR_STAGE_PATH)
PNR_LOGS := $(PNR_BUILD)/logs/$(PNR_STAGE_PATH)
PNR_OBJECTS := $(PNR_BUILD)/objects/$(PNR_STAGE_PATH)
REDUCED_LIST := rtl/hsd_reduced.f
GATES := $(PNR_BUILD)/gates
GATE_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# top-level scenarios of the synthesized netlist, each from x in a run of its own
GATE_TOP_SCENARIOS := reduced_ppdu ap_missing_tail_reduced

.PHONY: pnr pnr-layout pnr-equivalence pnr-gates

pnr:
	status=0
	$(MAKE) --no-print-directory pnr-layout || status=1
	$(MAKE) --no-print-directory pnr-equivalence || status=1
	$(MAKE) --no-print-directory pnr-gates || status=1
	exit $$status

pnr-layout:
	[ -n "$${FLOW_HOME:-}" ] || { echo "pnr: FAILED, FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_BUILD)
	mkdir -p $(PNR_RESULTS) $(PNR_REPORTS) $(PNR_LOGS)
	start=$$(date +%s)
	if ! $(pnr_synthesis) >$(PNR_BUILD)/synthesis.log 2>&1; then
	  tail -20 $(PNR_BUILD)/synthesis.log; echo "pnr: FAILED in synthesis"; exit 1
	fi
	grep -E '^(cells|registers|area|worst slack) ' $(PNR_BUILD)/synthesis.log | sed 's/^/synthesis /'
	cp syn/hsd.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	if ! $(PNR_FLOW) -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc finish \
	  >$(PNR_BUILD)/flow.log 2>&1; then
	  tail -20 $(PNR_BUILD)/flow.log; echo "pnr: FAILED in the layout flow"; exit 1
	fi
	python3 syn/pnr_report.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) --wall $$(($$(date +%s) - start)) \
	  | tee $(PNR_BUILD)/summary.txt

pnr-equivalence:
	for netlist in 1_2_yosys.v 6_final.v; do
	  [ -f $(PNR_RESULTS)/$$netlist ] || { echo "equivalence: FAILED, no $$netlist"; exit 1; }
	done
	start=$$(date +%s)
	if $(pnr_equivalence); then
	  echo "equivalence: passed in $$(($$(date +%s) - start)) s"
	else
	  echo "equivalence: FAILED after $$(($$(date +%s) - start)) s"; exit 1
	fi

# the synthesized netlist with the kit's cell models, from x, in the four-state simulator
pnr-gates:
	if [ ! -f $(PNR_RESULTS)/1_2_yosys.v ]; then echo "gates: FAILED, no synthesized netlist"; exit 1; fi
	rm -rf $(GATES)
	mkdir -p $(GATES)
	printf '%s\n' +define+HSD_REDUCED_BUILD rtl/hsd_pkg.sv $(PNR_RESULTS)/1_2_yosys.v $(GATE_MODELS) \
	  $$(cat $(MODEL_LIST)) >$(GATES)/netlist.f
	{ cat $(GATES)/netlist.f; echo dv/tb/gate_reset/tb.sv; } >$(GATES)/reset.f
	# the latency check binds to nets inside hsd_top that a flat netlist no longer has by name
	{ cat $(GATES)/netlist.f; grep -v -e '^-f ' -e '^dv/formal/' dv/tb/top/tb.f; } >$(GATES)/top.f
	failed=0
	$(call classify_run,$(call gate_run,$(GATES)/reset.f,$(SEED)),$(GATES)/reset)
	echo "gates reset from x: $$(cat $(GATES)/reset.status)"
	[ "$$(cat $(GATES)/reset.status)" = pass ] || failed=1
	[ -n "$(strip $(GATE_TOP_SCENARIOS))" ] || { echo "gates: FAILED, no top-level scenario named"; failed=1; }
	for scenario in $(GATE_TOP_SCENARIOS); do
	  run=$(GATES)/$$scenario
	  if HSD_REDUCED_BUILD=1 python3 dv/tb/top/gen.py --scenario $$scenario --out $$run >$$run.vectors.log 2>&1; then
	    $(call classify_run,$(call gate_run,$(GATES)/top.f,$(SEED)) +vecdir=$$run,$$run)
	  else
	    echo vectors-error >$$run.status
	  fi
	  echo "gates top-level $$scenario: $$(cat $$run.status)"
	  [ "$$(cat $$run.status)" = pass ] || failed=1
	done
	exit $$failed

clean:
	rm -rf $(BUILD)
