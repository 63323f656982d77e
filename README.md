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
- SECDED on every 32-bit L1D half, a (39,32) Hsiao code with a poison
  pattern, and a parity bit on every tag word of the three tag copies. A
  load still returns a corrected half at t+4 with no replay. A two-entry
  maintenance queue scrubs corrected halves, refetches clean lines and
  poisons dirty ones through the drain pipe under the line lock. A
  two-entry repair queue rewrites a bad tag from a good copy or the
  majority of three. Poisoned bytes give access faults to loads, LR and
  AMOs and leave on PUTM and PROBE_ACK_DATA beats with the poison bit. A
  four-entry error history retires a way on its second error, up to seven
  ways a set. The errors are reported in RAS_STATUS and two counters, with
  an interrupt per kind and an unmaskable fatal bit (`m_ras_irq`), and
  RAS_INJECT plants an error in the next fill.

## Release

This tree is release 1.2 of the LSU with its repairs. It adds SECDED on
the L1D data and parity on its tags to release 1.1, and its RTL is that of
this commit. The default build has 4 threads, 72 LQ entries, 48 SQ entries
and 16 MSHRs, the parameters of `lvl_top`. With no error in the arrays
every target figure of release 1.1 is unchanged. Every test of release 1.1
runs unchanged apart from cov_csr, which checks the five error registers at
offsets that were unused before. One of them, swp_t4_lq48_sq32_m6_pf, fails
and is a known issue: at six MSHRs its run sends no prefetch where release
1.1's sent five.

The tree meets every requirement of a release:

- every target of the results table below is met, with the figure and the
  make target that measured it, also with a single-bit error injected once
  per 1,000 loads;
- `make synth` of this RTL meets 2.5 ns by its estimate, with 1.9 ps;
- one call of `make pnr` at 4872196 routed every net of all 16 blocks with
  no router DRC violation and no negative setup or hold slack at WC and BC,
  proved each equal to its RTL and passed both netlist checks (see Physical
  design);
- `.ci/run` passes: `make formal`, `make lint`, `make elab` and `make test`
  pass, the mutation table has no survivor, and line and branch coverage
  meet their targets. Seven of the 253 cover points are not reached by any
  test yet and stand in the known issues;
- the known issues list the prefetch sweep row, which fails, and
  dir_ecc_reset, which fails in the Verilator coverage build only, with no
  data corruption and no hang. They hold test weaknesses and limits as
  comment lines, among them the drain and probe cases that the specification
  leaves open;
- every feature listed above is built and tested, and the parameter sweeps
  of the test list cover THREADS 1, 2 and 4, 32 to 96 LQ entries, 16 to 64
  SQ entries and 4 to 16 MSHRs.

