# Laval-LSU

Laval-LSU is the load-store unit and 32 KiB L1 data cache of a four-thread
SMT, out-of-order RV64 core with total store order (Ztso). It is written in
Verilog-2005 and ships with its testbench, specification and protocol models.

```
              dispatch / issue / commit / flush / turn           results, wakeup, squash
                              |                                          ^
                      +-------v------------------------------------------+-------+
                      |                      lvl_core_if                          |
                      +---+-----------+-------------+-----------+-------------+---+
                          |           |             |           |             |
                   +------v---+ +-----v------+ +----v-----+ +---v-------+ +---v------+
                   | lvl_alloc| | lvl_ld_pipe| |lvl_ld_pipe| |lvl_st_pipe| | lvl_amo  |
                   | share_ctl| |   pipe 0   | |  pipe 1   | | SA0..SA2  | | LR/SC,AMO|
                   +----+-----+ +--+--+--+---+ +-+--+--+---+ +--+--+-----+ | MMIO     |
                        |          |  |  |       |  |  |        |  |       +----+-----+
        +---------------v--+   +---v--v--v-------v--v--v--------v--v---+        |
        | lvl_lq  (age     |<->| lvl_dtlb (48 entries, 3 ports) ----------> walker
        | matrix, checks,  |   +---------------------------------------+        |
        | squash, picker)  |<->| lvl_sq  (partitions, forwarding CAM,  |<-------+
        +--------+---------+   |          drain D0..W, line locks)     |
                 |             +------------------+--------------------+
                 |  lvl_mdp                       |
                 |                     +----------v-----------+
                 +-------------------->| lvl_bank_arb         |
                                       | lvl_dcache (8 banks x|
                                       | 2 halves, 3 tag      |
                                       | copies, MESI, PLRU)  |
                                       +----------+-----------+
                                                  |
                                       +----------v-----------+
   load pipes' training records        | lvl_miss (MSHRs, fill,|----> L2 request
          |                            | writeback, probes)    |<---- L2 response, probe
   +------v----------+  prefetch lines | miss pipe, prefetch   |
   | lvl_pf (stride, |---------------->| source last)          |
   | next line)      |                 +-----------------------+
   +-----------------+
```

## Features

- Four hardware threads (THREADS = 1, 2 or 4), TSO for every thread.
- Two load pipes and one store-address pipe, load-to-use of 4 cycles on a hit,
  with or without store forwarding.
- 72-entry shared load queue with an age matrix, store-address and snoop
  ordering checks and per-thread squash requests.
- 48-entry store queue split evenly among the active threads, same-thread
  forwarding with youngest-older select, in-order drain per thread with
  coalescing of same-line stores.
- Interval controller for per-thread load queue caps with a guaranteed eight
  entries per active thread.
- Store-set dependence predictor tagged by thread.
- 48-entry fully associative DTLB, Sv39 and Sv48, 4 KiB, 2 MiB and 1 GiB pages.
- 32 KiB 8-way VIPT L1D, eight banks of two 32-bit halves, three tag copies.
- 16 MSHRs with secondary-miss merging across threads, a four-entry writeback
  buffer and probe handling on credited L2 channels with 256-bit beats.
- LR/SC, AMOs at the L1D under a line lock, FENCE, MMIO at the
  non-speculative turn, misaligned loads and stores including page crossings.
- Per-thread stride and next-line prefetch into the MSHRs, off at reset: an
  eight-entry stride table per thread trained once per load, targets kept in
  the training access's page and out of MMIO space, a four-line request queue
  per thread, and a lowest-priority miss-pipe source that drops whatever it
  cannot have at once and keeps PF_CTRL's reserve of MSHRs for demand.

## Release

This tree is release 1.0 of the LSU, and its RTL is that of commit
587b8d2. Later commits change only documents, tests, checkers, proofs and
scripts. The default build has 4 threads, 72 LQ entries, 48 SQ entries and
16 MSHRs, the parameters of `lvl_top`. The release was declared because all
of the following hold:

- every target of the results table below is met, with the figure and the
  make target that measured it;
- all 14 blocks meet the block criteria of `make pnr`: they are routed with
  no DRC violation and no negative setup or hold slack at WC and BC, each
  routed netlist is proved equal to its RTL, and the RTL record of every
  block matches 587b8d2. The synthesized netlist of the default build
  passes both netlist checks;
- `make formal` proves all five properties unbounded, and the coverage and
  mutation figures meet their targets;
- the known issues list no data corruption and no hang. They hold one
  reach check that falls short in the Verilator build of `make coverage`
  only (rv_fwd_drain_window, whose values all pass) and one test weakness
  (rule-removal probe P27, which the ports do not reach);
