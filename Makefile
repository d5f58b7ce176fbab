# Zaragoza-TLB build and check targets

SHELL := /bin/bash

BUILD ?= build
CLUSTER_F ?= rtl/zt_cluster.f
SIM_F ?= rtl/zt_sim.f
TESTS ?=
JOBS ?= $(shell nproc)
CHECKS := $(BUILD)/checks

# Parameter sets of the shipped builds
PARAM_SETS := default small large
PARAMS_default :=
PARAMS_small := CORES=1 DTLB_ENTRIES=16 WALK_CTX=2 SQ_DEPTH=4
PARAMS_large := CORES=8 DTLB_ENTRIES=64 WALK_CTX=8 SQ_DEPTH=32

# Run a command as a named check and record its result, wall-clock time and processor time (user
# plus system, of every process it waited for) for the CI summary
define check
	@mkdir -p $(CHECKS)
	@rm -f $(CHECKS)/$(1) $(CHECKS)/$(1).cpu
	@echo "== $(1): start"
	@start=$$(date +%s); \
	if $(2); then result=pass; else result=FAILED; fi; \
	times > $(CHECKS)/$(1).cpu; \
	cpu=$$(awk 'NR == 2 { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
	  printf "%.0f", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' $(CHECKS)/$(1).cpu); \
	echo "$$cpu" > $(CHECKS)/$(1).cpu; \
	echo "== $(1): $$result ($$(( $$(date +%s) - start )) s, processor $$cpu s)"; \
	if [ $$result = pass ]; then echo pass > $(CHECKS)/$(1); else echo fail > $(CHECKS)/$(1); exit 1; fi
endef

.PHONY: all ci ci-rest ci-checks lint lint-rest test test-largest elab mutants mutant-proof mutants-model iss coverage coverage-check coverage-report formal formal-early model synth clean

all: ci

# Give the longest checks (CI_FIRST) a make of their own at normal priority from the start, and
# run every other check beside them at nice CI_NICE, because the test and planted-fault builds
# start dozens of compiles at once and otherwise leave these checks a small share of each core
# for the whole run. The niced make takes its prerequisites in order, so the longest of them
# start first, and runs the proofs of FORMAL_LATE once its other checks are done. l1_fill is
# kept there although it now proves by k-induction in about three minutes, because its earlier
# engine ran past half an hour on a loaded machine and its run time under load has not been
# measured since.
CI_FIRST := formal-walk_kill formal-walk_reach lint-verilator-large
CI_NICE ?= 10
ci:
	@$(MAKE) --no-print-directory -k -j$(words $(CI_FIRST)) $(CI_FIRST) & first=$$!; \
	  nice -n $(CI_NICE) $(MAKE) --no-print-directory -k ci-rest; rest=$$?; \
	  wait $$first; first_status=$$?; \
	  test $$rest -eq 0 && test $$first_status -eq 0

# The planted faults take their baseline from the test run, so they start after it, and the
# coverage check reads that run without starting another
ci-rest:
	@$(MAKE) --no-print-directory test; status=$$?; \
	  $(MAKE) --no-print-directory -k mutants MUTANT_BASELINE=$(BUILD)/tests/results.tsv || status=1; \
	  $(MAKE) --no-print-directory -k four-state iss formal-early coverage-check lint-rest elab \
	    $(addprefix formal-,$(FORMAL_LATE)) || status=1; \
	  exit $$status

# Names of the checks that lint and elab record
ci-checks:
	@echo $(foreach set,$(PARAM_SETS),lint-verilator-$(set) lint-slang-$(set) elab-$(set)) mutants iss coverage \
	  $(addprefix formal-,$(FORMAL_PROOFS)) four-state

# Lint each shipped build with both linters
lint: $(foreach set,$(PARAM_SETS),lint-verilator-$(set) lint-slang-$(set))
lint-rest: $(filter-out $(CI_FIRST),$(foreach set,$(PARAM_SETS),lint-verilator-$(set) lint-slang-$(set)))

lint-verilator-%:
	$(call check,lint-verilator-$*,verilator --lint-only -Wall --top-module zt_cluster \
	  $(addprefix -G,$(PARAMS_$*)) rtl/lint/verilator.vlt -f $(SIM_F))

lint-slang-%:
	$(call check,lint-slang-$*,slang --quiet --top zt_cluster -Werror \
	  $(addprefix -G ,$(PARAMS_$*)) -f rtl/lint/slang.args -f $(SIM_F))

# Run every test listed under dv/, or those matching TESTS, each writing its coverage points
test:
	python3 scripts/run_tests.py --coverage --jobs $(JOBS) --out $(BUILD)/tests --tests "$(TESTS)"

# Merge the coverage of the whole test run and check it against the targets; coverage-check
# checks the last run without starting one
coverage: test
	$(MAKE) --no-print-directory coverage-check

coverage-check:
	$(call check,coverage,python3 scripts/coverage.py --tests $(BUILD)/tests --out $(BUILD)/coverage)

# Merge and check the coverage of the last test run without running the tests again
coverage-report:
	python3 scripts/coverage.py --tests $(BUILD)/tests --out $(BUILD)/coverage

# Run the largest parameter set in the cluster testbench (outside CI, its build is long)
LARGEST_BUILD_TIMEOUT ?= 7200
test-largest:
	python3 scripts/run_tests.py --jobs $(JOBS) --out $(BUILD)/largest --list dv/tb/largest.list \
	  --build-timeout $(LARGEST_BUILD_TIMEOUT)

# Read the whole design with the rules on latches, loops and drivers
elab: $(foreach set,$(PARAM_SETS),elab-$(set))

# Apply each planted fault of dv/mutants/mutants.tsv to a copy and run its test. MUTANT_BASELINE
# names the results of a test run of the same tree, whose passing tests need no baseline build
# (make ci gives the run that it has just made).
MUTANT_BASELINE ?=
mutants:
	$(call check,mutants,python3 scripts/mutants.py run --jobs $(JOBS) \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)))

