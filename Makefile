# Laval-LSU build and test entry points. The README lists the targets.

include tools/tools.mk

BUILD ?= build
JOBS ?= $(shell nproc)
FILELIST := rtl/lvl_top.f

# shipped builds: name and parameters
BUILDS := default t1 t2
PARAMS_default := -GTHREADS=4 -GLQ_ENTRIES=72 -GSQ_ENTRIES=48 -GMSHR_ENTRIES=16
PARAMS_t1 := -GTHREADS=1
PARAMS_t2 := -GTHREADS=2 -GLQ_ENTRIES=32 -GSQ_ENTRIES=16 -GMSHR_ENTRIES=4

# corners of the parameter space, linted and elaborated beside the shipped builds
CORNERS := small_t4 large_t2
PARAMS_small_t4 := -GTHREADS=4 -GLQ_ENTRIES=32 -GSQ_ENTRIES=16 -GMSHR_ENTRIES=4
PARAMS_large_t2 := -GTHREADS=2 -GLQ_ENTRIES=96 -GSQ_ENTRIES=64 -GMSHR_ENTRIES=16

.PHONY: all lint test elab coverage model synth pnr mutants mutant-equiv traces formal clean

all: lint test elab

lint:
	@set -e; $(foreach b,$(BUILDS) $(CORNERS),echo "lint $(b)"; \
	  $(call lint_verilator,$(FILELIST),lvl_top,$(PARAMS_$(b))); \
	  $(call lint_slang,$(FILELIST),lvl_top,$(PARAMS_$(b)));)

elab:
	@mkdir -p $(BUILD); set -e; $(foreach b,$(BUILDS) $(CORNERS),echo "elab $(b)"; \
	  $(call elab_chip,$(FILELIST),lvl_top,$(PARAMS_$(b))) > $(BUILD)/elab_$(b).log 2>&1 \
	  || { cat $(BUILD)/elab_$(b).log; exit 1; };)

test:
	@mkdir -p $(BUILD)/test
	python3 dv/run_tests.py --list dv/tests/tests.list --build $(BUILD)/test -j $(JOBS)

coverage:
	python3 dv/cov/run_cov.py --list dv/tests/tests.list --build $(BUILD)/cov -j $(JOBS)

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

# proofs at THREADS=2, SQ_ENTRIES=8 and LQ_ENTRIES=8, several at once
# A proof runs its base case and its induction step side by side, so half as
# many proofs as cores run at once, or the proofs pass their time limit.
FORMAL_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
formal:
	python3 formal/run_formal.py --build $(BUILD)/formal -j $(FORMAL_JOBS)

# units whose own tests pass; their rows of the mutation table run in CI
MUTANT_UNITS := alloc,amo,core_if,csr,dcache,dtlb,lq,mdp,miss,pf,pipes,ras,sq

MUTANT_TABLE := dv/mutants/mutants.tsv

mutants:
	python3 dv/mutants/run_mutants.py --table $(MUTANT_TABLE) --units $(MUTANT_UNITS) --build $(BUILD)/mutants -j $(JOBS)

# equivalence proof of one row, called by the mutants run
EQUIV_BUILD ?= $(BUILD)/mutants/equiv
mutant-equiv:
	python3 dv/mutants/prove_equiv.py --table $(MUTANT_TABLE) --row $(ROW) --build $(EQUIV_BUILD)

synth:
	$(MAKE) -C syn BUILD=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn -f pnr.mk BUILD=$(abspath $(BUILD))/pnr SYNTH_BUILD=$(abspath $(BUILD))/syn

traces:
	$(MAKE) -C dv/programs

clean:
	rm -rf $(BUILD)