- every feature listed above is built and tested, and the parameter sweeps
  of the test list cover THREADS 1, 2 and 4, 32 to 96 LQ entries, 16 to 64
  SQ entries and 4 to 16 MSHRs.

The blocks were laid out in five calls of the layout target while other
units were still changing, not in one call of `make pnr` at 587b8d2. The
RTL record ties each layout to that commit (Physical design).

## Layout

| folder | contents |
|---|---|
| rtl/ | the RTL, the shared definitions and the file list `lvl_top.f` |
| include/ | the register header for software |
| doc/ | interface specification, architecture, protocol note, design review |
| dv/ | testbench, reference model, unit testbenches, test lists, mutation table |
| model/ | Murphi models of the L1/L2 protocol and of the miss and probe pipeline |
| syn/ | constraints, the synthesis make file and the block layout flow |
| tools/ | the commands of the tools that run each step |

## Use

| command | what it does |
|---|---|
| `make test` | the self-checking unit and top-level tests, ending with `N passed, N failed` |
| `make lint` | lint of each shipped build and of two corner builds |
| `make elab` | elaboration with the chip rules: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutation table against its tests |
| `make coverage` | line, branch and cover-point coverage of the RTL over the test list, in Verilator |
| `make formal` | the formal proofs, ending with `N passed, N failed` |
| `make model` | the protocol models (outside CI) |
| `make synth` | synthesis and timing of the default build (outside CI) |
| `make pnr` | layout of each block, equivalence of each routed netlist, and the netlist checks (outside CI) |

CI runs `bash .ci/run`, which checks the tools with `make check-tools` and
then runs three rounds: `make formal` with `make lint` and `make elab` beside
it at the lowest priority (`nice -n 19`), then `make test` and
`make coverage` side by side, then `make mutants` alone. Each target writes
its own log, and the logs are printed whole, one after the other, at the
end. The proofs and the mutants' tests stop at a wall-clock limit, so
neither shares the machine with the compiles of the test and coverage
builds, which once slowed the proofs past their limit. `make formal` runs
half as many proofs at once as there are cores, because each proof runs its
base case and its induction step side by side. A target that exits non-zero or ends without writing its
status fails the run, and so does `make test` or `make coverage` unless its
last line reads `N passed, 0 failed`.
The CI run of the release tree took 1,543 s on eight cores with a warm
compiler cache: the proofs, lint and elaboration 190 s, test and coverage
1,146 s more, and the mutants 207 s. With a cold cache the coverage builds
compile for about 55 processor minutes, and the same run took about 39
minutes, past the half-hour aim.
The tools that run each step are named in `tools/README.rst`.

## Results

Figures from `make test` (seed 1, THREADS=1 unless the row says otherwise),
`make mutants`, `make synth` and `make pnr`. The test names are those of `dv/tests/tests.list`.

| figure | target | measured | make target (test) |
|---|---|---|---|
| loads and stores per cycle, one thread, L1-resident, 20,000 cycles, 8-byte stores | 1.7 and 0.8 | 1.875 and 0.938 | `make test` (tgt_ld_st_bw) |
| the same with 4-byte stores | 1.7 and 0.8 | 1.875 and 0.938 | `make test` (tgt_ld_st_bw) |
| the same with a mix of 1-, 2-, 4- and 8-byte stores | 1.7 and 0.8 | 1.728 and 0.864 | `make test` (tgt_ld_st_bw) |
| line fills per cycle, 40-cycle L2, independent load misses | 0.35 | 0.362 | `make test` (tgt_fill_bw) |
| loads and stores per cycle with 4-byte stores among the loaded words | 1.7 and 0.8 | 1.872 and 0.936 | `make test` (dir_dr9) |
| line fills per cycle, misses mixed with hits | 0.35 | 0.362 | `make test` (dir_dr10) |
| load-to-use on a hit, with and without forwarding | 4 cycles | 4 cycles | `make test` (dir_dr8) |
| hit threads' load throughput beside a pointer chase, share of the idle case, threads 0, 1, 2 (THREADS=4) | 0.85 | 0.963, 0.960, 0.955 | `make test` (tgt_fair) |
| longest wait for an LQ entry, same run | 2,048 cycles | 207 cycles | `make test` (tgt_fair) |
| longest wait for an LQ entry, four miss streams | 2,048 cycles | 71 cycles | `make test` (tgt_fair_miss) |
| formal proofs decided within 480 s each | all 5 | 5 proved (own-thread forwarding, store order with drain frees and unique writes, LQ frees and counts, LQ allocation bound, MSHR uniqueness) | `make formal` |
| line and branch coverage of `rtl/`, cover points hit | 90%, 90%, every one | 99.3% (3,629 of 3,653), 99.2% (1,256 of 1,266), 79 of 79 | `make coverage` |
| mutation table of 30 rows: killed, proved equivalent, waived, survived | no survivor, at most 2 waived | 26, 2, 2, 0 | `make mutants` |
| worst setup slack at 2.5 ns, slow corner, synthesis estimate of layout | 0 ps | 8.8 ps | `make synth` |
| cells, flip-flops, area | | 570,309 cells, 69,197 flip-flops, 78,120 um2 | `make synth` |
| macros | | 32 fakeram7_256x32 (data), 48 fakeram_64x22 (tags), 3 fakeregfile_64x64 (DTLB payload) | `make synth` |
| blocks routed with no DRC violation, no negative slack at WC and BC, and proved equal to their RTL (RTL of 587b8d2) | all 14 | 14 of 14 | `make pnr` |

