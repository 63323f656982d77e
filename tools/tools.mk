# Tool commands of the flow. Every other file names the steps, not the tools.

SIM_CMD := tools/sim.sh
SYNTH_SCRIPT := tools/synth.tcl
VERILATOR := verilator
SLANG := slang
ELAB_CMD := gatesyn lint --rules chip --no-latches
SYNTH_CMD := gatesyn
EQ_CMD := eqcheck
PNR_EXE := /usr/local/bin/laypnr

# lint and elaboration of one build: $(1) file list, $(2) top, $(3) parameters
define lint_verilator
$(VERILATOR) --lint-only -Wall -Irtl $(3) --top-module $(2) -f $(1) dv/lint/waivers.vlt
endef

define lint_slang
$(SLANG) --quiet -Wincomplete-return -Wmisleading-indentation -Werror -Irtl $(3) --top $(2) -f $(1)
endef

define elab_chip
$(ELAB_CMD) --top $(2) $(3) -f $(1)
endef

# port budgets of the blocks from the top-level netlist: $(1) netlist, $(2) report
define block_budgets
BUDGET_NETLIST=$(1) BUDGET_REPORT=$(2) $(PNR_EXE) -no_splash -exit syn/block_budgets.tcl
endef

# TOOL CHECK
# The simulator, synthesis, equivalence and layout tools are not packaged, so a
# missing one stops the run here with its name. The proofs need a Yosys with
# read_slang, which Debian's package lacks.
TOOLS_OPEN := verilator verilator_coverage slang yosys sby bitwuzla
TOOLS_CLOSED := poppy gatesyn eqcheck

saved_goal := $(.DEFAULT_GOAL)

.PHONY: check-tools
check-tools:
	@missing=""; for tool in $(TOOLS_OPEN) $(TOOLS_CLOSED); do \
	  command -v $$tool >/dev/null || missing="$$missing $$tool"; done; \
	[ -z "$$missing" ] || { echo "missing tools:$$missing"; exit 1; }; \
	test -x $(PNR_EXE) || { echo "missing tool: $(PNR_EXE)"; exit 1; }; \
	yosys -h read_slang 2>&1 | grep -q '^ *read_slang \[' || { echo "yosys has no read_slang"; exit 1; }

.DEFAULT_GOAL := $(saved_goal)
