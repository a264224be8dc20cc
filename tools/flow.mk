# Team tool commands

# Simulator under cocotb
SIM_COCOTB := tools/sim_cocotb

# Synthesis lint
# Refuses latches, combinational loops, and undriven or multiply driven nets.
# Macro models are read as trusted black boxes, named after their files.
# $(call SYN_LINT,top,parameters,defines,file lists,macro models,report stem)
SYNTH ?= gatesyn
SYN_LINT = $(SYNTH) --run-record $(6).json lint \
	--top $(1) \
	--rules chip \
	--no-latches \
	--portable \
	$(foreach model,$(5),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
	$(addprefix -G,$(2)) \
	$(addprefix -D,$(3)) \
	$(addprefix -f ,$(4)) \
	2>&1 | tee $(6).log
