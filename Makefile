SHELL := /bin/bash
ROOT := $(CURDIR)

BUILD_DIR := $(ROOT)/build
SIM_DIR := $(BUILD_DIR)/sim
VENV := $(BUILD_DIR)/venv
VENV_BIN := $(VENV)/bin
VENV_STAMP := $(VENV)/installed.txt
HOST_PYTHON ?= python3.11
BENCH_TIMEOUT ?= 900

# shipped builds
RTL_TOP := evr_top
BUILDS := default minimal
default_FILES := rtl/evr_default.f
default_PARAMS :=
minimal_FILES := rtl/evr_minimal.f
minimal_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
SVA_FILES := rtl/evr_sva.f
RTL_INCDIR := rtl/include
LINT_WAIVERS := rtl/lint_waivers.vlt

KNOWN_FAILURES := dv/known_failures.txt

include dv/benches.mk

ALL_BENCHES := $(BENCHES) $(PYTEST_BENCHES)
ifdef BENCH
ifneq ($(filter-out $(ALL_BENCHES),$(BENCH)),)
$(error unknown bench $(filter-out $(ALL_BENCHES),$(BENCH)); benches: $(ALL_BENCHES))
endif
TEST_BENCHES := $(BENCH)
else
TEST_BENCHES := $(filter-out $(SLOW_BENCHES),$(ALL_BENCHES))
endif

# benches run in parts side by side: NAME_PARTS holds groups of test names, each group
# comma-separated, and part k (bench NAME.k) runs group k. One more part runs every test of
# NAME_TEST that no group names, so a new test is never left out. The results of the parts are
# joined under the bench's own name for the summary, the known failures and the mutant runs.
comma := ,
space := $(subst ,, )
SPLIT_BENCHES := $(foreach b,$(BENCHES),$(if $($(b)_PARTS),$(b)))
bench_parts = $(addprefix $(1).,$(shell seq $(words $($(1)_PARTS) rest)))
bench_runs = $(foreach b,$(1),$(if $($(b)_PARTS),$(call bench_parts,$(b)),$(b)))
RUN_BENCHES := $(call bench_runs,$(BENCHES))

# cocotb matches the filter against module.test, and a parametrized test adds /NAME=VALUE
part_tests = $(subst $(comma),|,$(1))
part_filter = ^$(basename $(notdir $($(1)_TEST)))\.$(if $(word $(2),$($(1)_PARTS)),(?:$(call part_tests,$(word $(2),$($(1)_PARTS))))(?:/|$$$$),(?!(?:$(subst $(space),|,$(call part_tests,$($(1)_PARTS))))(?:/|$$$$)))

define bench_part
$(foreach v,TOP FILES TEST PARAMS DEFINES SEED RANDOM_INIT TIMEOUT,$(1).$(2)_$(v) := $$($(1)_$(v))
)$(1).$(2)_ENV := $$($(1)_ENV) COCOTB_TEST_FILTER='$(call part_filter,$(1),$(2))'
endef
$(foreach b,$(SPLIT_BENCHES),$(foreach k,$(shell seq $(words $($(b)_PARTS) rest)),$(eval $(call bench_part,$(b),$(k)))))

# NAME_REST_LAST := 1 holds the rest part back until every other part has run
rest_part = $(1).$(words $($(1)_PARTS) rest)
define rest_last
sim-$(call rest_part,$(1)): $(addprefix sim-,$(filter-out $(call rest_part,$(1)),$(call bench_parts,$(1))))
cov-$(call rest_part,$(1)): $(addprefix cov-,$(filter-out $(call rest_part,$(1)),$(call bench_parts,$(1))))
endef
$(foreach b,$(SPLIT_BENCHES),$(if $($(b)_REST_LAST),$(eval $(call rest_last,$(b)))))

define bench_join
sim-$(1): $(addprefix sim-,$(call bench_parts,$(1)))
	@rm -rf $$(SIM_DIR)/$(1)
	@$$(VENV_BIN)/python $$(ROOT)/dv/scripts/check_results.py --join $$(SIM_DIR)/$(1) \
	  $(addprefix $$(SIM_DIR)/,$(call bench_parts,$(1)))

cov-$(1): $(addprefix cov-,$(call bench_parts,$(1)))
	@rm -rf $$(COV_DIR)/$(1)
	@$$(VENV_BIN)/python $$(ROOT)/dv/scripts/check_results.py --join $$(COV_DIR)/$(1) \
	  $(addprefix $$(COV_DIR)/,$(call bench_parts,$(1)))
