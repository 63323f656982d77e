SYN_DIR := $(abspath .)
ROOT_DIR := $(abspath ..)
BUILD ?= $(ROOT_DIR)/build/pnr
SYNTH_BUILD ?= $(ROOT_DIR)/build/syn

include $(ROOT_DIR)/tools/tools.mk
include $(ROOT_DIR)/tools/pnr.mk

# Small blocks come first, so that a broken flow shows early.
BLOCKS ?= core_if share_ctrl csr ld_pipe1 ld_pipe0 alloc st_pipe ras amo pf dcache miss mdp dtlb sq lq

# Blocks laid out side by side, each on the config's NUM_CORES threads.
PNR_JOBS ?= 1

.PHONY: all layout blocks $(BLOCKS) summary netlist netlist-test netlist-reset

all:
	$(MAKE) -f pnr.mk -k -j $(PNR_JOBS) -O blocks; status=$$?; \
	  $(MAKE) -f pnr.mk netlist || status=1; \
	  $(MAKE) -f pnr.mk summary || status=1; exit $$status

# the blocks alone, with their figures
layout:
	$(MAKE) -f pnr.mk -k -j $(PNR_JOBS) -O blocks; status=$$?; \
	  $(MAKE) -f pnr.mk summary || status=1; exit $$status

blocks: $(BLOCKS)

summary:
	python3 block_summary.py $(foreach block,$(BLOCKS),$(BUILD)/blocks/$(block))

# ONE BLOCK
# Each step logs to the block's folder. The block's earlier results are
# removed first, so that a failed step leaves no old figures behind. The RTL
# record (rtl.sha256) lists the files of the modules that the block's
# reference elaborated, and their includes, with the sums that synthesis read.
$(BLOCKS):
	@echo "block $@"
	@dir=$(BUILD)/blocks/$@; size=$(call flow_variable,$@,FLOW_VARIANT); \
	  rm -rf $$dir $(foreach part,logs objects reports results,$(BUILD)/$(part)/asap7/$@); \
	  mkdir -p $$dir; set -e; \
	  $(call block_synth,$@,$$dir/netlist.v,$$dir/stages) > $$dir/synth.log 2>&1; \
	  $(call block_reference,$@,$$dir/reference.v) > $$dir/reference.log 2>&1; \
	  $(call block_rtl,$$dir,$(BUILD)/reports/asap7/$@/$$size); \
	  $(call block_layout,$@,$$dir/netlist.v) > $$dir/layout.log 2>&1 \
	    || { tail -20 $$dir/layout.log; exit 1; }; \
	  $(call block_script,$@,$(SYN_DIR)/block_report.tcl) > $$dir/report.log 2>&1; \
	  cp $(BUILD)/reports/asap7/$@/$$size/block_figures.txt $$dir/figures.txt; \
	  $(BLOCK_EQ) $$dir/eq $$dir/reference.v $(BUILD)/results/asap7/$@/$$size/6_final.v $$dir/stages \
	    $(call flow_variable,$@,DESIGN_NAME) $(call flow_variable,$@,WC_LIB_FILES)

# FULL NETLIST
# The netlist of the default build from the synthesis target runs one
# top-level test, and a reset from X that must leave every control output
# known. The synthesis target fails while its estimate misses the clock, but
# its netlist is written first and is still simulated.
netlist: netlist-test netlist-reset

$(SYNTH_BUILD)/lvl_top_synth.v: $(wildcard $(ROOT_DIR)/rtl/*.v $(ROOT_DIR)/rtl/*.vh $(ROOT_DIR)/rtl/ram/*.v)
	rm -f $@
	$(MAKE) -f Makefile BUILD=$(SYNTH_BUILD) || test -f $@

NETLIST := $(SYNTH_BUILD)/lvl_top_synth.v
NETLIST_DIR := $(BUILD)/netlist

$(NETLIST_DIR)/netlist.f: $(NETLIST)
	mkdir -p $(NETLIST_DIR)
	{ echo "+incdir+rtl"; echo "$(NETLIST)"; \
	  for file in $(GL_CELL_MODELS) $(wildcard $(ROOT_DIR)/rtl/ram/*.v); do echo $$file; done; } > $@

netlist-test: $(NETLIST_DIR)/netlist.f
	cd $(ROOT_DIR) && $(SIM_CMD) -f $< -f dv/tb/tb.f --top tb --seed 1 +define+LVL_NETLIST $(GL_SIM_OPTS) \
	  +test=rnd_basic +ops=200 > $(NETLIST_DIR)/test.log 2>&1 \
	  || { grep -m 10 -E "ERROR|FATAL|Error" $(NETLIST_DIR)/test.log; exit 1; }
	@grep -m 1 "TEST PASSED" $(NETLIST_DIR)/test.log

netlist-reset: $(NETLIST_DIR)/netlist.f
	cd $(ROOT_DIR) && $(SIM_CMD) -f $< dv/gl/lvl_reset_x_tb.sv --top lvl_reset_x_tb $(GL_SIM_OPTS) \
	  > $(NETLIST_DIR)/reset.log 2>&1 || { grep -A1 -E "ERROR|FATAL" $(NETLIST_DIR)/reset.log; exit 1; }
	@grep -m 1 "every control output known" $(NETLIST_DIR)/reset.log
