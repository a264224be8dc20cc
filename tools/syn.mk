# Synthesis, timing and layout with gatesyn and laypnr

# Keep the including Makefile's default goal
syn_default_goal := $(.DEFAULT_GOAL)

SYN_BUILD = $(BUILD)/syn
PNR_BUILD = $(BUILD)/pnr
SYN_CONFIG := syn/config.mk
SYN_PLATFORM_ENV = $(SYN_BUILD)/platform.env
PNR_PLATFORM_ENV = $(PNR_BUILD)/platform.env
SYN_UNIT_PARAMS := SETS=256 NUM_SLICES=2
SYN_UNITS ?= apl_ingress apl_tagpipe apl_home apl_trk apl_data apl_mem apl_evict apl_stash apl_maint apl_regs apl_slice
LAYPNR ?= /usr/local/bin/laypnr

# Macro models, for lint only, and the macros that they stand for
SYN_MODELS = $(filter-out +% -%,$(shell sed 's://.*::' rtl/sim.f))
SYN_MACROS = $(basename $(notdir $(SYN_MODELS)))

# One synthesis run, with reset recovery left to layout before placement
SYN_RUN_WITH = SYN_ENV=$(abspath $(1)) \
	SYN_SDC="$(abspath syn/apl.sdc syn/apl_unplaced.sdc)" \
	SYN_MODELS="$(SYN_MODELS)" \
	tools/syn_run
SYN_RUN = $(call SYN_RUN_WITH,$(SYN_PLATFORM_ENV))

# The stock flow, kept apart from this make's own flags and variables
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(SYN_CONFIG))
SYN_FLOW_VARS := WC_LIB_FILES BC_LIB_FILES ADDITIONAL_LEFS TECH_LEF SC_LEF SET_RC_TCL RCX_RULES DONT_USE_CELLS \
	VERILOG_DEFINES VERILOG_TOP_PARAMS DESIGN_NAME RESULTS_DIR LOG_DIR

# A unit's own file list, beside the common one; the slice and top take the whole design
syn_lists = $(if $(filter apl_slice apl_llc,$(1)),rtl/apl_llc.f,rtl/common.f rtl/$(word 1,$(subst _, ,$(patsubst apl_%,%,$(1)))).f)

.PHONY: synth synth-unit synth-units pnr

# Read the platform's settings through the layout configuration
# Synthesis reads every macro that the RAM wrappers can tile, for any size.
# Layout reads the macros that the configuration lists, so a slice that
# needs another one stops at synthesis.
syn_read_flow = \
	mkdir -p $(@D); \
	echo "syn: platform settings from $(SYN_CONFIG)"; \
	test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set" >&2; exit 1; }; \
	$(SYN_FLOW) $(1) $(addprefix print-,$(SYN_FLOW_VARS)) | sed -n 's/^\([A-Z_]*\): *\(.*[^ ]\) *$$/\1="\2"/p' >$@.tmp; \
	for name in $(SYN_FLOW_VARS); do \
	  grep -q "^$$name=" $@.tmp || { echo "syn: the flow gave no $$name" >&2; rm -f $@.tmp; exit 1; }; \
	done; \
	mv $@.tmp $@

$(SYN_PLATFORM_ENV): $(SYN_CONFIG) rtl/sim.f tools/syn.mk
	@$(call syn_read_flow,APL_MACROS="$(SYN_MACROS)")

$(PNR_PLATFORM_ENV): $(SYN_CONFIG) tools/syn.mk
	@$(call syn_read_flow,)

# Full default design
synth: $(SYN_PLATFORM_ENV)
	$(SYN_RUN) apl_llc $(SYN_BUILD)/apl_llc "rtl/apl_llc.f" ""

# One unit at the test size, as in make synth-unit UNIT=apl_tagpipe
synth-unit: $(SYN_PLATFORM_ENV)
	@test -n "$(UNIT)" || { echo "synth-unit: name the unit, as in UNIT=apl_tagpipe" >&2; exit 2; }
	$(SYN_RUN) $(UNIT) $(SYN_BUILD)/unit/$(UNIT) "$(call syn_lists,$(UNIT))" "$(SYN_UNIT_PARAMS)"

# Every unit, then one table
synth-units: $(SYN_PLATFORM_ENV)
	@failed=""; \
	$(foreach unit,$(SYN_UNITS),$(SYN_RUN) $(unit) $(SYN_BUILD)/unit/$(unit) "$(call syn_lists,$(unit))" "$(SYN_UNIT_PARAMS)" || failed="$$failed $(unit)"; ) \
	python3 tools/syn_summary.py --table $(addprefix $(SYN_BUILD)/unit/,$(SYN_UNITS)) | tee $(SYN_BUILD)/units.txt; \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed" >&2; exit 1; fi

# One slice through synthesis, then the stock flow on laypnr
# A hook has laypnr keep the virtual port clock aligned with the clock tree.
pnr: $(PNR_PLATFORM_ENV)
	@source $(PNR_PLATFORM_ENV); \
	params=$$(echo $$VERILOG_TOP_PARAMS | xargs -n 2 | tr ' ' '=' | xargs); \
	status=0; \
	$(call SYN_RUN_WITH,$(PNR_PLATFORM_ENV)) $$DESIGN_NAME $(PNR_BUILD)/synth "rtl/apl_llc.f" "$$params" || status=$$?; \
	if [ $$status -eq 3 ]; then echo "pnr: synthesis misses setup, layout goes on and decides"; \
	elif [ $$status -ne 0 ]; then exit $$status; fi
	@set -o pipefail; source $(PNR_PLATFORM_ENV); \
	rm -rf $(PNR_BUILD)/flow; mkdir -p $(PNR_BUILD)/flow; \
	echo "pnr: stock flow on $$DESIGN_NAME, log in $(PNR_BUILD)/flow.log"; \
	cd $(PNR_BUILD)/flow && $(SYN_FLOW) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD))/synth/$$DESIGN_NAME.v \
	  OPENROAD_EXE=$(LAYPNR) \
	  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl) \
	  NUM_CORES=$$(nproc) \
	  finish 2>&1 | tee $(abspath $(PNR_BUILD))/flow.log | awk '/^(Running|\[ERROR)/ { print; fflush() }'
	@source $(PNR_PLATFORM_ENV); \
	echo "pnr: sign-off of the routed $$DESIGN_NAME"; \
	for corner in WC BC; do \
	  libs=WC_LIB_FILES; [ $$corner = BC ] && libs=BC_LIB_FILES; \
	  PNR_ODB=$(PNR_BUILD)/flow/$$RESULTS_DIR/6_final.odb \
	  PNR_SDC=$(PNR_BUILD)/flow/$$RESULTS_DIR/6_final.sdc \
	  PNR_OUT=$(PNR_BUILD) PNR_CORNER=$$corner PNR_LIBS="$${!libs}" \
	  SET_RC_TCL=$$SET_RC_TCL RCX_RULES=$$RCX_RULES \
	    $(LAYPNR) -exit tools/pnr_signoff.tcl >$(PNR_BUILD)/signoff_$$corner.log 2>&1 || \
	    { echo "pnr: sign-off at $$corner could not run, see $(PNR_BUILD)/signoff_$$corner.log" >&2; exit 1; }; \
	done; \
	cat $(PNR_BUILD)/signoff_WC.rpt $(PNR_BUILD)/signoff_BC.rpt >$(PNR_BUILD)/signoff.rpt; \
	python3 tools/pnr_check.py $(PNR_BUILD)/flow/$$LOG_DIR $(PNR_BUILD)/signoff.rpt

.DEFAULT_GOAL := $(syn_default_goal)