The design meets 2.5 ns by the synthesis estimate of layout, with 8.8 ps to
spare, and its worst path runs from the LQ's replay-pick valid register
through load pipe 1's address add into its stage-1 virtual address
register. The synthesis figures come from the RTL of 587b8d2. The verification note lists what
is run and what is not, and known failures are in `dv/tests/known_issues.txt`.

## Physical design

We lay the LSU out unit by unit. The default build has about 560,000 cells
(`make synth`), far more than one layout run takes, so every unit of the
synthesis report is synthesized with that unit as its top and is placed and
routed as a block of its own by the stock OpenROAD-flow-scripts on ASAP7.
Every block comes from one config, `syn/config.mk` (the block is named by
`BLOCK`), and one constraint file, `syn/lvl_block.sdc`. The clock is the
top level's 2.5 ns, and every port of every block, reset included, gets the
top level's port delays:

| port | max delay | min delay |
|---|---|---|
| input | 250 ps | 50 ps |
| output | 500 ps | 50 ps |

The load queue and the store queue are laid out at the reduced build t2
(THREADS=2, LQ_ENTRIES=32, SQ_ENTRIES=16), because at the default build
they hold 223,155 and 148,755 cells (`make synth` at 587b8d2). The other units are laid out at
the default build. The full-size design is synthesized and timed by
`make synth` only. The few assignments and the one register of `lvl_top`
itself belong to no block. The core interface has 1,501 ports, which need a
die perimeter of 144 um where the default floorplan gives 80 um, so the
config gives it a die at 10 % utilization with pins on every track.

A block passes when every net is routed, the router reports no DRC
violation, neither setup nor hold slack is negative at the slow (WC) or the
fast (BC) corner with extracted wires, the routed netlist is proved equal
to the unit's RTL, and that RTL is still the RTL of the tree. `make pnr`
lays the blocks out one at a time, or two at a time with
`make pnr PNR_JOBS=2`, each on four threads with its logs in its own
folder. It then runs the netlist checks below and ends with one line per
block from `syn/block_summary.py`, which fails on a missed figure or a
missing or unreadable report. A set of blocks runs with its figures, and
without the netlist checks, as `make -C syn -f pnr.mk BLOCKS="csr alloc" layout`.

When a block is synthesized, the flow writes `rtl.sha256` into the block's
folder. It lists the file of every module that the block's elaboration
used, the macros' models included, and every file that these include, with
the SHA-256 of each as synthesis read it and the commit of the tree.
`syn/block_summary.py` hashes each listed file of the current tree and
fails the block if one differs or if the record is missing or unreadable.
A block laid out at one commit therefore stands for any later commit whose
files for that block are identical, as long as the config, the constraints
and the flow's scripts are unchanged too. The record does not cover these.

Figures from the block targets of `make pnr` (`syn/pnr.mk`), as
`syn/block_summary.py` prints them. Slacks are in ps with extracted wires,
and cells leave out fillers and taps. The blocks ran in five calls of the
layout target while the RTL of the other units was still being finished,
and the column "laid out at" names the commit of each block's synthesis.
Run at commit 587b8d2, the RTL of this release, `syn/block_summary.py` finds
every recorded file of every block unchanged, and the config, the
constraints and the flow's scripts did not change after the first of these
commits, so all 14 rows are layouts of the RTL of 587b8d2. Every block
passes. No single call of `make pnr` has taken all 14 blocks. A call with
`PNR_JOBS=2` laid core_if and share_ctrl out side by side at the same RTL,
with the figures of the table.

