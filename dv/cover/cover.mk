# Line, branch and cover point coverage

.PHONY: coverage

VERILATOR_COVERAGE ?= verilator_coverage
COVER_JOBS ?= 4
COVER_BUILD := $(BUILD)/coverage

# Suites run on Verilator for coverage, longest first, with one suite of each
# top-level build at the head so that both models compile at once. The
# reduced suites are there for the figures of the reduced build, errors for
# the AXI errors of slice 1, errors_reduced for the error count of the
# reduced build at its limit, atomics and atomics_reduced for the atomic
# unit and the atomic cover points, and stray_answers for the answers that
# the slice drops and the error log counts. The random and model-check suites are
# left out, because each would add more time than CI has to spare.
COVER_SUITES := \
	errors \
	errors_reduced \
	atomics \
	atomics_reduced \
	evictions \
	evictions_reduced \
	stray_answers \
	mem \
	tagpipe_noecc \
	flush \
	flush_reduced \
	fifo \
	integrity \
	integrity_reduced \
	transitions \
	transitions_reduced \
	quota \
	reset \
	counters \
	counters_reduced \
	registers \
	registers_reduced

# Run the suites, then report even when a test failed, so that the figures
# are seen, and fail if either step did
coverage:
	@for tool in $(VERILATOR) $(VERILATOR_COVERAGE); do \
		command -v $$tool >/dev/null || { echo "coverage: $$tool is not on PATH" >&2; exit 1; }; \
	done
	@echo "coverage: running $(words $(COVER_SUITES)) suites on Verilator"
	+@status=0; \
	$(PYTHON) dv/run_tests.py --build $(COVER_BUILD) --verilator -j $(COVER_JOBS) $(COVER_SUITES) || status=1; \
	$(PYTHON) dv/cover/report.py --runs $(COVER_BUILD)/verilator --out $(COVER_BUILD) $(COVER_SUITES) || status=1; \
	exit $$status
