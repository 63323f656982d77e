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
$(SLANG) --quiet -Irtl $(3) --top $(2) -f $(1)
endef

define elab_chip
$(ELAB_CMD) --top $(2) $(3) -f $(1)
endef
