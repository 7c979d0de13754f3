# Commands of the team's own tools; other files name only the step.
# Simulator: poppy. Synthesis and elaboration checks: gatesyn. Router: laypnr. Equivalence: eqcheck.

SIM_CMD ?= poppy sim -f {flist} --top {top} --seed {seed} {plusargs}
# added once for each design module of the bench, whose registers and memories start from values drawn from the seed
SIM_RANDOM_START ?= --two-state=random:{seed} --two-state-module {dut}
SIM_ELAB_CMD ?= poppy elab -f {flist} --top {top}
# start of the simulator's line for an error raised in the source, such as a failed assertion, after which it runs on
SIM_ERROR_LINE ?= ^(ERROR|FATAL): [^ ]+:[0-9]+:

ELAB_CMD = gatesyn lint --rules chip --no-latches --check-all
SRAM_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

tool-versions:
	@poppy --version
	@gatesyn --version
	@laypnr -version
	@eqcheck --version
