# TOOLS
PYTHON ?= $(if $(wildcard .venv/bin/python),$(abspath .venv/bin/python),/tmp/bbk-venv/bin/python)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
CC ?= cc
FLOW_HOME ?= /opt/orfs/flow
STA ?= sta
PYTHON_SYS ?= python3

SEED ?= 1
JOBS ?= $(shell nproc)
TIMEOUT ?= 900
BUILD_TIMEOUT ?= 3600
MODEL_TIMEOUT ?= 300
FORMAL_TIMEOUT ?= 3600

# Units whose mutant rows run in CI. A unit joins once its own tests pass.
MUTANT_UNITS ?= lanes ingress tracker accumulator control egress

SHELL := /bin/bash
.SUFFIXES:
.DELETE_ON_ERROR:

# DESIGN INVENTORY
UNITS := $(foreach dir,$(wildcard rtl/*/),$(if $(wildcard $(dir)$(notdir $(dir:/=)).f),$(notdir $(dir:/=))))
TB_UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
TOP_TESTS := $(shell [ -f dv/top/tests.list ] && awk '!/^[ \t]*(\#|$$)/ {print $$1}' dv/top/tests.list)
SYN_TESTS := $(shell [ -f dv/top/syn.list ] && awk '!/^[ \t]*(\#|$$)/ {print $$1}' dv/top/syn.list)
SMALL_TESTS := $(shell [ -f dv/top/small.list ] && awk '!/^[ \t]*(\#|$$)/ {print $$1}' dv/top/small.list)
HAVE_TOP := $(and $(wildcard rtl/bbk_top.v),$(wildcard rtl/bbk_sim.f))

# Prints the source files of a file list, following nested -f lines.
FLIST_FILES = awk 'function scan(name, text, part) { \
  while ((getline text < name) > 0) { sub(/\/\/.*/, "", text); split(text, part, " "); \
    if (part[1] == "-f" || part[1] == "-F") scan(part[2]); \
    else if (part[1] != "" && part[1] !~ /^[+-]/) print part[1] } \
  close(name) } { scan($$0) }'

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall +incdir+rtl rtl/lint.vlt
SLANG_WAIVERS := $(shell sed -n 's|^// slang: *||p' rtl/lint.vlt)
SLANG_LINT := $(SLANG) -q --std 1364-2005 -Wextra -Werror $(SLANG_WAIVERS) +incdir+rtl

.PHONY: all ci lint test top-build top-syn-build top-small-build coverage elab mutants formal model synth synth-timing synth-unit synth-lane-alu pnr pnr-unit pnr-netlist pnr-split clean
all: ci

# CI
# The targets run side by side, each into a log of its own under build/ci, and every
# log is printed whole once all have ended. Formal and mutants run at a lower
# priority, because the top-level builds and tests set the length of a run. Mutants
# wait for the top-level builds to end, so that their memory peaks do not meet.
CI_TARGETS := lint test elab formal mutants coverage

ci:
	@rm -rf build/ci; mkdir -p build/ci; ci_start=$$(date +%s); \
	step() { \
	  local target=$$1 begin=$$(date +%s) status; shift; \
	  "$$@" > build/ci/$$target.log 2>&1 < /dev/null; status=$$?; \
	  echo "$$status $$(( $$(date +%s) - begin ))" > build/ci/$$target.status; \
	  echo "ci: make $$target ended with exit status $$status at $$(( ($$(date +%s) - ci_start) / 60 )) min"; \
	}; \
	step lint $(MAKE) --no-print-directory lint & \
	step elab $(MAKE) --no-print-directory elab & \
	step formal nice -n 10 $(MAKE) --no-print-directory formal & \
	{ step test $(MAKE) --no-print-directory test; $(if $(filter coverage,$(CI_TARGETS)),step coverage $(MAKE) --no-print-directory coverage;) } & \
	{ $(PYTHON) dv/top/run.py build > /dev/null 2>&1; $(SYN_ENV) $(PYTHON) dv/top/run.py build > /dev/null 2>&1; \
	  $(SMALL_ENV) $(PYTHON) dv/top/run.py build > /dev/null 2>&1; \
	  step mutants nice -n 10 $(MAKE) --no-print-directory mutants; } & \
	wait; \
	failed=; \
	for target in $(CI_TARGETS); do \
	  echo; echo "=== make $$target"; cat build/ci/$$target.log; \
	  read status seconds < build/ci/$$target.status || { status=1; seconds=0; }; \
	  if [ "$$status" -eq 0 ]; then echo "=== make $$target: passed in $$(( seconds / 60 )) min $$(( seconds % 60 )) s"; \
	  else echo "=== make $$target: FAILED (exit status $$status)"; failed="$$failed $$target"; fi; \
	done; \
	echo; echo "ci: $$(( ($$(date +%s) - ci_start) / 60 )) min in all"; \
	if [ -n "$$failed" ]; then echo "ci: FAILED:$$failed"; exit 1; fi; \
	echo "ci: $(CI_TARGETS) passed"

