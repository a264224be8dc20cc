# Line, branch and cover point coverage

.PHONY: coverage

VERILATOR_COVERAGE ?= verilator_coverage
COVER_JOBS ?= 4
COVER_BUILD := $(BUILD)/coverage

# Suites run on Verilator for coverage, with one suite of each top-level
# build at the head so that both models compile at once. Together they reach
# every line, branch and cover point that all of the top-level, tag pipeline,
# memory and tracker suites reach, in about a third of their time.
COVER_SUITES := \
	evictions \
	integrity_reduced \
	mem \
	tagpipe_noecc \
	flush \
	integrity \
	transitions \
	quota \
	reset \
	counters \
	registers

# Run the suites, then report even when a test failed, so that the figures
# are seen, and fail if either step did
coverage:
	@for tool in $(VERILATOR) $(VERILATOR_COVERAGE); do \
		command -v $$tool >/dev/null || { echo "coverage: $$tool is not on PATH" >&2; exit 1; }; \
	done
	@echo "coverage: running $(words $(COVER_SUITES)) suites on Verilator"
	@status=0; \
	$(PYTHON) dv/run_tests.py --build $(COVER_BUILD) --verilator -j $(COVER_JOBS) $(COVER_SUITES) || status=1; \
	$(PYTHON) dv/cover/report.py --runs $(COVER_BUILD)/verilator --out $(COVER_BUILD) $(COVER_SUITES) || status=1; \
	exit $$status