endef

# benches ordered by their wall-clock limit, highest first, so that under -j the longest start first
longest_first = $(shell printf '%s\n' $(foreach b,$(1),$(or $($(b)_TIMEOUT),$(BENCH_TIMEOUT)):$(b)) | \
  sort -t: -k1,1nr -s | cut -d: -f2)

# file lists (.f) and single sources
source_args = $(foreach f,$(1),$(if $(filter %.f,$(f)),-f $(f),$(f)))

# the test module's own folder and the shared models are importable
bench_pythonpath = $(ROOT)/$(patsubst %/,%,$(dir $($(1)_TEST))):$(ROOT)/dv/lib:$(ROOT)/dv/model

.PHONY: ci lint test elab venv check-tools $(UPSET_CAMPAIGNS)
.PHONY: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b) elab-$(b))
.PHONY: $(addprefix sim-,$(BENCHES) $(RUN_BENCHES)) $(addprefix pytest-,$(PYTEST_BENCHES))

# make starts the goals' jobs in this order and goes back to the front whenever a job ends, so
# the longest chains come first: the bounded proof of commit, the coverage models with the
# benches behind them, then the benches, the mutants and the short checks
ci: formal coverage test mutants elab lint

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

$(foreach b,$(SPLIT_BENCHES),$(eval $(call bench_join,$(b))))

# python environment. The stamp holds a copy of the requirements it was built from, and the
# environment is rebuilt only where that copy differs, because a checkout or a copy of the tree
# gives dv/requirements.txt a new time and an environment shared by several trees must not be
# rebuilt under a running bench.
VENV_REQUIREMENTS := $(VENV)/requirements.txt

.PHONY: venv-check
venv: venv-check $(VENV_STAMP)

venv-check:
	@if [ -f $(VENV_STAMP) ] && ! cmp -s dv/requirements.txt $(VENV_REQUIREMENTS); then \
	  echo "python environment $(VENV) is out of date, rebuilding"; rm -f $(VENV_STAMP); fi

$(VENV_STAMP):
	@$(HOST_PYTHON) -c 'import sys; sys.exit(sys.version_info[:2] < (3, 11))' || \
	  { echo "error: $(HOST_PYTHON) is older than Python 3.11"; exit 1; }
	rm -rf $(VENV)
	$(HOST_PYTHON) -m venv $(VENV)
	$(VENV_BIN)/python -m pip install --disable-pip-version-check --no-input --quiet -r dv/requirements.txt
	cp dv/requirements.txt $(VENV_REQUIREMENTS)
	$(VENV_BIN)/python -m pip freeze > $@

check-tools:
	@for tool in verilator slang sby eqy $(HOST_PYTHON); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool not found on PATH"; exit 1; }; \
	done

# lint of each shipped build
lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "lint $*: verilator"
	@verilator --lint-only -Wall --quiet --top-module $(RTL_TOP) $(addprefix -G,$($*_PARAMS)) \
	  $(LINT_WAIVERS) -f $($*_FILES)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "lint $*: slang"
	@slang --quiet --top $(RTL_TOP) $(addprefix -G ,$($*_PARAMS)) -Wextra -Werror --error-limit 0 \
	  -f $($*_FILES)

# simulation
test: $(addprefix sim-,$(call longest_first,$(filter $(BENCHES),$(TEST_BENCHES)))) \
      $(addprefix pytest-,$(filter $(PYTEST_BENCHES),$(TEST_BENCHES)))
	@$(VENV_BIN)/python dv/scripts/check_results.py --sim-dir $(SIM_DIR) --known $(KNOWN_FAILURES) \
	  --summary $(SIM_DIR)/summary.txt $(TEST_BENCHES)

# the upset campaign of one seed: its shares side by side under -j, then the results of every
# share and the merge of their figures, each of which fails the target on its own
UPSETS_DIR := $(BUILD_DIR)/upsets

