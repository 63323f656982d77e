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
                                       | lvl_miss (MSHRs, fill,|----> L2 request
                                       | writeback, probes)    |<---- L2 response, probe
                                       +-----------------------+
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
then starts `make lint`, `make elab`, `make test`, `make coverage` and
`make formal` side by side, and `make mutants` once they have ended. Each
target writes its own log, and the logs are printed whole, one after the
other, at the end. The proofs stop at a wall-clock limit, so the other
targets beside them run at the lowest priority (`nice -n 19`), which leaves
the proofs their cores. The mutants run alone because their tests also have
a wall-clock limit. A target that exits non-zero or ends without writing its
status fails the run, and so does `make test` or `make coverage` unless its
last line reads `N passed, 0 failed`.
`make coverage` takes about 70 processor minutes, about 10 minutes on eight
idle cores by estimate, and CI as a whole should stay near half an hour there.
The tools that run each step are named in `tools/README.rst`.

## Results

Figures from `make test` (seed 1, THREADS=1 unless the row says otherwise),
`make mutants` and `make synth`. The test names are those of `dv/tests/tests.list`.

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
| line and branch coverage of `rtl/`, cover points hit | 90%, 90%, every one | 99.4%, 99.2%, 78 of 79 (c_probe_mshr_ready never hit, listed in the known issues) | `make coverage` |
| mutation table of 30 rows: killed, proved equivalent, waived, survived | no survivor, at most 2 waived | 27, 1, 2, 0 | `make mutants` |
| worst setup slack at 2.5 ns, slow corner, synthesis estimate of layout | 0 ps | 2.7 ps | `make synth` |
| cells, flip-flops, area | | 572,205 cells, 69,215 flip-flops, 78,205 um2 | `make synth` |
| macros | | 32 fakeram7_256x32 (data), 48 fakeram_64x22 (tags), 3 fakeregfile_64x64 (DTLB payload) | `make synth` |

The design meets 2.5 ns by the synthesis estimate of layout, with 2.7 ps to
spare, and its worst path runs between the slot state registers of the store
queue's drain group. The verification note lists what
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
(THREADS=2, LQ_ENTRIES=32, SQ_ENTRIES=16). The other units are laid out at
the default build. The full-size design is synthesized and timed by
`make synth` only. The few assignments and the one register of `lvl_top`
itself belong to no block.

A block passes when every net is routed, the router reports no DRC
violation, neither setup nor hold slack is negative at the slow (WC) or the
fast (BC) corner with extracted wires, and the routed netlist is proved
equal to the unit's RTL. `make pnr` runs the blocks one at a time on four
cores, runs the netlist checks below, and ends with one line per block from
`syn/block_summary.py`, which fails on a missed figure or a missing or
unreadable report. One block runs with `make -C syn -f pnr.mk BLOCKS=csr`.

The synthesized netlist of the default build (from `make synth`) runs two
checks in the simulator, with the kit's cell models without timing and our
macro models. Both runs start from X. The simulation is four-state, and
every flop and every macro word is unknown until it is written. The netlist
does not get the two-state random start of the rinit tests.

- The top-level test rnd_basic (seed 1, `+ops=200`) must pass.
- `dv/gl/lvl_reset_x_tb.sv` holds reset for eight cycles with the inputs
  idle and then fails, naming each output, if a valid, ready, credit or
  store error output is unknown in the 32 cycles that follow.

Figures from the block targets of `make pnr` (`syn/pnr.mk`), run one block
at a time, as `syn/block_summary.py` prints them.
Slacks are in ps with extracted wires, and cells leave out fillers and
taps. The blocks ran at several versions of the RTL while it changed, and the
column RTL names the commit of the design that each block was synthesized
from.

