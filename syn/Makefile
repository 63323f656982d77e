include ../tools/tools.mk

BUILD ?= $(abspath ../build/syn)

.PHONY: all budgets

all:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/summary.txt $(BUILD)/cells.rpt
	cd .. && $(SYNTH_CMD) $(SYNTH_SCRIPT) $(BUILD) > $(BUILD)/synth.log 2>&1; status=$$?; \
	  grep -E '^(cells|flip-flops|macro) ' $(BUILD)/cells.rpt 2>/dev/null; cat $(BUILD)/summary.txt 2>/dev/null; \
	  [ $$status -eq 0 ] || { tail -5 $(BUILD)/synth.log; exit 1; }

# PORT BUDGETS
# The table of budgets in lvl_block.sdc is written anew from the netlist of
# the synthesis above, which must have run first.
budgets:
	test -f $(BUILD)/lvl_top_synth.v
	cd .. && $(call block_budgets,$(BUILD)/lvl_top_synth.v,$(BUILD)/budgets.txt) \
	  > $(BUILD)/budgets.log 2>&1 || { tail -5 $(BUILD)/budgets.log; exit 1; }
	head -7 $(BUILD)/budgets.txt