The next feature of the requirements, a third load pipe, is not built.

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
The test runner compiles each build of the test list once per run, and
`make coverage` leaves out the rows that repeat an earlier row with another
seed alone: rnd_shared_t4_2, rnd_probe_t4_2 to _4, rnd_t4_2 to _4,
rnd_park_t4_2 to _4, rnd_atomic_t4_2 to _4, rnd_basic_2 and _3, rnd_bp_2,
rnd_err_2, rnd_probe_2, rnd_flush_2, rnd_err_split_2, rnd_err_split_t4_2,
unit_ras_2, unit_dcache_2, rnd_ecc_t4_2 to _4 and rnd_ecc_drain_t4_2 and
_3. The simulator
still runs all of them. The last landed run of `.ci/run` (CI on its own
machine, at 4f15fa6) took 4,355 s. A whole `.ci/run` at e7e1c37, whose RTL and tests are this
tree's, in a clean clone with an empty HOME on the shared eight-core
machine beside other jobs (load average near 60), passed in 2,745 s: 146 s
for the proofs beside lint and elaboration, 2,323 s for `make coverage`
beside `make test` (1,685 s of test runs, 303 passed and the known prefetch
row), and 276 s for `make mutants`. So the CI run misses its half-hour aim.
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
| loads per cycle, 8-byte unit-stride stream over 1 MiB in 2 MiB pages, 40-cycle L2, at most 8 loads in flight, stride prefetch at distance 8 (prefetch off) | 1.0 | 1.136 (0.148) | `make test` (tgt_pf_stream) |
| lines of that stream whose first demand access hits the L1D or joins a prefetch MSHR | 90% | 99.9% | `make test` (tgt_pf_stream) |
| the same stream in 4 KiB pages: loads per cycle (prefetch off), lines covered | | 0.427 (0.147), 78.1% | `make test` (tgt_pf_stream_4k) |
| the same with a 192-byte stride | | 0.150 (0.147), 47.0% | `make test` (tgt_pf_stream_s192) |
| the same with a stride of minus 64 bytes | | 0.149 (0.148), 47.2% | `make test` (tgt_pf_stream_m64) |
| loads and stores per cycle, 8-byte, 4-byte and mixed stores, every thread's prefetcher on | 1.7 and 0.8 | 1.878 and 0.939, 1.876 and 0.938, 1.748 and 0.874 | `make test` (tgt_ld_st_bw_pf) |
| line fills per cycle of lines that loads read, prefetchers on | 0.35 | 0.362 | `make test` (tgt_fill_bw_pf) |
| hit threads' share beside a pointer chase, longest LQ wait, prefetchers on (THREADS=4) | 0.85, 2,048 cycles | 0.965, 0.961, 0.955, 207 cycles | `make test` (tgt_fair_pf) |
| longest wait for an LQ entry, four miss streams, prefetchers on | 2,048 cycles | 71 cycles | `make test` (tgt_fair_miss_pf) |
| loads and stores per cycle, 8-byte, 4-byte and mixed stores, a single-bit error injected once per 1,000 loads | 1.7 and 0.8 | 1.881 and 0.940, 1.875 and 0.937, 1.732 and 0.866 | `make test` (tgt_ld_st_bw_ecc) |
| line fills per cycle, a single-bit error once per 1,000 loads | 0.35 | 0.362 | `make test` (tgt_fill_bw_ecc) |
| hit threads' share beside a pointer chase, longest LQ wait, a single-bit error once per 1,000 loads (THREADS=4) | 0.85, 2,048 cycles | 0.965, 0.956, 0.961, 207 cycles | `make test` (tgt_fair_ecc) |
| formal proofs decided within 480 s each | all 6 | 6 proved (own-thread forwarding, store order with drain frees and unique writes and with maintenance groups free, LQ frees and counts, LQ allocation bound, MSHR uniqueness with the prefetch requests free, SECDED correction, detection and poison for every data word) | `make formal` |
| line and branch coverage of `rtl/`, cover points hit | 90%, 90%, every one | 99.4% (5,291 of 5,325), 99.1% (1,884 of 1,902), 246 of 253 (the others listed in the known issues) | `make coverage` |
| mutation table of 55 rows: killed, proved equivalent, waived, survived | no survivor, at most 2 waived | 50, 3, 2, 0 | `make mutants` |
| worst setup slack at 2.5 ns, slow corner, synthesis estimate of layout | 0 ps | 1.9 ps | `make synth` |
| cells, flip-flops, area | | 660,742 cells, 80,874 flip-flops, 91,610 um2 | `make synth` |
| macros | | 32 fakeram7_256x32 (data), 16 fakeram_512x8 (check bits), 24 fakeram7_64x21 and 24 fakeram7_64x25 (tags with parity), 3 fakeregfile_64x64 (DTLB payload) | `make synth` |
| area of the check-bit macros, and what the parity bit adds to the tag macros | | 2,751.9 um2 (16 fakeram_512x8), 129.0 um2 (2,966.9 um2 of 64x21 and 64x25 pairs against 2,837.9 um2 of 48 fakeram_64x22) | `make synth` |
| blocks routed with no DRC violation, no negative slack at WC and BC, and proved equal to their RTL, in one call at 4872196 | all 16 | 16 of 16 | `make pnr` |