| block | build | cells | area um2 | setup WC | hold WC | setup BC | hold BC | DRC | unrouted | equivalence | RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|
| core_if | default | 2,000 | 220.1 | 1292.3 | 24.8 | 1530.6 | 31.1 | 0 | 0 | equivalent | 01f1127 |
| share_ctrl | default | 1,755 | 235.9 | 1500.2 | 29.4 | 1875.0 | 33.6 | 0 | 0 | equivalent | 01f1127 |
| csr | default | 3,849 | 484.4 | 259.3 | 12.3 | 1392.1 | 22.9 | 0 | 0 | equivalent | 01f1127 |
| ld_pipe1 | default | 6,799 | 793.4 | 506.6 | 24.2 | 1171.0 | 15.4 | 0 | 0 | equivalent | 01f1127 |
| ld_pipe0 | default | 7,594 | 861.8 | 186.7 | 22.5 | 990.9 | 15.9 | 0 | 0 | equivalent | 01f1127 |
| alloc | default | 5,628 | 650.5 | 531.1 | 33.6 | 1214.8 | 33.5 | 0 | 0 | equivalent | 01f1127 |
| st_pipe | default | 7,594 | 997.0 | 581.8 | 29.8 | 1434.5 | 19.3 | 0 | 0 | equivalent | 01f1127 |
| amo | default | 9,932 | 1316.5 | 268.2 | 25.6 | 1034.7 | 19.6 | 0 | 0 | equivalent-x | 01f1127 |
| sq | t2 | 75,636 | 9763.7 | 78.4 | 41.6 | 1043.4 | 14.4 | 0 | 0 | equivalent-x | c97099f |
| mdp | default | 50,546 | 6716.6 | 744.0 | 74.8 | 1385.8 | 37.3 | 0 | 0 | equivalent | 94e1134 |
| dtlb | default | 46,870 | 7040.7 | 864.6 | 76.0 | 1321.1 | 28.7 | 0 | 0 | equivalent | 94e1134 |
| lq | t2 | 96,655 | 12174.1 | 426.8 | 48.1 | 1129.8 | 29.7 | 0 | 0 | equivalent | 94e1134 |
| dcache | default | 49,175 | 20003.6 | 130.8 | 53.6 | 978.0 | 22.0 | 0 | 0 | equivalent-x | 01f1127 |
| miss | default | 57,523 | 7088.9 | 299.0 | 37.0 | 1050.4 | 12.4 | 0 | 0 | equivalent-x | 01f1127 |

Every block passes. The proofs of the atomics unit, the store queue, the
L1D and the miss unit are marked equivalent-x because their references hold
x values, which the check takes as any value. In the atomics unit, the L1D
and the miss unit they are x constants, which in the L1D and the miss unit
sit in the default of a selection whose result is masked. In the store queue
they are reads past the end of arrays. The load and store queues have been laid out at the reduced build
only. The predictor, the DTLB, the L1D and the miss unit, at 47,000 to
58,000 cells, are laid out whole at the default build.

The blocks ran one at a time at the RTL commit of their row, and no single
run of `make pnr` has yet taken every block at one commit. Commits 94e1134
and 01f1127 differ only in the L1D, the bank arbiter and the miss unit, so
the store queue (at c97099f) is the only block laid out from an older
design. The first run of
core_if stopped at pin placement, because its 1,501 ports need a die
perimeter of 144 um where the default floorplan gave 80 um. The config gives
it a die at 10 % utilization with pins on every track, and the second run,
in the table, passes.

Both netlist checks pass on the netlists of commits 94e1134, 01f1127 and
bb8494d, the RTL of the synthesis figures above.
rnd_basic ends on the same cycle (4,546) with the same counts of commits,
grants and probes as the RTL run of the same seed. Outside `make pnr` we also
ran seed 2 on both netlists, which matches the RTL in the same way. We traced
every flop in three of these runs (seeds 1 and 2 of 94e1134, seed 1 of
01f1127). The only flops that are known when reset ends and later go
unknown hold data whose valid bit stays known: the miss unit's answer to the
store queue's ownership request, the predicted store position in the LQ
replay record and the way of a store queue drain write.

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
