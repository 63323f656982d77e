# BLOCKS is cleared because the flow reads a BLOCKS from the command line as
# its list of hard macros, and would look for their abstracts. The flow runs
# its steps one at a time (-j1), also where several blocks run side by side.
FLOW_MAKE = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(BUILD) BLOCKS=

# BLOCK SYNTHESIS
# $(1) block, $(2) netlist, $(3) folder of the synthesis stages kept for the
# equivalence check. SYNTH_NETLIST_FILES is cleared here, or the flow's
# synthesis would only copy the netlist of an earlier run. The run record
# gives the sums of the files that it read.
define block_synth
$(FLOW_MAKE) BLOCK=$(1) SYNTH_NETLIST_FILES= SYNTH_GATESYN_STAGES=$(3) YOSYS_EXE=$(SYNTH_CMD) RUN_RECORD=1 RUN_YOSYS_ARGS="--orfs -o $(2)" run-yosys
endef

# $(1) block, $(2) reference netlist for the equivalence check
define block_reference
$(FLOW_MAKE) BLOCK=$(1) SYNTH_NETLIST_FILES= YOSYS_EXE=$(SYNTH_CMD) RUN_YOSYS_ARGS="--orfs -ref $(2)" run-yosys
endef

# $(1) block folder with the reference, $(2) the flow's reports of the block
define block_rtl
python3 $(ROOT_DIR)/tools/block_rtl.py $(1)/reference.v.found $(2)/1_2_yosys.run.json $(ROOT_DIR) $(1)/rtl.sha256
endef

# LAYOUT
# $(1) block, $(2) netlist
define block_layout
$(FLOW_MAKE) BLOCK=$(1) SYNTH_NETLIST_FILES=$(2) OPENROAD_EXE=$(PNR_EXE) finish
endef

# $(1) block, $(2) script run on the flow's variables
define block_script
$(FLOW_MAKE) BLOCK=$(1) OPENROAD_EXE=$(PNR_EXE) RUN_SCRIPT=$(2) run
endef

# $(1) block, $(2) variable of the flow, printed alone
define flow_variable
$$($(FLOW_MAKE) -s BLOCK=$(1) print-$(2) | sed 's/^$(2): //')
endef

# EQUIVALENCE
# tools/block_eq.sh FOLDER REFERENCE NETLIST STAGES TOP LIBERTY...
BLOCK_EQ := $(ROOT_DIR)/tools/block_eq.sh

# NETLIST SIMULATION
# The kit's cell models run without their timing, from X.
GL_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_SIM_OPTS := -nospecify