define upset_campaign_rule
$(1): $$(addprefix sim-,$$(call upset_shares,$(1)))
	@status=0; \
	$$(VENV_BIN)/python dv/scripts/check_results.py --sim-dir $$(SIM_DIR) --known $$(KNOWN_FAILURES) \
	  --summary $$(UPSETS_DIR)/$(1)_summary.txt $$(call upset_shares,$(1)) || status=1; \
	PYTHONPATH=$$(ROOT)/dv/top:$$(ROOT)/dv/lib:$$(ROOT)/dv/model \
	  $$(VENV_BIN)/python dv/scripts/upsets_merge.py --sim-dir $$(SIM_DIR) --out $$(UPSETS_DIR) \
	  --seed $$($(1)_SEED) --shares $$(UPSET_SHARES) $$(if $$(UPSET_SMOKE),--limit $$(UPSET_SMOKE)) \
	  --target "make $(1)" $(1) || status=1; \
	exit $$$$status
endef
$(foreach c,$(UPSET_CAMPAIGNS),$(eval $(call upset_campaign_rule,$(c))))

$(addprefix pytest-,$(PYTEST_BENCHES)): pytest-%: | $(VENV_STAMP)
	@rm -rf $(SIM_DIR)/$* && mkdir -p $(SIM_DIR)/$*
	@cd $(SIM_DIR)/$* && PYTHONPATH=$(ROOT)/$($*_DIR) timeout -k 30 $(or $($*_TIMEOUT),$(BENCH_TIMEOUT)) \
	  $(VENV_BIN)/python -m pytest -q -p no:cacheprovider \
	  --junitxml=results.xml $(ROOT)/$($*_DIR) > pytest.log 2>&1; \
	  echo "$*: pytest exit $$?"

# the same cocotb benches under verilator, with line and branch coverage. Every run starts
# from zero, because a random start in verilator also randomizes the top-level inputs and lets
# a checker fire at time 0 before the testbench has asserted reset. A failed assertion does not
# stop the run, as in the simulator of make test, and is charged to the test that was running.
COV_DIR := $(BUILD_DIR)/cov
COVERAGE_DIR := $(BUILD_DIR)/coverage
COV_BENCHES := $(filter $(BENCHES),$(TEST_BENCHES))
COVERAGE_GOAL := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COV_BUILD_JOBS ?= 4
VERILATOR_COV_FLAGS := --coverage-line --coverage-user --assert -Wno-fatal \
  --timescale-override 1ns/1ps --x-assign unique --x-initial unique

# only the top module of a bench is public, with the lower registers of dv/coverage/public.vlt,
# because a model with every signal public took about 26 minutes to compile. Long functions are
# split, which keeps the compiler's time per file short and spreads the files over the jobs.
VERILATOR_COV_BUILD := --public-depth 1 dv/coverage/public.vlt \
  --output-split 4000 --output-split-cfuncs 400

# EVR_COPY_DEPOSITS only turns off the checker assertion that a deposit into a configuration
# copy would fire, so every top-level coverage build defines it and the benches of one build
# share one model. make test still runs that assertion in every bench that makes no deposit.
cov_defines = $(sort $($(1)_DEFINES) $(if $(filter evr_top,$($(1)_TOP)),EVR_COPY_DEPOSITS))

verilator_cov_args = --cc --exe --top-module $($(1)_TOP) \
  --vpi --prefix Vtop -o Vtop \
  $(VERILATOR_COV_FLAGS) $(VERILATOR_COV_BUILD) \
  +incdir+$(RTL_INCDIR) \
  $(addprefix -G,$($(1)_PARAMS)) \
  $(addprefix -D,$(call cov_defines,$(1))) \
  $(call source_args,$($(1)_FILES) $(SVA_FILES))

# benches with the same build arguments share one model, named by a hash of them. Each model
# is a target of its own, so make builds the models side by side before the runs that need them.
# The compile of a model is a sub-make on the job server of a run with -j, so the models and the
# benches share its slots; without -j it takes COV_BUILD_JOBS jobs of its own.
COV_GOALS := $(filter ci coverage cov-%,$(or $(MAKECMDGOALS),ci))
ifneq ($(COV_GOALS),)
$(foreach b,$(RUN_BENCHES),$(eval COV_KEY_$(b) := $(shell printf '%s' '$(call verilator_cov_args,$(b))' | md5sum | cut -c1-12)))
$(foreach b,$(RUN_BENCHES),$(if $(COV_BENCH_OF_$(COV_KEY_$(b))),,$(eval COV_BENCH_OF_$(COV_KEY_$(b)) := $(b))))
$(foreach b,$(RUN_BENCHES),$(eval cov-$(b): cov-model-$(COV_KEY_$(b))))
endif
COV_MODELS := $(sort $(foreach b,$(RUN_BENCHES),$(addprefix cov-model-,$(COV_KEY_$(b)))))