| block | build | cells | area um2 | setup WC | hold WC | setup BC | hold BC | DRC | unrouted | equivalence | laid out at |
|---|---|---|---|---|---|---|---|---|---|---|---|
| core_if | default | 2,000 | 220.1 | 1292.3 | 24.8 | 1530.6 | 31.1 | 0 | 0 | equivalent | bb5d1a5 |
| share_ctrl | default | 1,811 | 243.1 | 1518.8 | 28.0 | 1876.1 | 32.9 | 0 | 0 | equivalent | 1fc5bd5 |
| csr | default | 3,849 | 484.4 | 259.3 | 12.3 | 1392.1 | 22.9 | 0 | 0 | equivalent | 1fc5bd5 |
| ld_pipe1 | default | 6,852 | 795.5 | 488.2 | 22.2 | 1152.5 | 17.1 | 0 | 0 | equivalent | 3cc4d3f |
| ld_pipe0 | default | 7,200 | 822.5 | 418.7 | 22.1 | 1123.6 | 15.3 | 0 | 0 | equivalent | 3cc4d3f |
| alloc | default | 5,628 | 650.5 | 531.1 | 33.6 | 1214.8 | 33.5 | 0 | 0 | equivalent | 1fc5bd5 |
| st_pipe | default | 7,594 | 997.0 | 581.8 | 29.8 | 1434.5 | 19.3 | 0 | 0 | equivalent | 3cc4d3f |
| amo | default | 9,887 | 1318.7 | 244.4 | 26.7 | 1020.6 | 19.5 | 0 | 0 | equivalent | 088ac81 |
| dcache | default | 49,175 | 20003.6 | 130.8 | 53.6 | 978.0 | 22.0 | 0 | 0 | equivalent-x | 1fc5bd5 |
| miss | default | 56,372 | 6924.7 | 311.7 | 36.2 | 1058.6 | 8.6 | 0 | 0 | equivalent | a5552f9 |
| mdp | default | 50,546 | 6716.6 | 744.0 | 74.8 | 1385.8 | 37.3 | 0 | 0 | equivalent | 1fc5bd5 |
| dtlb | default | 46,870 | 7040.7 | 864.6 | 76.0 | 1321.1 | 28.7 | 0 | 0 | equivalent | 1fc5bd5 |
| sq | t2 | 82,632 | 10467.0 | 283.1 | 37.8 | 1170.5 | 9.2 | 0 | 0 | equivalent-x | 088ac81 |
| lq | t2 | 95,406 | 12034.0 | 444.8 | 60.3 | 1109.8 | 27.7 | 0 | 0 | equivalent | 088ac81 |

The proofs of the L1D and the store queue are marked equivalent-x because
their references hold x values, which the check takes as any value. In the
L1D this is an x constant in the default of a selection whose result is
masked. In the store queue they are x defaults of selections in the drain
unit and one index that can pass the end of an array. The load and store
queues have been laid out at the reduced build only. The predictor, the
DTLB, the L1D and the miss unit, at 47,000 to 57,000 cells, are laid out
whole at the default build.

Both netlist checks pass on the netlist of `make synth` at 587b8d2
(`make -C syn -f pnr.mk netlist`). rnd_basic ends on the same cycle (4,546)
with the same counts of commits, grants, probes and replays as the RTL run
of the same seed. On the netlists of two earlier commits (94e1134 and
01f1127) we also ran seed 2, which matched the RTL in the same way, and
traced every flop. The only flops that were known when reset ended and later
went unknown held data whose valid bit stayed known: the miss unit's answer
to the store queue's ownership request, the predicted store position in the
LQ replay record and the way of a store queue drain write. These two runs
were not repeated at 587b8d2.

## Verification

The testbench, the reference model, the unit testbenches, the RV64 programs
and their Spike traces, the litmus suite and the mutation table are described
in `doc/verification.rst`. Spike traces are regenerated outside CI with
`make traces SPIKE=<path to spike>`, and the protocol models run with
`make model`.

`make formal` runs the SymbiYosys proofs at THREADS=2, SQ_ENTRIES=8 and
LQ_ENTRIES=8 over the store queue, LQ allocation and miss handling units,
each with a limit of 480 s. Every proof is unbounded: own-thread forwarding,
store order with drain frees and unique writes (1-induction, in seven tasks
of one group of checks each), the LQ frees and counts, the LQ allocation
bound and MSHR uniqueness. The drain and MSHR proofs have cover tasks that
show their assumptions leave the checked behaviour reachable. A proof that
cannot be decided would stand in the known issues as a `formal_*` entry,
which excuses a time-out but never a counterexample.
`doc/verification.rst` gives the table.
