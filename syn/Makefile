include ../tools/tools.mk

BUILD ?= $(abspath ../build/syn)

all:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/summary.txt $(BUILD)/cells.rpt
	cd .. && $(SYNTH_CMD) $(SYNTH_SCRIPT) $(BUILD) > $(BUILD)/synth.log 2>&1; status=$$?; \
	  grep -E '^(cells|flip-flops|macro) ' $(BUILD)/cells.rpt 2>/dev/null; cat $(BUILD)/summary.txt 2>/dev/null; \
	  [ $$status -eq 0 ] || { tail -5 $(BUILD)/synth.log; exit 1; }