# cocotb's environment for one bench, after cocotb_paths in the same shell line
cocotb_paths = libpython=$$($(VENV_BIN)/cocotb-config --libpython) && \
  entry=$$($(VENV_BIN)/cocotb-config --pygpi-entry-point)
cocotb_env = COCOTB_TEST_MODULES=$(basename $(notdir $($(1)_TEST))) \
  COCOTB_TOPLEVEL=$($(1)_TOP) \
  COCOTB_RANDOM_SEED=$($(1)_SEED) \
  COCOTB_RESULTS_FILE=cocotb_results.xml \
  COCOTB_ANSI_OUTPUT=0 \
  PYGPI_PYTHON_BIN=$(VENV_BIN)/python \
  GPI_USERS="$$libpython;$$entry" \
  PYTHONPATH=$(call bench_pythonpath,$(1)) \
  EVR_BENCH_PARAMS="$($(1)_PARAMS)" \
  EVR_BENCH_DEFINES="$($(1)_DEFINES)" \
  $($(1)_ENV)

.PHONY: coverage $(addprefix cov-,$(BENCHES) $(RUN_BENCHES)) $(COV_MODELS)

coverage: $(addprefix cov-,$(call longest_first,$(COV_BENCHES)))
	@status=0; \
	$(VENV_BIN)/python dv/scripts/check_results.py --sim-dir $(COV_DIR) --known $(KNOWN_FAILURES) \
	  --summary $(COV_DIR)/summary.txt $(COV_BENCHES) || status=1; \
	rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR) && \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat \
	  $(wildcard $(foreach b,$(call bench_runs,$(COV_BENCHES)),$(COV_DIR)/$(b)/coverage.dat)) \
	  > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; exit 1; }; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-all $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log 2>&1 || { cat $(COVERAGE_DIR)/annotate.log; exit 1; }; \
	$(VENV_BIN)/python dv/scripts/coverage_summary.py --goal $(COVERAGE_GOAL) \
	  --out $(COVERAGE_DIR)/summary.txt $(COVERAGE_DIR)/merged.dat rtl/*.v rtl/include/*.vh \
	  --exclusions $(COVERAGE_EXCLUSIONS) \
	  --built $(wildcard $(foreach b,$(call bench_runs,$(COV_BENCHES)),$(COV_DIR)/$(b)/obj/Vtop__verFiles.dat)) \
	  --cover-points $(wildcard $(foreach b,$(call bench_runs,$(COV_BENCHES)),$(COV_DIR)/$(b)/cover_points.yml)) || status=1; \
	exit $$status

$(COV_MODELS): cov-model-%: | $(VENV_STAMP)
	@mkdir -p $(COV_DIR)/build-$*
	@libdir=$$($(VENV_BIN)/cocotb-config --lib-dir) && \
	  share=$$($(VENV_BIN)/cocotb-config --share) && \
	  { verilator $(call verilator_cov_args,$(COV_BENCH_OF_$*)) -Mdir $(COV_DIR)/build-$* \
	    -LDFLAGS "-Wl,-rpath,$$libdir -L$$libdir -lcocotbvpi_verilator" \
	    $$share/lib/verilator/verilator.cpp && \
	    $(MAKE) --no-print-directory -C $(COV_DIR)/build-$* -f Vtop.mk \
	      $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(COV_BUILD_JOBS)); } \
	    > $(COV_DIR)/build-$*/build.log 2>&1 || \
	    { tail -n 30 $(COV_DIR)/build-$*/build.log; echo "coverage model $* ($(COV_BENCH_OF_$*)): build FAILED"; exit 1; }
	@echo "coverage model $* ($(COV_BENCH_OF_$*)): built"

$(addprefix cov-,$(RUN_BENCHES)): cov-%: | $(VENV_STAMP)
	@rm -rf $(COV_DIR)/$* && mkdir -p $(COV_DIR)/$*
	@ln -s $(ROOT)/rtl $(COV_DIR)/$*/rtl
	@ln -s $(ROOT)/dv $(COV_DIR)/$*/dv
	@ln -s $(COV_DIR)/build-$(COV_KEY_$*) $(COV_DIR)/$*/obj
	@cd $(COV_DIR)/$* && $(cocotb_paths) && \
	  env $(call cocotb_env,$*) \
	    timeout -k 30 $(or $($*_TIMEOUT),$(BENCH_TIMEOUT)) \
	    ./obj/Vtop \
	      +verilator+rand+reset+0 \
	      +verilator+error+limit+1000000 \
	      +verilator+coverage+file+coverage.dat \
	      > sim.log 2>&1; \
	  echo $$? > sim.status; \
	  echo "$*: verilator exit $$(cat sim.status)"
	@$(VENV_BIN)/python dv/scripts/cocotb_results.py $(COV_DIR)/$*