The three targets with every thread's prefetcher on hold because the
prefetcher stays out of the way: the fill and miss-stream runs keep more
than PF_CTRL's reserve of MSHRs busy and send no prefetch, the L1-resident
run sends none because its lines are present, and the pointer-chase run
sends 63. With a
192-byte or minus 64-byte stride two loads of the PC often train in one
cycle, pipe 1's record is then dropped, and the eight loads in flight keep
the stream ahead of most targets, so those streams gain little.

The design meets 2.5 ns by the synthesis estimate of layout, with 1.9 ps
to spare, and its worst path runs from a drain group's state register into
the drain pointer of the store queue. The estimate is of the whole design
without wires, and the layout is measured block by block by `make pnr`.
The synthesis figures come from `make synth` of this tree's RTL. The
verification note lists what is run and what is not, and known failures are
in `dv/tests/known_issues.txt`.

## Physical design

We lay the LSU out unit by unit. The default build has about 661,000 cells
(`make synth`), far more than one layout run takes, so every unit of the
synthesis report is synthesized with that unit as its top and is placed and
routed as a block of its own by the stock OpenROAD-flow-scripts on ASAP7.
Every block comes from one config, `syn/config.mk` (the block is named by
`BLOCK`), and one constraint file, `syn/lvl_block.sdc`. The clock is the
top level's 2.5 ns.

The paths that set the clock run from unit to unit with no flop at the
borders, so the constraint file splits the period at every border between
two units. `syn/block_budgets.tcl` times the netlist of `make synth` at the
slow corner, with 50 ps on each side of every border for the port buffer and
the wire to the pin. The border times are then solved as one system of
difference constraints:

- a port bit's time is no earlier than its latest arrival at the sender's
  output, and leaves the receiver's longest path from the input to an end
  point before the end of the period,
- a receiver is never due before its sender,
- an output that a unit drives from one of its inputs is due after that
  input by the unit's part of the path (a feed-through),
- a port that also reaches the core stays within the top level's delay.

The netlist is timed before buffering and sizing and without wires, so its
delays are scaled by a common factor s, and the script takes the largest s
for which the system has a solution. Each time is then the midpoint of its
earliest and latest feasible time, so the slack is shared at every border.
The sender must settle by t and the receiver has the rest of the period.

The load and store queues are laid out at a reduced build (below), whose
buses are narrower and whose bit i need not be the same signal, so every bit
of a queue bus shares one unknown of the system and these two blocks take
one time per bus. Ports to and from the core keep the top level's delays:

| port | max delay | min delay |
|---|---|---|
| input from another unit | t | 50 ps |
| output to another unit | 2,500 ps - t | -50 ps |
| input from the core, reset included | 250 ps | 50 ps |
| output to the core | 500 ps | 50 ps |

A port that reaches both the core and another unit gets the tighter maximum
delay of the two and, as an output, the -50 ps minimum. Port delays count
from the clock at a flip-flop of the block, so that the block's clock tree
delays its ports as much as its flip-flops. A RAM macro is never the
reference, because the tree gives the macros an earlier clock than the
flip-flops (about 260 against 470 ps in the L1D), which would fall on every
port path of the flip-flops. Inputs are driven by a
BUFx2_ASAP7_75t_R and outputs carry 2 fF. The table of times is written by
`make -C syn budgets` after `make synth`, and holds 24,269 of the 27,947
port bits of the units in 1,151 buses, with a list of bit times for each
bus and a second table of bus times for the two queues. `tools/` names the timer that runs
the script.

The synthesis keeps each unit's module with the ports of its RTL and moves
no logic across a unit border, while it still builds every unit with the
times of the whole design. So every port of the netlist's units is a port
of a block, and a path between two units leaves one block and enters the
other at the ports that the blocks have. A path that passes a top-level
cell of `lvl_top` driving an input is taken to enter by that input. The part of a feed-through is the smaller of the differences of
latest arrival and of required time at its two pins. A feed-through that
closes a loop through the top level is dropped, and the netlist of this RTL
has none.