# LINT
ifneq ($(HAVE_TOP),)
LINT_RUNS := lint-sim $(if $(wildcard rtl/bbk_syn.f),lint-syn)
else
LINT_RUNS := $(addprefix lint-unit-,$(UNITS))
endif

lint:
	@if [ -z "$(strip $(LINT_RUNS))" ]; then echo "lint: FAILED, no rtl/bbk_sim.f with bbk_top and no unit file list"; exit 1; fi
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_RUNS) && echo "lint: passed ($(LINT_RUNS))"

# The synthesis build maps large RAMs to macros, which lint reads through their models.
LINT_EXTRA_syn := $(wildcard rtl/ram/models/*.v)

lint-sim lint-syn: lint-%:
	@mkdir -p build/lint
	@$(VERILATOR_LINT) -f rtl/bbk_$*.f $(LINT_EXTRA_$*) --top-module bbk_top > build/lint/$*.verilator.log 2>&1 \
	  || { cat build/lint/$*.verilator.log; echo "lint-$*: FAILED in Verilator"; exit 1; }
	@$(SLANG_LINT) -f rtl/bbk_$*.f $(LINT_EXTRA_$*) --top bbk_top > build/lint/$*.slang.log 2>&1 \
	  || { cat build/lint/$*.slang.log; echo "lint-$*: FAILED in slang"; exit 1; }
	@echo "lint-$*: clean"

# Before bbk_top exists every module of a unit is linted as a top of its own.
lint-unit-%:
	@mkdir -p build/lint
	@modules=$$(echo rtl/$*/$*.f | $(FLIST_FILES) | grep '^rtl/$*/.*\.v$$' | xargs -n1 basename | sed 's/\.v$$//'); \
	[ -n "$$modules" ] || { echo "lint-unit-$*: FAILED, no modules in rtl/$*/$*.f"; exit 1; }; \
	failed=; \
	for module in $$modules; do \
	  $(VERILATOR_LINT) -f rtl/$*/$*.f --top-module $$module > build/lint/$*.$$module.log 2>&1 \
	    || { grep '^%' build/lint/$*.$$module.log; failed="$$failed $$module"; }; \
	done; \
	[ -z "$$failed" ] || { echo "lint-unit-$*: FAILED in Verilator, tops$$failed"; exit 1; }
	@$(SLANG_LINT) -f rtl/$*/$*.f > build/lint/$*.slang.log 2>&1 \
	  || { cat build/lint/$*.slang.log; echo "lint-unit-$*: FAILED in slang"; exit 1; }
	@echo "lint-unit-$*: clean"

# TESTS
# Every run leaves build/<kind>/<name>.result holding PASS or FAIL with the reason
# (check, build or timeout). The mutant runner reads the same file. Under test the
# runs exit 0 and the summary below decides.
# Tests that fail on the design as it stands, each with its reason. They still run.
KNOWN_FAILING := dv/known_failing.txt

# The unit and top-level simulators count lines and branches of the RTL and the
# testbench's cover points, and make coverage merges what the tests leave.
# BBK_COVERAGE=0 builds them without counts.
BBK_COVERAGE ?= 1
export BBK_COVERAGE
UNIT_COVERAGE_FLAGS := $(if $(filter-out 0,$(BBK_COVERAGE)),--coverage-line dv/coverage/coverage.vlt)

# Testbenches are compiled at -O1 with long functions split, as the top-level one is
# in dv/top/run.py, because g++ at -Os spends minutes on a few very long functions.
UNIT_COMPILE_FLAGS := --output-split 5000 --output-split-cfuncs 1000 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
TEST_RUNS := $(addprefix unit-,$(TB_UNITS)) $(addprefix top-,$(TOP_TESTS)) $(addprefix top-syn-,$(SYN_TESTS)) \
  $(addprefix top-small-,$(SMALL_TESTS))
RESULT_FILES := $(patsubst unit-%,build/unit/%.result,$(patsubst top-%,build/top/%.result,$(TEST_RUNS)))
TOP_BUILD_OUTPUTS := $(if $(TOP_TESTS),build/top/build.out) $(if $(SYN_TESTS),build/top/syn-build.out) \
  $(if $(SMALL_TESTS),build/top/small-build.out)