# deliberate one-line faults, each applied to a copy of rtl/ and run against its own bench;
# run with -j. Only the rows of units with a bench in the unit list run, and each bench is
# judged first on its own run of the unchanged design.
MUTANT_TABLE := dv/mutants.tsv
MUTANT_UNITS := dv/mutant_units.txt
MUTANT_DIR := $(BUILD_DIR)/mutants
MUTANT_ROWS := $(shell awk -F'\t' 'NR == FNR { sub(/\#.*/, ""); split($$0, f, " "); \
  if (f[4] != "" && f[4] != "-") bench[f[1]] = f[4]; next } \
  $$1 ~ /^M[0-9]+$$/ && bench[$$2] == $$9 { print $$1, $$9 }' $(MUTANT_UNITS) $(MUTANT_TABLE) 2> /dev/null)
MUTANT_IDS := $(filter M%,$(MUTANT_ROWS))
MUTANT_BENCHES := $(sort $(filter-out M%,$(MUTANT_ROWS)))
EQUIV_DIR := $(BUILD_DIR)/equiv
mutants_script = $(VENV_BIN)/python dv/scripts/mutants.py --table $(MUTANT_TABLE) --build $(MUTANT_DIR) \
  --venv $(VENV) --sim $(SIM_DIR) --equiv $(EQUIV_DIR)

# a surviving row with a file in dv/equiv/ is proved equal to the unchanged design from reset
EQUIV_IDS := $(filter $(MUTANT_IDS),$(basename $(notdir $(wildcard dv/equiv/M*.eqy))))

.PHONY: mutants equiv $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-clean-,$(MUTANT_BENCHES))
.PHONY: $(addprefix equiv-,$(EQUIV_IDS))

mutants: $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-clean-,$(MUTANT_BENCHES)) \
         $(addprefix equiv-,$(EQUIV_IDS))
	@$(mutants_script) report

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%: | $(VENV_STAMP)
	@$(mutants_script) run $*

$(addprefix mutant-clean-,$(MUTANT_BENCHES)): mutant-clean-%: sim-% | $(VENV_STAMP)
	@$(mutants_script) baseline $*

equiv: $(addprefix equiv-,$(EQUIV_IDS))

# the proof reads the changed copy that the row's run left, and refuses an unchanged one;
# eqy starts its own make, which must not join this one's job server
$(addprefix equiv-,$(EQUIV_IDS)): equiv-%: mutant-%
	@mkdir -p $(EQUIV_DIR)
	@if diff -rq rtl $(MUTANT_DIR)/$*/rtl > /dev/null; then \
	  echo "equiv $*: the copy in $(MUTANT_DIR)/$* holds no change"; exit 1; fi
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout -k 30 900 \
	  eqy -f -j 2 -d $(EQUIV_DIR)/$* dv/equiv/$*.eqy > $(EQUIV_DIR)/$*.log 2>&1; \
	status=$$?; \
	grep -E 'DONE|Failed to prove|designs equivalent' $(EQUIV_DIR)/$*.log | sed 's/^EQY [0-9:]* //'; \
	if [ $$status -ne 0 ]; then echo "equiv $*: FAILED (exit $$status)"; exit 1; fi; \
	echo "equiv $*: proved"

# proofs at two phases; each property is also a concurrent assertion in rtl/sva/
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))

formal: $(addprefix formal-,$(FORMAL_JOBS))

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@sby -f -d $(FORMAL_DIR)/$* dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; \
	grep -E 'summary|DONE' $(FORMAL_DIR)/$*.log | sed 's/^SBY [0-9:]* //'; \
	if [ $$status -ne 0 ]; then echo "formal $*: FAILED (exit $$status)"; exit 1; fi; \
	echo "formal $*: proved"

# synthesis-tool lint of each shipped build
elab: $(addprefix elab-,$(BUILDS))