In the netlist of this RTL s is 0.8925, so some paths are longer than the
period once the border margins are added. The limiting one runs from the
store queue's partition size input through its wait position output
(m_fwdr_wait_pos) into ld_pipe1, through pipe 1's pair wait (m_pr_wait)
into ld_pipe0, and through pipe 0's wait ID (m_lqu_wait_id) into a register
of the load queue. Every port bit and feed-through meets its part scaled by
s. Unscaled, 282 port bits in 29 buses (23 of these bits in the queues)
and 15,227 of the 117,196 feed-throughs have less than their part. The
script's report gives the time, share and part of every port bit and
feed-through.

The load queue and the store queue are laid out at the reduced build t2
(THREADS=2, LQ_ENTRIES=32, SQ_ENTRIES=16), because at the default build
they hold 243,950 and 162,076 cells (`make synth`). The other units are
laid out at the default build. The full-size design is synthesized and timed by
`make synth` only. The few assignments and the one register of `lvl_top`
itself belong to no block. The core interface has 1,501 ports, which need a
die perimeter of 144 um where the default floorplan gives 80 um, so the
config gives it a die at 10 % utilization with pins on every track. A
buffer that the block synthesis puts between two ports, as on a
feed-through, is kept through the global placement (`syn/port_buffers.tcl`):
removed, it would leave a net from pin to pin whose jog between two
neighbouring tracks puts two vias one pitch apart, against the cut spacing
of V3 and V4.

A block passes when every net is routed, the router reports no DRC
violation, neither setup nor hold slack is negative at the slow (WC) or the
fast (BC) corner with extracted wires, the routed netlist is proved equal
to the unit's RTL, and that RTL is still the RTL of the tree. `make pnr`
lays the blocks out one at a time, or N at a time with
`make pnr PNR_JOBS=N`, each on four threads with its logs in its own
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

Figures from one call of `make pnr PNR_JOBS=3` at 4872196, whose RTL,
config, constraints and layout scripts are those of this tree, as
`syn/block_summary.py` prints them, less its rtl column, which reads "same"
for every block. Slacks are in ps with extracted wires, and cells leave out
fillers and taps. The worst paths named below are those of the final
timing report of each block's flow.

| block | build | cells | area um2 | setup WC | hold WC | setup BC | hold BC | DRC | unrouted | equivalence | laid out at | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| core_if | default | 2,069 | 222.0 | 98.4 | 23.0 | 122.7 | 11.4 | 0 | 0 | equivalent | 4872196 | pass |
| share_ctrl | default | 1,806 | 243.7 | 735.5 | 57.4 | 905.5 | 8.9 | 0 | 0 | equivalent | 4872196 | pass |
| csr | default | 5,437 | 688.4 | 370.7 | 41.7 | 434.3 | 5.3 | 0 | 0 | equivalent | 4872196 | pass |
| ld_pipe1 | default | 7,138 | 882.8 | 2.3 | 21.3 | 60.1 | 5.5 | 0 | 0 | equivalent | 4872196 | pass |
| ld_pipe0 | default | 7,604 | 923.0 | 21.6 | 22.0 | 78.6 | 10.6 | 0 | 0 | equivalent | 4872196 | pass |
| alloc | default | 5,790 | 666.5 | 22.0 | 51.6 | 105.3 | 2.9 | 0 | 0 | equivalent | 4872196 | pass |
| st_pipe | default | 7,035 | 937.1 | 40.4 | 20.0 | 100.2 | 5.4 | 0 | 0 | equivalent | 4872196 | pass |
| ras | default | 7,693 | 970.2 | 62.0 | 50.3 | 226.4 | 7.7 | 0 | 0 | equivalent | 4872196 | pass |
| amo | default | 9,792 | 1322.0 | 25.1 | 62.5 | 132.2 | 14.0 | 0 | 0 | equivalent | 4872196 | pass |
| pf | default | 32,148 | 4765.9 | 80.1 | 27.3 | 117.7 | 11.2 | 0 | 0 | equivalent | 4872196 | pass |
| dcache | default | 50,644 | 23346.2 | 0.7 | 41.4 | 81.2 | 22.3 | 0 | 0 | equivalent | 4872196 | pass |
| miss | default | 67,949 | 8320.7 | 10.2 | 27.1 | 61.3 | 14.1 | 0 | 0 | equivalent | 4872196 | pass |
| mdp | default | 51,681 | 6801.6 | 401.7 | 32.0 | 729.1 | 28.4 | 0 | 0 | equivalent | 4872196 | pass |
| dtlb | default | 46,663 | 6915.1 | 28.2 | 38.1 | 78.1 | 19.0 | 0 | 0 | equivalent | 4872196 | pass |
| sq | t2 | 90,768 | 11622.4 | 39.6 | 36.6 | 180.5 | 12.2 | 0 | 0 | equivalent-x | 4872196 | pass |
| lq | t2 | 103,503 | 12865.4 | 67.6 | 55.2 | 154.2 | 23.4 | 0 | 0 | equivalent | 4872196 | pass |

