# Line, branch and cover point coverage

.PHONY: coverage

VERILATOR_COVERAGE ?= verilator_coverage
COVER_JOBS ?= 4
COVER_BUILD := $(BUILD)/coverage

# Suites run on Verilator for coverage, longest first, with one suite of each
# top-level build at the head so that both models compile at once. The
# longest suites (random traffic, the model-check cases and the measured
# targets) stay out to keep the run near fifteen minutes, and the reduced
# build runs the suites that reach its own paths.
COVER_SUITES := \
	stash \
	stash_reduced \
	mem \
	tagpipe \
	tagpipe_noecc \
	trk \
	evictions \
	transitions \
	races \
	integrity \
	flush \
	quota \
	counters \
	errors \
	registers \
	reset \
	evictions_reduced \
	transitions_reduced \
	errors_reduced \
	integrity_reduced \
	registers_reduced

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
