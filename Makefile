# Appleby-LLC

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

BUILD ?= build
PYTHON ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,python3)
VERILATOR ?= verilator
SLANG ?= slang

# Simulator and synthesis commands
include tools/flow.mk
include dv/mutants/mutants.mk
include dv/cover/cover.mk

# Synthesis, timing and layout
include tools/syn.mk

TOP := apl_llc
RTL_LIST := rtl/apl_llc.f
SIM_LIST := rtl/sim.f
SIM_MODELS := $(filter-out +% -%,$(shell sed 's://.*::' $(SIM_LIST)))
CHECKERS := $(sort $(wildcard dv/checkers/*_chk.sv)) $(wildcard dv/checkers/apl_binds.sv)
VERILATOR_WAIVERS := rtl/lint.vlt
SLANG_WAIVERS := rtl/lint_slang.f

# Synthesis tiles the RAM macros, simulation uses behavioral arrays
SYNTH_DEFINES := APL_SYNTH_MACROS

# Shipped builds and their top-level parameters
BUILDS := default reduced
PARAMS_default :=
PARAMS_reduced := STASH_EN=0 ECC_EN=0 QUOTA_EN=0 AMO_EN=0

# Verilator takes minutes on all eight slices, so the behavioral RAMs, which
# differ only inside the RAM wrappers, are linted on one slice
SLICE := apl_slice

LINT_BUILDS := $(addprefix lint-,$(BUILDS))
ELAB_BUILDS := $(addprefix elab-,$(BUILDS))
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall $(VERILATOR_WAIVERS) -f $(RTL_LIST) -f $(SIM_LIST)
SLANG_LINT = $(SLANG) --top $(TOP) -Wextra -Werror $(addprefix -G ,$(PARAMS_$*)) \
	-f $(SLANG_WAIVERS) -f $(RTL_LIST) -f $(SIM_LIST) $(CHECKERS)

.PHONY: all lint lint-waivers $(LINT_BUILDS) lint-slice test test-long elab $(ELAB_BUILDS) formal model clean

all: lint test elab

lint: lint-waivers $(LINT_BUILDS) lint-slice

# Refuse a waiver without a reason
lint-waivers:
	@bare=$$(grep -HnvE '^[[:space:]]*(//.*|`verilator_config)?$$' $(VERILATOR_WAIVERS) $(SLANG_WAIVERS) | grep -v '//' || true); \
	if [ -n "$$bare" ]; then echo "$$bare"; echo "lint: these waivers give no reason" >&2; exit 1; fi

$(LINT_BUILDS): lint-%: lint-waivers
	@echo "lint: Verilator, $* build with checkers, RAM macros"
	$(VERILATOR_LINT) $(CHECKERS) --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) \
		$(addprefix +define+,$(SYNTH_DEFINES))
	@echo "lint: slang, $* build with checkers, RAM macros"
	$(SLANG_LINT) $(addprefix +define+,$(SYNTH_DEFINES))
	@echo "lint: slang, $* build with checkers, behavioral RAMs"
	$(SLANG_LINT)

# Verilator keeps one synchronous use of each reset net and drops the net's
# SYNCASYNCNET warning when that use is waived, so the waiver for the
# checkers could hide a synchronous use of rst_n in the design. This run
# reads no checkers, so it still finds one.
lint-slice: lint-waivers
	@echo "lint: Verilator, one slice without checkers, behavioral RAMs"
	$(VERILATOR_LINT) --top-module $(SLICE)

# Leave the longest suites to make test-long on a machine of fewer than four
# cores, so that the CI targets end well within two hours there, and start
# them first elsewhere, so that they do not end the run. The runner takes the
# name of a split suite for all of its pieces.
LONG_SUITES := random random_reduced random_faults random_faults_reduced model_cases model_cases_reduced \
	perf isolation stash_grid
CORES := $(shell nproc)
TEST_EXCLUDE := $(if $(filter 1 2 3,$(CORES)),$(LONG_SUITES))

# The runners take make's jobserver, so their recipes are marked with +
test:
	@echo "test: placement check of the reference model"
	$(PYTHON) dv/units/model/test_placement.py
	+$(PYTHON) dv/run_tests.py --build $(BUILD)/test --wrapper $(SIM_COCOTB) \
		$(if $(TEST_EXCLUDE),--exclude $(TEST_EXCLUDE),--first $(LONG_SUITES))

test-long:
	+$(PYTHON) dv/run_tests.py --build $(BUILD)/test-long --wrapper $(SIM_COCOTB) $(LONG_SUITES)

elab: $(ELAB_BUILDS)

$(ELAB_BUILDS): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: synthesis lint, $* build"
	$(call SYN_LINT,$(TOP),$(PARAMS_$*),$(SYNTH_DEFINES),$(RTL_LIST),$(SIM_MODELS),$(BUILD)/elab/$*)

# Formal proofs at small sizes, FORMAL_JOBS of them at once
FORMAL_JOBS ?= 3

formal:
	+$(PYTHON) dv/formal/run --build $(BUILD)/formal -j $(FORMAL_JOBS)

# Murphi models, outside CI
model:
	model/run

clean:
	rm -rf $(BUILD)
