# Spike is built outside the project, so its path is given on the command line
SPIKE ?= spike
CC := riscv64-unknown-elf-gcc
BUILD ?= ../../build/programs
CASES := ../tests/cases
PROGRAMS := memcpy list hash misalign atomic forward queue

CFLAGS := -march=rv64ima_zicsr -mabi=lp64 -O2 -nostdlib -static -mcmodel=medany \
          -ffreestanding -fno-tree-loop-distribute-patterns -Wall -Werror
# Zicclsm makes Spike perform misaligned accesses in hardware instead of trapping
ISA := rv64ima_zicsr_zicclsm
MEMORY := 0x80000000:0x100000

.PHONY: traces clean
.PRECIOUS: $(BUILD)/%.elf $(BUILD)/%.log

traces: $(PROGRAMS:%=$(CASES)/spike_%.trace)

$(BUILD)/%.elf: %.c start.S common.h link.ld
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -T link.ld -o $@ start.S $<

# Spike exits with the program's own result, so a failed self-check stops here
$(BUILD)/%.log: $(BUILD)/%.elf
	$(SPIKE) --isa=$(ISA) -m$(MEMORY) --log-commits --log=$@ $<

$(CASES)/spike_%.trace: $(BUILD)/%.log $(BUILD)/%.elf spike2trace.py
	python3 spike2trace.py $(BUILD)/$*.elf $< $@

clean:
	rm -rf $(BUILD)