test:
	@[ -f dv/top/tests.list ] || echo "test: dv/top/tests.list does not exist yet, so only unit tests run"
	@if [ -z "$(strip $(TEST_RUNS))" ]; then echo "0 passed, 0 failed"; echo "test: FAILED, no unit or top-level test found"; exit 1; fi
	@rm -f $(RESULT_FILES) $(TOP_BUILD_OUTPUTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(if $(SYN_TESTS),top-syn-build) $(if $(SMALL_TESTS),top-small-build) \
	  $(TEST_RUNS) SUMMARY_ONLY=1
	@passed=0; failed=0; known=0; \
	for output in $(TOP_BUILD_OUTPUTS); do \
	  grep -q '^built ' $$output 2>/dev/null || { failed=$$((failed + 1)); echo "$$output: simulator build FAILED"; }; \
	done; \
	for run in $(TEST_RUNS); do \
	  result=build/$${run%%-*}/$${run#*-}.result; \
	  reason=$$(awk -v run=$$run '$$1 == run { $$1 = ""; sub(/^ /, ""); print }' $(KNOWN_FAILING) 2>/dev/null); \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then passed=$$((passed + 1)); \
	    [ -z "$$reason" ] || echo "$$run: passes now, take it off $(KNOWN_FAILING)"; \
	  elif [ -n "$$reason" ]; then known=$$((known + 1)); echo "$$run: known issue, fails: $$reason"; \
	  else failed=$$((failed + 1)); [ -f $$result ] || echo "$$run: FAIL (did not run)"; fi; \
	done; \
	echo "$$known known failing tests listed in $(KNOWN_FAILING) are left out of the count below"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

unit-%:
	@out=build/unit/$*; rm -f $$out.result; mkdir -p $$out; \
	if [ -f dv/unit/$*/gen.py ] && ! $(PYTHON) dv/unit/$*/gen.py $$out $(SEED) > $$out.gen.log 2>&1; then \
	  result="FAIL build (gen.py, see $$out.gen.log)"; \
	elif ! $(VERILATOR) --binary --assert --timing -Wall +incdir+rtl rtl/lint.vlt -f dv/unit/$*/tb.f \
	    --top-module tb_$* -Mdir $$out $(UNIT_COMPILE_FLAGS) $(UNIT_COVERAGE_FLAGS) > $$out.build.log 2>&1; then \
	  result="FAIL build (see $$out.build.log)"; \
	else \
	  rm -f $$out/coverage.dat; \
	  timeout $(TIMEOUT) $$out/Vtb_$* +verilator+seed+$(SEED) +verilator+rand+reset+2 +outdir=$$out \
	    $(if $(UNIT_COVERAGE_FLAGS),+verilator+coverage+file+$$out/coverage.dat) > $$out.log 2>&1 < /dev/null; status=$$?; \
	  counts=$$(grep -oE '[0-9]+ passed, [0-9]+ failed' $$out.log | tail -n1); \
	  if [ $$status -eq 124 ]; then result="FAIL timeout ($(TIMEOUT) s, see $$out.log)"; \
	  elif [ $$status -ne 0 ]; then result="FAIL check (exit $$status, see $$out.log)"; \
	  elif [ -z "$$counts" ]; then result="FAIL check (no summary line, see $$out.log)"; \
	  elif [[ "$$counts" =~ ^0\ passed || ! "$$counts" =~ \ 0\ failed$$ ]]; then result="FAIL check ($$counts, see $$out.log)"; \
	  else result="PASS ($$counts)"; fi; \
	fi; \
	echo "$$result" > $$out.result; echo "unit-$*: $$result"; [[ "$$result" == PASS* || -n "$(SUMMARY_ONLY)" ]]

# The top-level simulators are built once before the top-level tests and beside
# the unit tests, because a build takes longer than one test's time limit. One
# build reads rtl/bbk_sim.f with the behavioural RAM model. The second reads
# rtl/bbk_syn.f, whose RAM wrapper maps large arrays onto the register-file
# macros, simulated from rtl/ram/models, and runs the tests of dv/top/syn.list.
# The third reads rtl/bbk_sim.f at the sizes of the layout build and runs the
# tests of dv/top/small.list. A failed build is reported here, again by every
# test that runs on it, and by make test.
SYN_ENV := BBK_DUT_F=rtl/bbk_syn.f BBK_TOP_BUILD=$(CURDIR)/build/top/_build_syn
SMALL_ENV = BBK_TOP_SIZES="$(GATE_SIZES)" BBK_TOP_BUILD=$(CURDIR)/build/top/_build_small

top-build:
	@mkdir -p build/top; rm -f $${BBK_TOP_BUILD:-build/top/_build}/failed
	@timeout $(BUILD_TIMEOUT) $(PYTHON) dv/top/run.py build > build/top/build.out 2>&1 < /dev/null \
	  && echo "top-build: $$(tail -n 1 build/top/build.out)" \
	  || echo "top-build: FAILED (exit $$?, see build/top/build.out)"

top-syn-build:
	@mkdir -p build/top; rm -f build/top/_build_syn/failed
	@$(SYN_ENV) timeout $(BUILD_TIMEOUT) $(PYTHON) dv/top/run.py build > build/top/syn-build.out 2>&1 < /dev/null \
	  && echo "top-syn-build: $$(tail -n 1 build/top/syn-build.out)" \
	  || echo "top-syn-build: FAILED (exit $$?, see build/top/syn-build.out)"

top-small-build:
	@mkdir -p build/top; rm -f build/top/_build_small/failed
	@if [ -z "$(GATE_SIZES)" ]; then echo "FAIL no VERILOG_TOP_PARAMS in syn/pnr/config.mk" > build/top/small-build.out; false; \
	  else $(SMALL_ENV) timeout $(BUILD_TIMEOUT) $(PYTHON) dv/top/run.py build > build/top/small-build.out 2>&1 < /dev/null; fi \
	  && echo "top-small-build: $$(tail -n 1 build/top/small-build.out)" \
	  || echo "top-small-build: FAILED (exit $$?, see build/top/small-build.out)"

# One test of dv/top/tests.list with its seed and plusargs: $(1) is the test,
# $(2) the run's name under build/top and $(3) the build's environment.
define top_test
	@out=build/top/$(2); rm -f $$out.result; mkdir -p $$out; \
	line=$$(awk '$$1 == "$(1)"' dv/top/tests.list 2>/dev/null | head -n1); \
	if [ -z "$$line" ]; then result="FAIL build (no test $(1) in dv/top/tests.list)"; \
	else \
	  set -- $$line; seed=$$2; shift 2; \
	  $(3) timeout $(TIMEOUT) $(PYTHON) dv/top/run.py $(1) $$seed $$out "$$@" \
	    > $$out.log 2>&1 < /dev/null; status=$$?; \
	  if [ $$status -eq 124 ]; then result="FAIL timeout ($(TIMEOUT) s, see $$out.log)"; \
	  elif [ $$status -ne 0 ]; then result="FAIL check (exit $$status, see $$out.log)"; \
	  else result="PASS"; fi; \
	fi; \
	echo "$$result" > $$out.result; echo "top-$(2): $$result"; [[ "$$result" == PASS* || -n "$(SUMMARY_ONLY)" ]]
endef

top-syn-%: | top-syn-build
	$(call top_test,$*,syn-$*,$(SYN_ENV))

top-small-%: | top-small-build
	$(call top_test,$*,small-$*,$(SMALL_ENV))

top-%: | top-build
	$(call top_test,$*,$*,)

# COVERAGE
# Merges the counts that the last make test left, and fails on a run that left none.
# The RTL is every file of both builds, so both RAM wrappers are counted.
COVERAGE_TARGET := 90

coverage:
	@$(PYTHON_SYS) dv/coverage/report.py --target $(COVERAGE_TARGET) --exclusions dv/coverage/exclusions.txt \
	  --known-failing $(KNOWN_FAILING) --filelist rtl/bbk_sim.f --filelist rtl/bbk_syn.f --outdir build/coverage $(TEST_RUNS)

# ELABORATION
ifneq ($(HAVE_TOP),)
ELAB_RUNS := elab-top
else
ELAB_RUNS := $(addprefix elab-unit-,$(UNITS))
endif

elab:
	@if [ -z "$(strip $(ELAB_RUNS))" ]; then echo "elab: FAILED, no rtl/bbk_sim.f with bbk_top and no unit file list"; exit 1; fi
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(ELAB_RUNS) && echo "elab: passed ($(ELAB_RUNS))"

# The whole design is read with narrow lanes and few slots, the sizes of the layout
# build, because at full size flattening takes longer than the rest of make ci.
ELAB_PARAMS ?= -G LANES=8 -G SLOTS=64

elab-top:
	@mkdir -p build/elab
	@$(YOSYS) -q -l build/elab/top.log -p 'read_slang +incdir+rtl -f rtl/bbk_sim.f --top bbk_top $(ELAB_PARAMS); script syn/elab.ys' > /dev/null 2>&1 \
	  || { grep -E '^(ERROR|Warning)' build/elab/top.log | awk '!seen[$$0]++'; echo "elab-top: FAILED (see build/elab/top.log)"; exit 1; }
	@echo "elab-top: clean"

elab-unit-%:
	@mkdir -p build/elab
	@$(YOSYS) -q -l build/elab/$*.log -p 'read_slang +incdir+rtl -f rtl/$*/$*.f; script syn/elab.ys' > /dev/null 2>&1 \
	  || { grep -E '^(ERROR|Warning)' build/elab/$*.log | awk '!seen[$$0]++'; echo "elab-unit-$*: FAILED (see build/elab/$*.log)"; exit 1; }
	@echo "elab-unit-$*: clean"

# MUTANTS
mutants:
	@PYTHON=$(PYTHON) TIMEOUT=$(TIMEOUT) JOBS=$(JOBS) MUTANT_IDS="$(MUTANT_IDS)" dv/mutants/run.sh $(MUTANT_UNITS)

# MURPHI MODELS
MODELS := $(basename $(notdir $(wildcard dv/model/*.m)))

# The message model runs once for each of its three topologies.
MODEL_RUNS := $(foreach model,$(MODELS),$(if $(filter protocol_messages,$(model)),$(model)_1 $(model)_2 $(model)_3,$(model)))

model:
	@[ -n "$(MODELS)" ] || { echo "model: FAILED, no Murphi model in dv/model"; exit 1; }
	@mkdir -p build/model; failed=; \
	for run in $(MODEL_RUNS); do \
	  log=build/model/$$run.log; source=dv/model/$${run%_[0-9]}.m; \
	  sed "s/TOPOLOGY : [0-9];/TOPOLOGY : $${run##*_};/" $$source > build/model/$$run.m; \
	  if ! $(RUMUR) --threads 2 --deadlock-detection off --output build/model/$$run.c build/model/$$run.m > $$log 2>&1; then result="FAIL (rumur)"; \
	  elif ! $(CC) -O2 -mcx16 -o build/model/$$run build/model/$$run.c -lpthread >> $$log 2>&1; then result="FAIL (cc)"; \
	  else \
	    timeout $(MODEL_TIMEOUT) build/model/$$run >> $$log 2>&1 < /dev/null; status=$$?; \
	    if [ $$status -eq 124 ]; then result="FAIL (timeout after $(MODEL_TIMEOUT) s)"; \
	    elif [ $$status -ne 0 ] || ! grep -q "No error found" $$log; then result="FAIL (exit $$status)"; \
	    else result=PASS; fi; \
	  fi; \
	  echo "model $$run: $$result (see $$log)"; [ "$$result" = PASS ] || failed="$$failed $$run"; \
	done; \
	[ -z "$$failed" ] || { echo "model: FAILED:$$failed"; exit 1; }

# FORMAL
# Each task of each .sby file under dv/formal/<unit>/ is a run of its own,
# named formal-<unit>-<file>-<task> (or formal-<unit>-<file> without tasks).
# A task passes only on sby's PASS. A bounded task states its depth in its .sby
# file, and a time-out or an undecided proof fails.
PROOFS := $(wildcard dv/formal/*/*.sby)
FORMAL_JOBS ?= 3

formal:
	@[ -n "$(PROOFS)" ] || { echo "formal: FAILED, no proof in dv/formal"; exit 1; }
	@mkdir -p build/formal; runs=; \
	for proof in $(PROOFS); do \
	  base=formal-$$(basename $$(dirname $$proof))-$$(basename $$proof .sby); \
	  tasks=$$(sby --dumptasks $$proof 2>/dev/null) || { echo "formal: FAILED, sby cannot read $$proof"; exit 1; }; \
	  if [ -z "$$tasks" ]; then runs="$$runs $$base"; else for task in $$tasks; do runs="$$runs $$base-$$task"; done; fi; \
	done; \
	rm -f $$(for run in $$runs; do echo build/formal/$${run#formal-}.result; done); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $$runs SUMMARY_ONLY=1; \
	passed=0; failed=; \
	for run in $$runs; do \
	  result=build/formal/$${run#formal-}.result; \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then passed=$$((passed + 1)); \
	  else failed="$$failed $$run"; [ -f $$result ] || echo "$$run: FAIL (did not run)"; fi; \
	done; \
	[ -z "$$failed" ] || { echo "formal: FAILED:$$failed"; exit 1; }; \
	echo "formal: $$passed proofs passed"

formal-%:
	@parts=($(subst -, ,$*)); unit=$${parts[0]}; file=$${parts[1]}; task=$${parts[2]:-}; \
	proof=dv/formal/$$unit/$$file.sby; out=build/formal/$*; rm -f $$out.result; mkdir -p build/formal; \
	if [ ! -f $$proof ]; then result="FAIL (no proof $$proof)"; \
	else \
	  start=$$(date +%s); \
	  (cd dv/formal/$$unit && timeout $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$$out $$file.sby $$task) \
	    > $$out.log 2>&1 < /dev/null; status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 124 ]; then result="FAIL timeout ($(FORMAL_TIMEOUT) s, see $$out.log)"; \
	  elif [ $$status -ne 0 ] || ! grep -q 'DONE (PASS, rc=0)' $$out.log; then \
	    result="FAIL $$(grep -o 'DONE ([A-Z]*' $$out.log | tail -n1 | sed 's/DONE (//') (exit $$status, see $$out.log)"; \
	  else result="PASS ($$seconds s)"; fi; \
	fi; \
	echo "$$result" > $$out.result; echo "formal-$*: $$result"; [[ "$$result" == PASS* || -n "$(SUMMARY_ONLY)" ]]

# SYNTHESIS AND LAYOUT
ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory TMPDIR=/tmp

SYNTH_ORFS = $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/synth

synth:
	@[ -f rtl/bbk_syn.f ] || { echo "synth: FAILED, rtl/bbk_syn.f does not exist"; exit 1; }
	$(SYNTH_ORFS) synth
	@cat build/synth/reports/asap7/bbk_top/base/synth_stat.txt
	@$(MAKE) --no-print-directory synth-timing

# The synthesized netlist at the slow corner, with the SDC's reset exception.
synth-timing:
	@libs=$$($(SYNTH_ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	[ -n "$$libs" ] || { echo "timing: FAILED, the flow gave no Liberty files"; exit 1; }; \
	STA_LIB_FILES="$$libs" STA_NETLIST=build/synth/results/asap7/bbk_top/base/1_2_yosys.v STA_DESIGN=bbk_top \
	  STA_SDC=syn/constraint.sdc $(STA) -no_init -no_splash -exit syn/sta.tcl > build/synth/timing.rpt 2>&1 \
	  || { tail -n 20 build/synth/timing.rpt; echo "timing: FAILED, OpenSTA exited with an error"; exit 1; }
	@$(PYTHON_SYS) syn/timing_summary.py build/synth/timing.rpt \
	  build/synth/results/asap7/bbk_top/base/1_1_yosys_instances.txt bbk_top

# One unit alone at full size, with the block's flow settings, SDC and timing step.
UNIT_HOME = $(CURDIR)/build/synth_$(UNIT)
UNIT_ORFS = $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/unit/config.mk WORK_HOME=$(UNIT_HOME) UNIT=$(UNIT)

synth-unit:
	@[ -n "$(UNIT)" ] && echo rtl/bbk_syn.f | $(FLIST_FILES) | xargs grep -qs "^module $(UNIT) " \
	  || { echo "synth-unit: FAILED, UNIT must name a module of rtl/bbk_syn.f"; exit 1; }
	@mkdir -p $(UNIT_HOME)
	@sed 's/^current_design .*/current_design $(UNIT)/' syn/constraint.sdc > $(UNIT_HOME)/constraint.new
	@cmp -s $(UNIT_HOME)/constraint.new $(UNIT_HOME)/constraint.sdc || mv $(UNIT_HOME)/constraint.new $(UNIT_HOME)/constraint.sdc
	$(UNIT_ORFS) synth
	@cat $(UNIT_HOME)/reports/asap7/$(UNIT)/base/synth_stat.txt
	@libs=$$($(UNIT_ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	[ -n "$$libs" ] || { echo "timing: FAILED, the flow gave no Liberty files"; exit 1; }; \
	STA_LIB_FILES="$$libs" STA_NETLIST=$(UNIT_HOME)/results/asap7/$(UNIT)/base/1_2_yosys.v STA_DESIGN=$(UNIT) \
	  STA_SDC=$(UNIT_HOME)/constraint.sdc $(STA) -no_init -no_splash -exit syn/sta.tcl > $(UNIT_HOME)/timing.rpt 2>&1 \
	  || { tail -n 20 $(UNIT_HOME)/timing.rpt; echo "timing: FAILED, OpenSTA exited with an error"; exit 1; }
	@$(PYTHON_SYS) syn/unit_paths.py $(UNIT_HOME) $(UNIT) > build/paths_$(UNIT).txt
	@$(PYTHON_SYS) syn/timing_summary.py $(UNIT_HOME)/timing.rpt \
	  $(UNIT_HOME)/results/asap7/$(UNIT)/base/1_1_yosys_instances.txt $(UNIT)

# One lane ALU alone, through clock tree synthesis, to track the arithmetic's area and timing.
synth-lane-alu:
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/lane_alu/config.mk WORK_HOME=$(CURDIR)/build/lane_alu cts
	@cat build/lane_alu/reports/asap7/bbk_lane_alu/base/synth_stat.txt

# LAYOUT
# The block is laid out unit by unit at the layout sizes of syn/pnr/config.mk.
# The flow synthesizes the whole block at those sizes (pnr-netlist), and
# syn/pnr/split.tcl cuts its netlist into one netlist a module, with every
# instance of another module made ports, and syn/pnr/prune_ports.py drops the
# ports that reach no cell of the unit. Each unit is then laid out from
# syn/pnr/unit.mk and the block's SDC. make pnr runs every unit, at most
# PNR_JOBS at a time within PNR_MEMORY_GB, largest first unless PNR_ORDER is
# smallest, and fails unless each has every
# net routed, no router DRC violation, no negative setup or hold slack at
# either corner, and a minimum and a maximum delay on every port
# (syn/pnr_report.py).
PNR_NICKNAME := $(shell sed -n 's/^export DESIGN_NICKNAME *= *//p' syn/pnr/config.mk)
PNR_BLOCK_HOME = $(CURDIR)/build/pnr_block
PNR_BLOCK_NETLIST = $(PNR_BLOCK_HOME)/results/asap7/$(PNR_NICKNAME)/base/1_2_yosys.v
PNR_UNITS_DIR = $(CURDIR)/build/pnr/units
PNR_JOBS ?= 4
PNR_CORES ?= 2
PNR_MEMORY_GB ?= 20
PNR_ORDER ?= largest

pnr: pnr-split
	@rm -f build/pnr/*.result
	@$(PYTHON_SYS) syn/pnr/run_units.py $(PNR_UNITS_DIR) build/pnr $(PNR_JOBS) $(PNR_MEMORY_GB) $(PNR_ORDER)
	@units=$$(cat $(PNR_UNITS_DIR)/units.txt); failed=0; \
	for unit in $$units; do \
	  if [ -f build/pnr/$$unit.result ]; then cat build/pnr/$$unit.result; \
	  else echo "$$unit: FAIL (no result)"; fi; \
	  grep -qs "^$$unit: PASS" build/pnr/$$unit.result || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -ne 0 ]; then echo "pnr: FAILED, $$failed of $$(echo $$units | wc -w) units"; exit 1; fi; \
	echo "pnr: all $$(echo $$units | wc -w) units passed"

pnr-netlist:
	@[ -f rtl/bbk_syn.f ] || { echo "pnr: FAILED, rtl/bbk_syn.f does not exist"; exit 1; }
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_BLOCK_HOME) synth

pnr-split: pnr-netlist
	@if [ ! -f $(PNR_UNITS_DIR)/units.txt ] || [ $(PNR_BLOCK_NETLIST) -nt $(PNR_UNITS_DIR)/units.txt ]; then \
	  libs=$$($(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_BLOCK_HOME) print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	  [ -n "$$libs" ] || { echo "pnr: FAILED, the flow gave no Liberty files"; exit 1; }; \
	  rm -rf $(PNR_UNITS_DIR); mkdir -p $(PNR_UNITS_DIR); \
	  BBK_NETLIST=$(PNR_BLOCK_NETLIST) BBK_LIBS="$$libs" BBK_UNITS_DIR=$(PNR_UNITS_DIR) \
	    $(YOSYS) -q -c syn/pnr/split.tcl > build/pnr/split.log 2>&1 \
	    || { rm -f $(PNR_UNITS_DIR)/units.txt; tail -n 5 build/pnr/split.log; echo "pnr: FAILED, the split of the block netlist"; exit 1; }; \
	  for unit in $$(cat $(PNR_UNITS_DIR)/units.txt); do \
	    $(PYTHON_SYS) syn/pnr/prune_ports.py $(PNR_UNITS_DIR)/$$unit.v >> build/pnr/split.log \
	      || { rm -f $(PNR_UNITS_DIR)/units.txt; echo "pnr: FAILED, the port pruning of $$unit"; exit 1; }; \
	  done; \
	fi
	@echo "pnr: $$(wc -w < $(PNR_UNITS_DIR)/units.txt) units in $(PNR_UNITS_DIR)"

pnr-run-%:
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-unit UNIT=$* NUM_CORES=$(PNR_CORES) > build/pnr/$*.log 2>&1 < /dev/null; status=$$?; \
	minutes=$$(( ($$(date +%s) - begin + 59) / 60 )); \
	figures=$$(sed -n 's/^$* //p' build/pnr/$*.log | paste -sd ';' - | sed 's/;/; /g'); \
	if [ $$status -eq 0 ] && grep -q "^pnr: $* passed" build/pnr/$*.log; then result="PASS ($$minutes min; $$figures)"; \
	else result="FAIL ($$minutes min, see build/pnr/$*.log$${figures:+; $$figures})"; fi; \
	echo "$*: $$result" > build/pnr/$*.result; echo "$*: $$result"

# One unit of the split netlist through the layout flow, with the block's SDC
# retargeted to it, and the sign-off figures read back.
PNR_UNIT_HOME = $(CURDIR)/build/pnr/$(UNIT)

pnr-unit:
	@[ -n "$(UNIT)" ] && grep -qx "$(UNIT)" $(PNR_UNITS_DIR)/units.txt 2>/dev/null \
	  || { echo "pnr-unit: FAILED, UNIT must name a unit of $(PNR_UNITS_DIR)/units.txt (make pnr-split)"; exit 1; }
	@mkdir -p $(PNR_UNIT_HOME)
	@sed 's/^current_design .*/current_design $(UNIT)/' syn/constraint.sdc > $(PNR_UNIT_HOME)/constraint.new
	@cmp -s $(PNR_UNIT_HOME)/constraint.new $(PNR_UNIT_HOME)/constraint.sdc || mv $(PNR_UNIT_HOME)/constraint.new $(PNR_UNIT_HOME)/constraint.sdc
	BBK_UNITS_DIR=$(PNR_UNITS_DIR) $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/unit.mk WORK_HOME=$(PNR_UNIT_HOME) UNIT=$(UNIT)
	@$(PYTHON_SYS) syn/pnr_report.py $(PNR_UNIT_HOME) $(UNIT)

# GATE LEVEL
# The synthesized netlist of the whole block at the layout sizes, from
# make pnr-netlist. Its sizes come from that config.
PNR_RESULTS = build/pnr_block/results/asap7/$(PNR_NICKNAME)/base
GATE_NETLIST ?= $(firstword $(wildcard $(PNR_RESULTS)/1_2_yosys.v $(PNR_RESULTS)/1_synth.v))
GATE_SIZES = $(shell sed -n 's/^export VERILOG_TOP_PARAMS *= *//p' syn/pnr/config.mk | awk '{ for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1) }')
GATE_PORTS = $(patsubst PORTS=%,%,$(filter PORTS=%,$(GATE_SIZES)))
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MACROS = $(abspath $(wildcard rtl/ram/models/*.v))
GATE_TEST ?= fp32_single_port
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gate gate-netlist gate-reset gate-top

gate:
	@failed=; \
	for target in gate-reset gate-top; do \
	  $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate: FAILED:$$failed"; exit 1; fi; \
	echo "gate: reset from X and top-level $(GATE_TEST) passed on $(GATE_NETLIST)"

gate-netlist:
	@[ -n "$(GATE_NETLIST)" ] || { echo "gate: FAILED, no netlist in $(PNR_RESULTS) (run make pnr-netlist)"; exit 1; }
	@[ -n "$(GATE_PORTS)" ] || { echo "gate: FAILED, no PORTS in VERILOG_TOP_PARAMS of syn/pnr/config.mk"; exit 1; }
	@echo "gate: synthesized netlist $(GATE_NETLIST) at $(GATE_SIZES)"
	@mkdir -p build/gate
	@printf '%s\n' $(GATE_CELLS) $(GATE_MACROS) $(abspath $(GATE_NETLIST)) > build/gate/netlist.new
	@cmp -s build/gate/netlist.new build/gate/netlist.f || mv build/gate/netlist.new build/gate/netlist.f

# Icarus starts every flop, latch and macro word at X. The testbench holds reset
# with the inputs idle and checks every control output once a cycle.
gate-reset: gate-netlist
	@rm -f build/gate/reset.result; \
	if ! $(IVERILOG) -g2012 -o build/gate/reset.vvp -s tb_gate_reset -P tb_gate_reset.PORTS=$(GATE_PORTS) \
	    dv/gate/tb_gate_reset.v -f build/gate/netlist.f > build/gate/reset.build.log 2>&1; then \
	  result="FAIL build (see build/gate/reset.build.log)"; \
	else \
	  timeout $(TIMEOUT) $(VVP) -n build/gate/reset.vvp > build/gate/reset.log 2>&1 < /dev/null; status=$$?; \
	  counts=$$(grep -oE '^[0-9]+ passed, [0-9]+ failed' build/gate/reset.log | tail -n1); \
	  if [ $$status -eq 124 ]; then result="FAIL timeout ($(TIMEOUT) s, see build/gate/reset.log)"; \
	  elif [ -z "$$counts" ]; then result="FAIL check (no summary line, exit $$status, see build/gate/reset.log)"; \
	  elif [ $$status -ne 0 ] || [[ "$$counts" =~ ^0\ passed || ! "$$counts" =~ \ 0\ failed$$ ]]; then \
	    result="FAIL check ($$counts, exit $$status, see build/gate/reset.log)"; \
	  else result="PASS ($$counts)"; fi; \
	fi; \
	echo "$$result" > build/gate/reset.result; echo "gate-reset: $$result"; [[ "$$result" == PASS* ]]

# The top-level testbench and model at the netlist's sizes, built without the
# bound checkers, which name RTL signals, and without coverage. Verilator needs
# about 28 KB a netlist cell, most of it from inline and scope onwards. Each
# process of the build is held under GATE_MEMORY_KB, so that an oversized build
# fails alone instead of exhausting a shared machine. The build runs outside CI
# and has two hours.
GATE_ENV = BBK_GATE=1 BBK_TOP_SIZES="$(GATE_SIZES)" BBK_DUT_F=build/gate/netlist.f BBK_TOP_BUILD=$(CURDIR)/build/gate/top_build \
  BBK_COVERAGE=0 BBK_BUILD_JOBS=$(GATE_BUILD_JOBS) BBK_SIM_TIMEOUT=$(GATE_TIMEOUT)
GATE_BUILD_TIMEOUT ?= 7200
GATE_BUILD_JOBS ?= 4
GATE_MEMORY_KB ?= 11534336
GATE_TIMEOUT ?= 3600

gate-top: gate-netlist
	@out=build/gate/$(GATE_TEST); rm -f $$out.result; mkdir -p $$out; \
	line=$$(awk '$$1 == "$(GATE_TEST)"' dv/top/tests.list 2>/dev/null | head -n1); \
	if [ -z "$$line" ]; then result="FAIL build (no test $(GATE_TEST) in dv/top/tests.list)"; \
	elif ! (ulimit -v $(GATE_MEMORY_KB) && $(GATE_ENV) timeout $(GATE_BUILD_TIMEOUT) $(PYTHON) dv/top/run.py build) \
	    > build/gate/top_build.out 2>&1 < /dev/null; then \
	  result="FAIL build (see build/gate/top_build.out)"; \
	else \
	  set -- $$line; seed=$$2; shift 2; \
	  $(GATE_ENV) timeout $(GATE_TIMEOUT) $(PYTHON) dv/top/run.py $(GATE_TEST) $$seed $$out "$$@" > $$out.log 2>&1 < /dev/null; \
	  status=$$?; counts=$$(grep -oE '^[0-9]+ passed, [0-9]+ failed' $$out.log | tail -n1); \
	  if [ $$status -eq 124 ]; then result="FAIL timeout ($(GATE_TIMEOUT) s, see $$out.log)"; \
	  elif [ -z "$$counts" ]; then result="FAIL check (no summary line, exit $$status, see $$out.log)"; \
	  elif [ $$status -ne 0 ] || [[ "$$counts" =~ ^0\ passed || ! "$$counts" =~ \ 0\ failed$$ ]]; then \
	    result="FAIL check ($$counts, exit $$status, see $$out.log)"; \
	  else result="PASS ($$counts)"; fi; \
	fi; \
	echo "$$result" > $$out.result; echo "gate-top: $$result"; [[ "$$result" == PASS* ]]

clean:
	rm -rf build
