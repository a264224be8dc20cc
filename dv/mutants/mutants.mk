# Mutation check

.PHONY: mutants

# Plant each row of the CI units in a copy of the RTL and run its test
mutants:
	+$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --wrapper $(SIM_COCOTB)