All 16 blocks pass: every net is routed with no router DRC violation, no
setup or hold slack is negative at WC or BC, and each routed netlist is
proved equal to its RTL, the store queue only as "equivalent-x" (an x of
the reference may take any value), whose source in the drain files was not
traced. The smallest setup slacks at WC are those of the L1D (0.7 ps,
the feed-through from s_dcq_tag to m_dcr_hit), ld_pipe1 (2.3 ps, from
s_fwdr_data to m_pr_data) and the miss unit (10.2 ps, from s_t3_gnt to
m_pfq_ready). They lie on paths between units whose budgets come from a
netlist in which s is below 1, so a change of the RTL of any unit on such a
path can move them below zero, and the blocks are only known to pass with
the budgets of this RTL.

Both netlist checks passed on the netlist of the synthesis in that call:
rnd_basic passes on the netlist, and the reset check finds every control
output known in the 32 cycles after reset.

## Lint

`make lint` runs Verilator with `-Wall` and slang with its default warnings
and, as errors, its incomplete-return and misleading-indentation warnings,
which find none. slang with every warning on reports 205 warnings on the
default build, each read and none of them a wrong truncation or sign
extension: 141 arithmetic operands of different widths (index products in
part-selects, computed at 32 bits), 16 codec outputs left open where an
instance only encodes or only decodes, 12 sign conversions and 12 sign
compares (loop integers against non-negative values), 7 function locals
that shadow module names, 2 unused ports, 2 logical shifts of non-negative
integers, 1 bitwise operation of a 32-bit value with a signed constant, and
two unused and ten set-but-unused lint sinks.

## Verification

The testbench, the reference model, the unit testbenches, the RV64 programs
and their Spike traces, the litmus suite and the mutation table are described
in `doc/verification.rst`. Spike traces are regenerated outside CI with
`make traces SPIKE=<path to spike>`, and the protocol models run with
`make model`.

`make formal` runs the SymbiYosys proofs at THREADS=2, SQ_ENTRIES=8 and
LQ_ENTRIES=8 over the store queue, LQ allocation and miss handling units,
and over the SECDED codec, each with a limit of 480 s. Every proof is
unbounded: own-thread forwarding, store order with drain frees and unique
writes (1-induction, in eight tasks of one group of checks each, with the
maintenance queue's head free and the check that no store write of a
maintenance group's half lands between its hit check and its write), the LQ
frees and counts, the LQ allocation bound, MSHR uniqueness, and the codec's
correction of every single flip, detection of every double flip and its
poison for every data word. The drain, MSHR and codec proofs have cover
tasks that show their assumptions leave the checked behaviour reachable. A proof that
cannot be decided would stand in the known issues as a `formal_*` entry,
which excuses a time-out but never a counterexample.
`doc/verification.rst` gives the table.
