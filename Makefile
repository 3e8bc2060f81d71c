SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

NPROC := $(shell nproc)
PDK_ROOT ?= /opt/pdk
FLOW_HOME ?= /opt/orfs/flow
BUILD := build

# the kit's model resolves the macro's ports for lint
SRAM_MODELS := \
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_2048x64_c2_bm_bist.v \
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v

# shipped builds are the file lists whose first line does not mark them as simulation only
SHIPPED := $(shell for list in rtl/*.f; do \
	[ -f "$$list" ] && ! head -n 1 "$$list" | grep -qi '^[[:space:]]*//.*simulation only' && echo "$$list"; \
	done; true)

# slang warnings that are waived, each with its reason on the line above
SLANG_WAIVERS :=

.PHONY: ci lint test model-test control-table test-coverage test-plain mutants coverage formal clean

# the proofs need about 10 CPU-minutes, so in ci they get three slots and the mutants the rest,
# which keeps the mutants' tests and proofs clear of their wall-clock limits
CI_FORMAL_JOBS := 3
CI_MUTANT_JOBS := $(shell echo $$(( $(NPROC) > 4 ? $(NPROC) - 3 : 2 )))
MUTANT_JOBS ?= $(NPROC)
FORMAL_JOBS ?= $(NPROC)

# Lint, elaboration and the model's self-tests are single processes, so they run beside the coverage
# builds, and then the mutants share the cores with the proofs. Every phase runs to its end, and any
# failure fails ci. The phases of a stage print side by side, because make's output sync would hold
# back the coverage run's lines until it ends.
ci:
	+@status=0; \
	$(MAKE) --no-print-directory -k -j4 lint elab model-test control-table test-coverage || status=1; \
	$(MAKE) --no-print-directory -k -j2 mutants formal MUTANT_JOBS=$(CI_MUTANT_JOBS) FORMAL_JOBS=$(CI_FORMAL_JOBS) \
		|| status=1; \
	exit $$status

lint:
	@test -n "$(SHIPPED)" || { echo "lint: no shipped file list in rtl/"; exit 1; }
	@test -f rtl/crs_lint.vlt || { echo "lint: rtl/crs_lint.vlt missing"; exit 1; }
	@for list in $(SHIPPED); do \
		top=$$(basename $$list .f); \
		echo "lint $$list (top $$top)"; \
		verilator --lint-only -Wall -Irtl rtl/crs_lint.vlt -f $$list --top-module $$top \
			$(addprefix -v ,$(SRAM_MODELS)); \
		slang -Wextra -Werror $(SLANG_WAIVERS) -I rtl -f $$list --top $$top $(addprefix -v ,$(SRAM_MODELS)); \
	done

# the test list runs once, on the coverage build, which gives every test's verdict and the merged coverage;
# instrumented simulation is slower, so each test gets a longer wall-clock limit
test: model-test control-table test-coverage

# The control tests' register table must be the one generated from the design description and the elaborated
# design. Flops that no row names are listed in it and fail the control tests (CTL_UNCOVERED).
control-table:
	python3 scripts/gen_control_table.py --check --pdk-root $(PDK_ROOT)

model-test:
	bash dv/model/test/run.sh $(CURDIR)/$(BUILD)/model-test

test-coverage:
	python3 scripts/run_tests.py --jobs $(NPROC) --timeout 2400 --coverage $(BUILD)/coverage

coverage: test

# the same list on the plain build, outside CI; a verdict that differs from the last coverage run fails
COVERAGE_VERDICTS := $(BUILD)/coverage/build/verdicts.tsv
test-plain:
	python3 scripts/run_tests.py --jobs $(NPROC) --build $(BUILD)/test \
		$(if $(wildcard $(COVERAGE_VERDICTS)),--compare $(COVERAGE_VERDICTS))

mutants:
	python3 scripts/mutants_run.py --jobs $(MUTANT_JOBS)

# each proof's .sby file states its mode and depth, and sby exits nonzero on any undecided task
# the longest proofs are listed first, so that they start first
FORMAL_PROOFS := axi_writer record_plan record_guard secded trigger record tmr_word
FORMAL_RUNS := $(addprefix formal-proof-,$(FORMAL_PROOFS))
.PHONY: formal-proofs $(FORMAL_RUNS)

# The proofs and the simulator runs share NPROC job slots, and sby takes a slot from make's
# jobserver for each of its tasks. -k lets every run finish, and any failure still fails the target.
formal:
	@rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	+@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-proofs formal-sim

formal-proofs: $(FORMAL_RUNS)

$(FORMAL_RUNS): formal-proof-%:
	@mkdir -p $(BUILD)/formal
	+@status=0; sby -f --prefix $(BUILD)/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1 || status=$$?; \
	grep -h 'DONE' $(BUILD)/formal/$*.log || true; \
	test $$status -eq 0 || { echo "formal: $* failed, see $(BUILD)/formal/$*.log"; exit 1; }

# scale runs outside CI, each shard one simulator run on a fixed seed; SUMMARY=1 summarises a run in progress
SHARD_KNOBS = $(if $(EVENTS),--events $(EVENTS)) $(if $(SEEDS),--seeds "$(SEEDS)") \
	$(if $(TIMEOUT),--timeout $(TIMEOUT)) $(if $(SUMMARY),--summary)

# use case 1 on the RTL, 400 shards of 50 events for the 20,000; EVENTS=n runs the first n
.PHONY: full
full:
	python3 scripts/shard_run.py --mode full --jobs $(NPROC) --out $(BUILD)/full-rtl $(SHARD_KNOBS)

# use case 4 on two instances at W = 2,048, P = 512 and hold-off 1,024; EVENTS=n impacts per instance and seed,
# PAGES and DESC_LOG2 size the rings, SLOW_SEEDS run with a held-back consumer and four descriptors, and
# STALL_SEEDS stop both consumers after impact STALL_AFTER until both rings of both instances are full
.PHONY: traffic
traffic: SEEDS ?= $(shell seq -s ' ' 1 28)
traffic:
	python3 scripts/shard_run.py --mode traffic --jobs $(NPROC) --out $(BUILD)/traffic $(SHARD_KNOBS) \
		$(if $(SLOW_SEEDS),--slow-seeds "$(SLOW_SEEDS)") $(if $(SLOW_EVENTS),--slow-events $(SLOW_EVENTS)) \
		$(if $(STALL_SEEDS),--stall-seeds "$(STALL_SEEDS)") $(if $(STALL_AFTER),--stall-after $(STALL_AFTER)) \
		$(if $(PAGES),--pages $(PAGES)) $(if $(DESC_LOG2),--desc-log2 $(DESC_LOG2))

# use cases 5 and 6 at scale on tb_top, one shard per seed of SEEDS with EVENTS events each; the defaults
# give 1,000 events of flips and 500 of reconfiguration
.PHONY: upsets reconfig
upsets: SEEDS ?= $(shell seq -s ' ' 1 40)
reconfig: SEEDS ?= $(shell seq -s ' ' 1 20)
upsets reconfig: EVENTS ?= 25
upsets reconfig:
	python3 scripts/shard_run.py --mode $@ --jobs $(NPROC) --out $(BUILD)/$@ $(SHARD_KNOBS)

# the reference model alone over generated events against the float64 pipeline, outside CI
.PHONY: model-run
model-run:
	bash dv/gen/full_run.sh $(if $(EVENTS),--events $(EVENTS))

# log2 ratio errors of 3-LSB noise, single spikes and slow waves through the reference model's arithmetic, outside CI
.PHONY: model-noise
model-noise:
	python3 dv/gen/crs_float.py --noise-study 10000 --build $(BUILD)/gen

clean:
	rm -rf $(BUILD)/test $(BUILD)/coverage $(BUILD)/formal $(BUILD)/mutants $(BUILD)/lint $(BUILD)/elab $(BUILD)/synth $(BUILD)/pnr $(BUILD)/equiv $(BUILD)/gate-sim $(BUILD)/event-sim

include tools/tools.mk
