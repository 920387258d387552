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
TEST_BENCHES := $(ALL_BENCHES)
endif

# file lists (.f) and single sources
source_args = $(foreach f,$(1),$(if $(filter %.f,$(f)),-f $(f),$(f)))

# the test module's own folder and the shared models are importable
bench_pythonpath = $(ROOT)/$(patsubst %/,%,$(dir $($(1)_TEST))):$(ROOT)/dv/lib:$(ROOT)/dv/model

.PHONY: ci lint test elab venv check-tools
.PHONY: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b) elab-$(b))
.PHONY: $(addprefix sim-,$(BENCHES)) $(addprefix pytest-,$(PYTEST_BENCHES))

ci: lint test elab

include tools/tools.mk

# python environment
venv: $(VENV_STAMP)

$(VENV_STAMP): dv/requirements.txt
	@$(HOST_PYTHON) -c 'import sys; sys.exit(sys.version_info[:2] < (3, 11))' || \
	  { echo "error: $(HOST_PYTHON) is older than Python 3.11"; exit 1; }
	rm -rf $(VENV)
	$(HOST_PYTHON) -m venv $(VENV)
	$(VENV_BIN)/python -m pip install --disable-pip-version-check --no-input --quiet -r dv/requirements.txt
	$(VENV_BIN)/python -m pip freeze > $@

check-tools:
	@for tool in verilator slang $(HOST_PYTHON); do \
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
test: $(addprefix sim-,$(filter $(BENCHES),$(TEST_BENCHES))) \
      $(addprefix pytest-,$(filter $(PYTEST_BENCHES),$(TEST_BENCHES)))
	@$(VENV_BIN)/python dv/scripts/check_results.py --sim-dir $(SIM_DIR) --known $(KNOWN_FAILURES) \
	  --summary $(SIM_DIR)/summary.txt $(TEST_BENCHES)

$(addprefix pytest-,$(PYTEST_BENCHES)): pytest-%: | $(VENV_STAMP)
	@rm -rf $(SIM_DIR)/$* && mkdir -p $(SIM_DIR)/$*
	@cd $(SIM_DIR)/$* && PYTHONPATH=$(ROOT)/$($*_DIR) timeout -k 30 $(or $($*_TIMEOUT),$(BENCH_TIMEOUT)) \
	  $(VENV_BIN)/python -m pytest -q -p no:cacheprovider \
	  --junitxml=results.xml $(ROOT)/$($*_DIR) > pytest.log 2>&1; \
	  echo "$*: pytest exit $$?"

# synthesis-tool lint of each shipped build
elab: $(addprefix elab-,$(BUILDS))
