# SIMULATION
# The runner fills in {files}, {top}, {seed}, {cache} and {dut}. Every seed
# of one testbench reuses the compiled design kept in {cache}.
SIM_BUILD = poppy sim --lint-only -f {files} --top {top}
SIM_RUN = poppy sim -f {files} --top {top} --seed {seed} --cache {cache} --threads 1 \
	--build-threads 1 --stop-after-errors 10
SIM_RANDOM_STATE = --two-state=random:{seed} --two-state-module {dut} --two-state-fast
# A mutant run ends at its first error, which is all that a kill needs.
MUTANT_SIM_RUN = $(subst --stop-after-errors 10,--stop-after-errors 1,$(SIM_RUN))
SIM_VERSION = poppy --version

# ELABORATION LINT
ELAB_LINT = gatesyn lint --rules chip --no-latches
ELAB_TRUSTED = --ours
ELAB_BLACKBOX = --blackbox

# SYNTHESIS
SYN = gatesyn
SYN_SCRIPT = tools/synth.sh
SYN_SUMMARY = python3 tools/synth_summary.py
SYN_VERSION = gatesyn --version

# PLACE AND ROUTE
# The stock flow runs the router in place of OpenROAD, on the netlist of synthesis.
PNR = laypnr
PNR_EXE = $(shell command -v laypnr)
PNR_VERSION = laypnr -version

# EQUIVALENCE
EQUIV = eqcheck
EQUIV_SCRIPT = tools/equiv.sh
EQUIV_VERSION = eqcheck --version

# GATE-LEVEL SIMULATION
# Netlists run with the kit's cell models, their specify blocks off.
GATE_NO_TIMING = -nospecify