# Prove a planted fault equal to the unchanged RTL in a formal miter of its module, for the
# modules that have one in dv/mutants/ (make mutant-proof ID=M089). Only a PASS is a proof.
# PROOF_TASK=cover runs the miter's cover statements in place of the proof.
PROOF_TASK ?= proof
MUTANT_PROOF = $(BUILD)/mutant-proof/$(ID)$(filter-out -proof,-$(PROOF_TASK))
mutant-proof:
	@test -n "$(ID)" || { echo "mutant-proof: name the row, as in ID=M089"; exit 1; }
	@command -v sby >/dev/null || { echo "mutant-proof: sby is not installed"; exit 1; }
	@rm -rf $(MUTANT_PROOF) && mkdir -p $(MUTANT_PROOF)
	python3 scripts/mutants.py copy $(ID) $(MUTANT_PROOF)
	@file=$$(awk -F'\t' -v id="$(ID)" '$$1 == id { print $$2 }' dv/mutants/mutants.tsv); \
	  top=$$(basename "$$file" .sv); \
	  test -f dv/mutants/$${top}_fault.sby || { echo "mutant-proof: no miter of $$top in dv/mutants"; exit 1; }; \
	  sed "s/^module $$top\$$/module $${top}_fault/" $(MUTANT_PROOF)/rtl/$$top.sv > $(MUTANT_PROOF)/$${top}_fault.sv; \
	  grep -q "^module $${top}_fault\$$" $(MUTANT_PROOF)/$${top}_fault.sv || \
	    { echo "mutant-proof: no module $$top in the faulty copy"; exit 1; }; \
	  echo "mutant-proof: $(PROOF_TASK) of $(ID) in the miter of $$top, log in $(MUTANT_PROOF)/sby.log"; \
	  ZT_FAULT_DIR=$(MUTANT_PROOF) TMPDIR=/tmp sby -f -d $(MUTANT_PROOF)/sby dv/mutants/$${top}_fault.sby \
	    $(PROOF_TASK) > $(MUTANT_PROOF)/sby.log 2>&1; status=$$?; grep -E 'summary|DONE' $(MUTANT_PROOF)/sby.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(MUTANT_PROOF)/sby/status

# Apply each planted fault of dv/mutants/model_mutants.tsv to a copy of dv/ and run its test
mutants-model:
	$(call check,mutants-model,python3 scripts/mutants.py --table dv/mutants/model_mutants.tsv run --jobs $(JOBS))

# Cross-check the reference model with the instruction-set simulator
ISS_JOBS ?= 2
iss:
	$(call check,iss,dv/iss/iss.sh run $(BUILD)/iss $(ISS_JOBS))

# Run each SymbiYosys proof of dv/formal/ and pass only on its PASS status
FORMAL_PROOFS := hub replay replay_overflow walk_kill walk_reach l2_fill l2_mark l1_fill
FORMAL_LATE := l1_fill
formal: $(addprefix formal-,$(FORMAL_PROOFS))
formal-early: $(filter-out $(CI_FIRST),$(addprefix formal-,$(filter-out $(FORMAL_LATE),$(FORMAL_PROOFS))))

formal-%:
	$(call check,formal-$*,{ command -v sby >/dev/null || { echo "sby is not installed"; false; }; } && test -f dv/formal/$*.sby && \
	  mkdir -p $(BUILD)/formal && \
	  TMPDIR=/tmp sby -f -d $(BUILD)/formal/$* dv/formal/$*.sby proof > $(BUILD)/formal/$*.log 2>&1; \
	  status=$$?; grep -E 'summary|DONE' $(BUILD)/formal/$*.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(BUILD)/formal/$*/status)

# Synthesize the full-size design and report timing (outside CI); synth-large for the largest set
synth: synth-default

include tools/tools.mk

# Protocol models, run outside CI
ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@echo "model: model/model.mk is missing"; exit 1
endif

clean:
	rm -rf $(BUILD)
