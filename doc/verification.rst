Verification
============

We verify Laval-LSU in simulation against one transaction-level reference
model of total store order. The top-level testbench drives ``lvl_top``
through bus-functional models of the core, the L2 and the page walker, and
the reference model judges every load value, every store write reported on
the store-visibility trace and every AMO and SC. The three units with the
hardest control (the load queue, the store queue, and miss handling with the
L1D arrays) also have testbenches of their own.

The testbench, the models and the tests are written from the interface
specification and the L1D to L2 protocol note. Where they disagree with the
RTL, the specification decides which side is fixed. The one exception to
black-box checking is the miss-handling testbench, which reads a few internal
registers to count protocol races and to check line ownership.

Everything below describes the files as they are. Whether a test passes
today is recorded in ``dv/tests/known_issues.txt``, not here.

Top-level testbench
-------------------

The testbench is module-based SystemVerilog with tasks and classes for the
model data. It contains no UVM. It also compiles in Verilator, which measures
coverage (see Coverage below).

=================================== ==================================================================
file                                contents
=================================== ==================================================================
``dv/tb/tb.sv``                     clock (2.5 ns), reset, ``lvl_top``, monitors, register and SFENCE.VMA drivers
``dv/tb/lvl_core_bfm.sv``           one core BFM per thread
``dv/tb/lvl_core_arb.sv``           merges the offers of the core BFMs onto the shared core ports
``dv/tb/lvl_l2_bfm.sv``             the L2, the other cores and the store-visibility monitor
``dv/tb/lvl_walker_bfm.sv``         the page walker
``dv/tb/lvl_tso_model.sv``          the TSO reference model
``dv/tb/lvl_tb_pkg.sv``             micro-op class, random generator, knobs, memory, page tables, translation
``dv/tb/lvl_tb_tests.svh``          random tests, design-review tests, rate measurements, trace replay
``dv/tb/dir/lvl_dir_tests.svh``     directed tests of the ordering corner cases
``dv/tb/dir/lvl_dir_mdp.svh``       directed test of the predictor clear
``dv/tb/lvl_stress_tests.svh``      shared-line and two-region random setups, LR and SC, predictor, misaligned atomic and parking tests
``dv/tb/dir/lvl_dir_ecc.svh``       error protection: RAM fault and register tasks, the event checker and its tests
``dv/tb/dir/lvl_dir_ecc_meet.svh``  error protection: errors that meet other requests of their set or line
``dv/tb/lvl_ram_faults.sv``         bit flips and stuck bits in the L1D RAM models
``dv/tb/lvl_ram_paths.svh``         paths of the L1D RAM macro instances and the ``LVL_RAS`` switch
``dv/tb/lvl_ecc_code_test.sv``      self-test of the testbench's data code and tag parity
``dv/tb/litmus/``                   litmus parser, outcome enumerator and litmus runs
=================================== ==================================================================

Core BFMs
~~~~~~~~~

Each thread has its own core BFM. It takes micro-ops from a stream that the
test fills, keeps up to 48 dispatched micro-ops in program order, and plays
the core's side of every core port:

- It dispatches groups of one to four micro-ops when ``m_disp_ready`` is 1,
  and records the LQ and SQ IDs returned in that cycle.
- It issues each load, store address and store data after a random delay of
  0 to 2 cycles (tests change the range), only on a port whose ready is 1.
- It commits up to four completed micro-ops from the head of its window,
  holding back 5% of the cycles.
- It gives the non-speculative turn to its oldest micro-op.
- It answers a squash request with a flush at the squashed ROB ID, after 0 to
  3 cycles, and now and then at an older micro-op that has not started.
- It flushes the head after an exception and, in some tests, at random
  points or to park the thread. Flushed micro-ops are dispatched again.
- A load marked as a chase load is issued only once the thread's previous
  load has its result, which becomes the chase load's address.
- It records the longest wait of each thread for dispatch, from the first
  cycle in which it has a group and ``m_disp_ready`` is 0 to the cycle in
  which that group is dispatched.
- An SFENCE.VMA in the stream takes a ROB ID but is not dispatched to the
  LSU. Younger micro-ops dispatch behind it. Once it is the oldest micro-op
  and every store of its thread is visible (an uncached write answered), the
  BFM gives the fence, flushes the younger micro-ops in that cycle or later
  and dispatches nothing more until they are gone. Their exceptions are not
  checked, because they may still use the entries that the fence removes.

A thread-rotating arbiter grants one thread per port and cycle, so several
core BFMs share the dispatch, issue, commit and flush ports as one core does.

The core BFM checks, as each event arrives:

- every result, completion and started report names a micro-op that is in
  flight and has been issued, and comes once,
- every wakeup is followed two cycles later by exactly one result or replay
  on its port, and no replay or pipe result comes without that wakeup (MMIO
  loads excepted),
- every exception has the cause and ``tval`` that the specification gives for
  the access under the thread's page tables, or is an access fault of the
  access's kind (load, or store/AMO) with the VA of a part whose injected
  error explains it,
- ``m_started`` comes only for the oldest micro-op after its turn, never for
  a STORE, FENCE or LR, never with an unknown thread or for a thread that
  runs nothing, and a started micro-op is never squashed or flushed,
- every MMIO load commits after exactly one uncached read, every other load
  after none, and no load is flushed after its uncached read,
- a squash request is gone in the cycle after a flush at or before its ROB ID,
- loads marked by a test return on the port of their pipe exactly four cycles
  after issue,
- loads marked for the forwarding model are classed at issue from the older
  stores of their thread that are not yet visible, counting an address or
  data only once it was issued four cycles before the load. A load takes all
  its bytes from the youngest overlapping store when that store covers them
  and has its data. It takes that store's bytes and the rest from the L1D
  when the store has its data, is not split, an AMO or an SC, and no other
  older store overlaps the rest. Both, and a load over no store, return at
  t+4 when the test keeps the line resident. Otherwise the load waits for the
  store to drain, and it must not return at t+4 while every store it waits
  for is uncommitted,
- in trace replay, each load, LR, AMO and SC returns the value that Spike
  logged.

L2 BFM
~~~~~~

The L2 BFM keeps a directory entry per line (not held, shared, or owned by
the L1D) and follows the L2 rules of the protocol note. It serves GetS and
GetM per line, after a latency of 40 cycles from arrival plus a configurable
jitter, so a busy line never holds up a PutM of another line. A GetS is
granted E half of the time. A GetM is always granted E with the whole line.
Grants are two beats in consecutive cycles, and PutAck follows a PutM after a
short random delay. The L2 returns its initial credits by pulses after reset
(16 request and 4 acknowledgement credits by default), returns each later
credit 0 to 2 cycles after it takes the message, and holds a Grant or probe
until an acknowledgement credit is reserved for the answer. It starts with
the specification's two probe credits. A test can give single lines their
own latency, and it can give an error to every Grant of a line or to its
next Grant only.

While a test turns it on, the BFM logs every GetS and GetM it takes, in
order, with the cycle, the MSHR ID and the line. The prefetch-model tests
compare the prefetch GETS in this log with the model's targets, and the
tgt_pf_stream rows and the tests from dir_pf_dirty_victim to dir_pf_reset
read each line's GETS and GETM from it.

The same model stands for the other cores. A test gives it a list of lines,
and with a set chance per cycle it reads one (a probe to S when the L1D owns
it) or writes a few bytes of one (a probe to I when the L1D holds it). Tests
can also queue directed reads and writes. An external write enters the
reference model's global order when the L2 takes the ProbeAck, or at once
when the L1D does not hold the line. Grant errors and uncached-response
errors can be injected with a chance per mille.

The L2 BFM checks the request channel:

- credits, beat numbering and the last-beat flag of every message,
- no GetS or GetM for a line that has one outstanding or awaits its PutAck,
  and no reuse of an MSHR ID, writeback ID or uncached ID in flight, with
  ID 0 on every uncached read and ID 1 on every uncached write,
- a PutM or a ProbeAck with data only for a line the L1D owns,
- a ProbeAck only for an outstanding probe, a GrantAck only for a sent Grant
  and with its ID,
- uncached accesses only inside the MMIO regions, and no GetS, GetM or PutM
  of a line that is MMIO under the region registers of the cycle before the
  message. The testbench follows every write on the register port for this,
  so a region moved under a queued prefetch is judged from the cycle in
  which the write takes effect,
- each uncached read is the MMIO load of a thread that has the turn, with its
  physical address and size, issued once and only after every older store
  of that thread is visible. When two threads wait at their turns with the
  same access, the read goes to a load that has started, else to one whose
  stores are visible,
- each uncached write is the oldest store of its thread, with its byte
  address, size, mask and data, and the thread writes nothing more until its
  response,
- the data of every PutM and ProbeAck, and the L2's own copy after a
  ProbeAck without data, against the reference model's memory,
- every store-visibility record is 8-byte aligned and lies in a line the L2
  records as owned by the L1D.

Walker BFM
~~~~~~~~~~

The page tables lie in data memory. The walker BFM reads them at the
request as every agent would then see them, which is the L2 copy with the
stores already visible in the L1D on top, so a walk sees the PTEs that the
LSU's stores wrote. New tables are cleared. A test writes tables directly
only in lines that the LSU has not accessed since reset, and the reference
model flags a direct write to a byte that a store has written. The walker
answers after 20 to 30 cycles by default, at most one response per cycle
and in any order, and returns the leaf PPN, page size and permission bits or
a page fault. A 512 GiB Sv48 leaf is returned as the 1 GiB page that holds
the address. Walker errors can be injected per mille, and later access
faults of the thread on that page are then accepted, because the faulting
entry stays in the DTLB (interface specification, section Translation). The
walker checks
that no walk ID is reused while outstanding, that at most four walks are
outstanding, and that each walk carries the mode, root and ASID of its
thread.

Error protection
----------------

The testbench checks the SECDED code of the L1D data and the parity of its
tags (interface specification, section Error protection) without reading the
RTL. Faults go straight into the RAM models, and the checks see only the
ports, the registers and the RAM contents.

Data code
~~~~~~~~~

``lvl_tb_pkg`` holds its own (39,32) encoder and decoder, built from the
masks ``M[j]`` of the specification. ``ecc_decode`` classes a word as clean,
corrected (with the bit), poisoned or uncorrectable, and ``tag_word`` gives a
tag with its parity. The ``ecc_code`` test checks the masks against the
specification's column table, that every data column has weight three and
no column is used twice, that every single flip of 64 words is corrected and every double
flip is uncorrectable and never 0x7F, that a poisoned word has syndrome 0x7F
for any data and one more flip gives weight 4 or 6, and that every single
flip of a tag word breaks its parity.

RAM faults
~~~~~~~~~~

``lvl_ram_faults`` is instantiated in ``tb`` and reaches every data half,
check array and tag copy through the macros of ``lvl_ram_paths.svh``, the
only file that names instances inside the design. Tests queue requests, and
the module applies them on the next falling edge:

=========== ==================================================================
request     effect
=========== ==================================================================
flip        invert one bit of a half's 39-bit word or a tag copy's 45-bit word
stuck       hold one bit at a value, applied again after every write of the word
free        remove the stuck bits of a word
peek        read the word as the macros hold it
poke        write the whole word
=========== ==================================================================

A data word is addressed by half, way and set, since half ``h`` of a line
lies in bank ``h/2`` at bank word {way, set}. A tag word is addressed by copy,
way and set. To find the way that holds a line, a test searches the third
copy's tag words of the set for the line's tag with good parity. Line state is
held in flops, so the tests do this only while the line has been in its set
once since reset and no stale tag can match.

``LVL_RAS`` connects ``m_ras_irq`` and ``m_l2req_poison`` and instantiates the
fault module. Without it both ports read 0, and every test of the protection
fails at its start. It is defined in ``lvl_ram_paths.svh`` once ``lvl_top``
has the ports and the paths name the real instances.

Lost halves in the model
~~~~~~~~~~~~~~~~~~~~~~~~

The reference model keeps, for each half, its loss over the event order:
readable, may be lost, or lost. Tests set it when they corrupt a half: lost
for a double error in a line in M or a poisoned half, and may be lost for a
double error in a clean line, which another thread's store can turn into a
dirty recovery. A write event that covers a whole half makes it readable, and
a partial write leaves it as it was.

- An access fault of a load or LR (cause 5) at the VA of a part, or of an AMO
  (cause 7) at its VA, is legal when some byte of that part lay in a half
  that was or may have been lost at an event since the dispatch.
- A load that returned a value must not have taken a byte of a half that
  was lost over the whole window of its legal events, unless an own store not
  yet visible gave it that byte.
- An AMO must not write over a byte of a lost half.
- A PUTM or PROBE_ACK_DATA beat with ``m_l2req_poison`` must hold a half that
  is or may be lost, and a beat without it must hold no lost half. Bytes of
  such halves are skipped by every data comparison and by the final memory
  check.

The L2 BFM keeps a poison flag per line, set by any beat with poison, answers
a GETS or GETM of a flagged line with a Grant with error, logs every
poisoned beat, and flags poison on any other message. It also follows which
lines the L1D holds and which of them a visible store has made dirty since
their unique Grant.

Error registers
~~~~~~~~~~~~~~~

A test states each event that it expects, with kind, reader, set, way, half,
syndrome and copies, and an order number (events of one number come in one
cycle). ``ras_check`` reads RAS_STATUS, both counters and RAS_CTRL, and
compares them and ``m_ras_irq`` with what the events give under the rules of
the specification: the first event by order and then by the priority of
kind, reader and half is recorded, OVERFLOW is set when more than one came,
PENDING holds every kind, the counters add each event in its column and stop
at 0xFFFF, and after VALID is cleared the record fields keep their values.
Where the specification leaves the first reader open (a store's ownership
prefetch or its drain meets a tag error first), the record chooses among
the named readers. ``m_ras_irq[1]`` may never rise unless a fatal error is
expected, and neither bit may be unknown after reset.

Reference model and checking rule
---------------------------------

The reference model is a TSO machine with one FIFO store buffer per thread
over flat memory. Memory is byte-addressed, and every write to it is an event
in one global order. Events are the store-visibility records, the writes of
AMOs and successful SCs, uncached writes, and writes by other cores.

- When a STORE commits, it joins the FIFO of its thread.
- Each visibility record must be the next part of the oldest store in its
  thread's FIFO, with the same address, byte mask and data. A misaligned
  store gives two records, part 0 first. A record that matches no store is an
  error, unless an ownership error on that line explains a dropped store.
- A load is judged when it commits. It is legal when some event index
  between a lower bound and the event count at its commit gives its value
  from memory at that index, overlaid with the thread's own older stores that
  were not yet visible there. The lower bound is the largest of the index
  chosen for the thread's previous load, the index at the load's dispatch,
  the visibility of the stores before the thread's last committed FENCE, and
  the write of its last AMO or successful SC. The smallest legal index is
  kept as the thread's next bound. A load that takes some bytes from its
  youngest older store and the rest from the L1D is judged the same way, so
  the rest must come from memory at one index and never from under an older
  store of the thread that is not yet visible.
- An AMO must find its own write in the event order, with no older store of
  its thread still waiting, and must return memory just before that write.
  Its write must be its function of that value and its operand.
- An AMO or SC, with or without an exception, must have started after every
  older store of its thread became visible. A store lost to a Grant error
  counts as visible from the cycle in which the drain drops it (interface
  specification, section Errors), two cycles before that drop sets its
  thread's ST_ERROR bit. The model takes the rise of ``m_st_error`` when the
  bit was clear, which is two cycles late. When it was already set, the
  ports do not show the cycle, and the model takes the cycle after the first
  Grant beat, the earliest one possible.
- ``m_st_error`` may rise only when the oldest store of its thread that is
  not yet visible was lost to a Grant error on its line, or when an uncached
  write of the thread has failed. A failed AMO or SC never sets it.
- An SC may succeed only while its LR's reservation stands. A probe of the
  line, a write of the line by another agent, or a flush that kills the LR
  makes success an error, as the interface specification (section Ordering
  where requests meet) states.
- An SC may fail only when some event between its LR's dispatch and its
  result may have cleared the reservation (same section): no reservation, an
  SC outside the reserved line, a probe, another agent's write, a PUTM of the
  line, a failed Grant of the line before the SC started, a flush of an
  issued LR, or a miss of another line of the same set. A failed Grant after
  the start answers the SC's own request, which must give an access fault. Because a miss can leave after the SC's result, a
  failure that nothing explains yet is judged again at the end of the test
  or at the next reset.

The rule works on event order, not on cycles, and it does not decide which
of several legal values a load returns. It is stricter than TSO in one
respect. A load may not return a value that was overwritten before the load
was dispatched, which the LSU cannot do because a load reads the L1D or a
store after its dispatch. The model's own test (``tso_model``) feeds it
hand-worked cases from the specification and checks that it accepts and
refuses exactly as worked out.

Loads after a failed miss
~~~~~~~~~~~~~~~~~~~~~~~~~

A GRANT with error gives every load that waits on the miss an access fault
(interface specification, Errors), so a load that returns a value must not
have waited on a failed GETS. This rule works on cycles. The core BFM
records every pass of a load from its wakeup two cycles after the pass
entered its pipe, with the result or replay two cycles later. A later pass
of a misaligned load counts as its pair only when both ``m_ld_ready`` bits
were 0 in its cycle, whichever ports give its wakeup. The reference model
keeps every GETS with the cycle of its first GRANT beat and its error.

A load that returns a value is an error when a pass of it that entered in
cycle ``t`` and replayed met, for every line that it reads, a GETS sent in
``t`` or earlier whose GRANT starts in ``t+6`` or later, one of those GRANTs
failed, and the load entered no pipe again up to the cycle after that
GRANT's last beat. LS1 then meets the MSHRs of absent lines well before the
GRANT ends, so the load has joined them. A pass is left out when something
else may have replayed it or held it back:

- an older store of the thread, not yet visible or visible since ``t-2``,
  that shares PA bits [11:3] with a word of the load, an older store whose
  address was issued after ``t-4``, or an older FENCE, AMO or SC,
- another load on pipe 0 beside a load on pipe 1,
- the tag write of a clean fill within a cycle of ``t``,
- a probe of one of its lines around ``t``,
- a walker response of the thread that covers a part, between ``t-1`` and
  the result,
- a tag fault put into the set of one of its lines, or an armed RAS_INJECT
  tag flip.

A load that meets the MSHR in or after the cycle of the last beat may take
the fault or its value, since the specification leaves that case open. A
fault is always accepted when the line of its part had a failed GRANT since
the load's dispatch. The end of each test with Grant errors prints how many
loads the rule judged and how many of them returned a value.

End-of-test checks
------------------

Every top-level test ends in the same sequence, and it prints
``TEST PASSED`` only when no error was raised at any time:

#. Every micro-op has committed and every committed store is visible.
#. The L2 recalls every line the L1D owns and that was written, and every
   credit returns to its owner.
#. Every committed store became visible or was legally dropped, and no AMO or
   SC write is left unclaimed.
#. Every byte ever written holds the same value in the L2 as in the model.
#. The L2 is idle, holds all its probe credits, and the request and
   acknowledgement credits add up to those issued. No walk is outstanding.
#. No thread has a squash request pending, and every active thread has
   ``m_disp_ready`` set.
#. A thread shows the sticky store error exactly when it lost a store to an
   ownership or uncached-write error since the last reset, so a failed AMO or
   SC ownership request leaves it clear. The error reads back in ``ST_ERROR``
   and clears when ones are written to it.
#. ``LQ_COUNT`` reads zero for every thread.

Each wait in this sequence has a limit (16,000 cycles for the micro-ops,
20,000 for the stores and 20,000 for the recall) and fails the test when it
runs out.

Watchdog and monitors
~~~~~~~~~~~~~~~~~~~~~

While any thread that is not parked has micro-ops in flight, some micro-op
must commit at least every 4,000 cycles. Otherwise the test stops with a
fatal error, so a hang never ends a test silently. The testbench also fails
at once on a sticky store error that no injected error explains, and on a
register read whose data does not follow in the next cycle.

Stimulus
--------

The random generator is the testbench's own, seeded from ``+seed``, so a seed
gives the same top-level stimulus in every simulator. A random test runs
2,000 micro-ops per thread unless ``+ops`` says otherwise. The default mix is
35% stores, 2% fences, 3% AMOs, 3% LR and SC pairs (with up to two loads
between them, and one SC in five to another line) and loads for the rest.
Sizes are 1, 2, 4 and 8 bytes. Of the accesses, 4% are misaligned and 1%
cross a page.

=============== ====== ========== ======
region          lines  stride     weight
=============== ====== ========== ======
hot             32     64 B       30
warm            512    64 B       35
cold            8,192  64 B       20
one set         16     4 KiB      15
=============== ====== ========== ======

Tests that translate map every page of these regions for every thread, with
the virtual address equal to the physical one XOR ``0x30_0000_1000``, so
neighbouring pages swap.

Unit testbenches
----------------

Each unit testbench drives one unit's own ports from the interface between
units and compares them with a model written for that unit. A unit test seeds
SystemVerilog's own random generator from the simulator seed, so its
stimulus differs between simulators.

Load queue
~~~~~~~~~~

``dv/unit/lq/tb_lq.sv`` drives ``lvl_lq`` with the bound checkers
``lvl_lq_chk`` and ``lvl_lq_requests_chk``. The reference model
(``dv/unit/lq/lq_ref_pkg.sv``) steps once per clock from the same inputs and
holds each entry's phase, wait reason, addresses and age. Every cycle the
testbench compares all registered outputs (replay picks and their fields,
squash requests and ROB IDs, the free mask, miss-wait flags, predictor
training and the MSHR-wait offer), and, once the inputs have settled, the
combinational outputs (entry reads and the MMIO offer).

Directed cases run first:

- the second review's squash replacement (R2-2),
- a store-address check in the LS3 cycle of a load, and a load that forwarded
  from an older store while a store between the two executes late (the
  store-set mispredict of the requirements),
- a wake event in the cycle in which the wait is recorded (DR-4),
- a split load whose second part alone is probed (DR-7),
- a snoop in and after the cycle in which an AMO result is taken,
- a failed fill of one part of a pair, in six rounds (part 1 fails, part 0
  fails, part 1 fills cleanly, part 1 or part 0 handed an MSHR after an
  MSHR_FULL wait fails, part 1 fails in the LS3 cycle), each with an error
  fill of another MSHR that must neither wake nor mark the load,
- the miss watch of a pair, in nine rounds: both parts miss and part 1's
  watched fill fails, fails in the LS3 cycle, fills cleanly, or fills
  cleanly in the LS3 cycle, both fail, part 0's watched fill fails beside a
  walk wait, part 1's beside a writeback wait, a stored watch replaced in
  the cycle of its fill, and a watch of part 0 beside a pending watch of
  part 1. After each clean watched fill the reused MSHR fails, which must
  not mark the load.

Random traffic follows, with a reset at a random cycle. The run fails if it
saw no replay, squash, predictor training, MMIO offer, AMO result, commit,
flush or miss watch.

Store queue
~~~~~~~~~~~

``dv/unit/sq/tb_sq.sv`` drives ``lvl_sq`` with ``lvl_sq_chk`` and models the L1D
banks, the third tag copy, ownership, fills, probes and LR reservations around
it. Its queue model holds every entry in program order per thread, and its
forwarding model gives the expected answer of each load query at LS0, LS2 and
LS3 (youngest older store, partial covers and the older stores or MMIO flag
that refuse them, AMO and SC entries that never forward, fences and predicted
dependences). The testbench checks:

- the dispatch IDs, entry valid bits and head and tail movement,
- forwarding flags and data of every load query,
- that visibility records come in program order per thread, both parts of a
  store split inside one line together, and bank writes only to lines held
  unique,
- the L1D contents against a reference memory at the end,
- ownership requests, uncached writes and their data,
- store completion (once, after address and data, with the right exception),
  AMO and SC results, and SC outcomes from the modelled reservations,
- store errors against the stores that were dropped.

Traffic includes flushes, exceptions, MMIO, AMOs, SCs, fences, split stores,
fill errors, uncached-write errors and probes, with a reset halfway. A run
fails if fewer than one store in twenty cycles became visible. The
testbench also has a drain-rate mode (``+perf``), which no test in the list
runs.

``dv/unit/sq/tb_sq_tval.sv`` checks the exceptions of AMOs and SCs against
the specification's Errors table. Each thread dispatches groups of one to four
AMOs and SCs and executes their addresses in any order, each with a bare, Sv39
or Sv48 virtual address drawn apart from its physical address. About one in
six faults at translation. Every ownership request gets a Grant with an error,
and half of them join an MSHR that is already filling the line. The testbench
checks that each result is an exception with the cause and ``tval`` of its
case, that no AMO or SC asks for ownership a second time, that nothing is
written, and, with ``+st_error``, that ST_ERROR is not set. With ``+sc`` a third of the operations are SCs. A run
fails if it saw no Grant error, no request that joined a filling MSHR, no
translation fault or no address executed ahead of an older one.

Miss handling and L1D
~~~~~~~~~~~~~~~~~~~~~

``dv/unit/miss/tb_miss.sv`` drives ``lvl_dcache`` and ``lvl_miss`` together,
with ``lvl_dcache_chk`` and ``lvl_miss_chk``. Around them it has an L2 and
ownership model (the last value of every word in the global order, the L2's
copy and its directory), two small load pipes with a load queue, a drain that
writes one store at a time under a line lock, and prefetch and uncached
traffic. It checks every load value and every message on the L2 channels as
the top-level L2 BFM does. Two white-box checks read internal registers: every
line held E or M must be owned in the L2's directory, and every eviction and
probe state change must reach the snoop port.

Directed phases cover the writeback race, a probe meeting an upgrade, a probe
meeting a locked line, a probe meeting the writeback buffer before and after
its PutM, a PutM and a probe in every relative cycle, loads in every cycle
around a fill, MSHR starvation of a store, and the fill rate. With 16 MSHRs
the fill rate of independent misses behind a 40-cycle L2 must reach 0.35 per
cycle. Random traffic with errors and other cores follows, with a reset in
the middle. The run fails unless each race counter of the protocol rows in
the cover-point table below is nonzero.

One-port RAM wrapper
~~~~~~~~~~~~~~~~~~~~

``dv/unit/ram/tb_ram_sp.sv`` drives ``lvl_ram_sp`` at six shapes and compares
every read with an array model of its own. The shapes are those of the
L1D check bits (512 x 7 told to use a macro, and 512 x 8), of a tag word
with parity on the pair of 64 x 21 and 64 x 25 macros (64 x 45 and 64 x 46),
of the present tag word (64 x 44 on two 64 x 22 macros), and 512 x 7 in
flops. Every address is written once in order, and the accesses are then
random. At the end the testbench reads the macro cells directly, which finds
a wrong split between the two tag macros or a pad bit that is not zero, and
it fails unless every shape had at least 500 reads checked. A shape that
elaborates to another branch of the wrapper fails to compile, because those
reads name the macro instances.

RV64 programs and Spike traces
------------------------------

Seven RV64 programs in ``dv/programs`` check their own results and exit
through ``tohost``. Spike runs each with ``--log-commits``, and
``dv/programs/spike2trace.py`` turns the log into a trace of memory
operations. The trace is replayed through the core BFM of thread 0 in a
THREADS=1 build, in M mode without translation and with no random flushes.
Every value must satisfy the reference model and equal the value that Spike
logged.

=========== ==================================================================
program     memory traffic
=========== ==================================================================
memcpy      copies and fills at several alignments and lengths, overlapping backward moves
list        sorted linked-list inserts, removals, churn and in-place reversal
hash        hash table inserts and lookups, byte and halfword rewrites, sign and zero extension
misalign    misaligned loads and stores across word and line boundaries
atomic      every AMO function at both sizes, store then AMO to one word, LR and SC loops and compare-and-swap, SC without a reservation
forward     stores followed by overlapping loads of several sizes and offsets, some straddling two doublewords
queue       ring-buffer producer and consumer with store-store and load-load fences
=========== ==================================================================

A trace has one record per line, with fields in hex without ``0x``. The
initial data image comes first.

======================================== ==================================================
record                                   meaning
======================================== ==================================================
``M addr value``                         8-byte word of the initial memory image
``L size unsigned vaddr value``          load, value as written to the register
``S size vaddr data``                    store
``A function size vaddr operand old``    AMO, with the old value written to the register
``LR size vaddr value``                  load-reserved
``SC size vaddr data result``            store-conditional, result 0 on success
``F``                                    fence
======================================== ==================================================

Spike's memory reads zero outside the program image, while the testbench's
memory does not. The script therefore adds every word read before it is
written to the image. Before it writes a trace, it replays the operations on
flat memory and stops if any value differs from the log.

The traces are committed in ``dv/tests/cases`` so that CI needs neither the
cross compiler nor Spike. Spike is built outside the repository from its
public source, and none of its code is committed. To regenerate the traces:

.. code-block:: sh

   make traces SPIKE=/path/to/spike

This builds the programs with ``riscv64-unknown-elf-gcc`` (``-march=rv64ima_zicsr``),
runs Spike with ``--isa=rv64ima_zicsr_zicclsm`` on 1 MiB of memory at
``0x8000_0000``, and rewrites ``dv/tests/cases/spike_<program>.trace``. A
program whose self-check fails stops the make. Zicclsm lets Spike perform
misaligned accesses instead of trapping.

Litmus suite
------------

A litmus test is a text file in ``dv/tests/cases``. ``#`` starts a comment.

=============================== ===========================================================
line                            meaning
=============================== ===========================================================
``name NAME``                   test name
``loc NAME ADDRESS``            an 8-byte location at a physical address in hex
``thread N``                    the following operations belong to thread N
``st LOC VALUE``                store
``ld REG LOC``                  load into a register that no other load writes
``fence``                       fence
``final LOC ...``               locations read once every store is visible
``outcomes N``                  number of outcomes that TSO allows
``forbid OUTCOME``              an outcome that TSO forbids
``relaxed OUTCOME``             an outcome that TSO allows and that must be seen
=============================== ===========================================================

An outcome names every register and every final location once, as
``REG=VALUE`` and ``LOC=VALUE``.

The enumerator (``dv/tb/litmus/lvl_litmus_pkg.sv``) runs the test on its own
TSO machine. Each thread has a FIFO store buffer, a load reads the newest
buffered store of its thread to the location or else memory, and a fence
waits until its thread's buffer is empty. It explores every interleaving of
program steps and buffer drains, visiting each distinct state once, and
collects the outcome of every finished state. The result must agree with the
``outcomes`` count and with every ``forbid`` and ``relaxed`` line, which were
worked out by hand. The ``litmus_enum_*`` tests check this without the RTL,
and every litmus run repeats the check before it starts.

================ ======= ======== ===================================================
test             threads outcomes written by hand
================ ======= ======== ===================================================
``sb``           2       4        relaxed ``r0=0 r1=0``
``sb_fence``     2       3        forbid ``r0=0 r1=0``
``mp``           2       3        forbid ``r0=1 r1=0``
``mp_line``      2       3        forbid ``r0=1 r1=0``, both locations in one line
``lb``           2       3        forbid ``r0=1 r1=1``
``iriw``         4       15       forbid ``r0=1 r1=0 r2=1 r3=0``
``2p2w``         2       3        forbid final ``x=1 y=1``
================ ======= ======== ===================================================

Each litmus test runs 1,000 times in a THREADS=4 build. In each run one
thread writes zero to every location, then every thread's program is handed
to its core BFM after a random delay of 0 to 24 cycles. Other cores read the
test lines with a chance of 2% per cycle, which downgrades owned lines and so
moves the drains without changing any value. When every thread is quiet,
thread 0 reads the final locations. ``+litmus_runs``, ``+litmus_delay`` and
``+litmus_probe`` change these figures.

A litmus test passes when no run gives an outcome outside the enumerated
set, every ``relaxed`` outcome appears at least once, and every load also
satisfies the reference model. Only ``sb`` names a relaxed outcome.

Tests
-----

``make test`` runs every line of ``dv/tests/tests.list`` through
``dv/run_tests.py``, in parallel. A line gives the
name, parameters, seed, file lists, top and plusargs. A test passes when the
simulator exits with 0, the log has no error or fatal line, a top-level test
printed ``TEST PASSED``, and no ``TARGET`` line reports a miss. A test that
runs past 30 minutes fails. A failing test named in
``dv/tests/known_issues.txt`` is reported as a known failure and does not fail
the run, but a listed test that cannot start (its file list or the simulator
is missing) still fails. A known-issue test that passes is reported so its
entry can be removed. Every test in the list runs in CI.

Rows with the same top, file lists and parameters, and no simulator
options, share one build. The runner compiles each build once per run, in a
folder of the run's own build folder that it empties first, so a build never
outlives a change of the RTL or the testbench. The last row of each build
compiles it, and the other rows of the build then start in the order of the
list. A build folder is removed after its last row.

Unless a table says otherwise, a test uses seed 1 and a THREADS=1 build with
the default queue sizes (LQ 72, SQ 48, 16 MSHRs). In a random test name, the
suffix ``_N`` is the seed.

Reference model
~~~~~~~~~~~~~~~

============== ====================================================================
test           checks
============== ====================================================================
tso_model      hand-worked cases of the specification (a store not yet visible, load-load order, record order, split records, AMO, SC after another agent's write or on another line, partial cover by an own store, an uncached write behind a store lost to an ownership error, fence, a fault and a value on a lost half, byte and whole-half writes of it, poison on written-back beats)
============== ====================================================================

Random traffic
~~~~~~~~~~~~~~

============================ ====================================================================
test                         stimulus
============================ ====================================================================
rnd_basic_1, _2, _3          default mix, M mode without translation, seeds 1 to 3
rnd_bp_1, _2                 2 request and 1 acknowledgement credit, credits held 40% and late by up to 20 cycles, L2 jitter up to 60, issue delays up to 12, dispatch held 40% and commit 30%, PutAck late by up to 80
rnd_err_1, _2                Sv39 in S mode with refusing and unmapped pages, random SUM and MXR, 2% of Grants and 3% of walks fail
rnd_sv39_1                   Sv39 in U mode, walks of 40 to 100 cycles, walker ready 40% of the time
rnd_sv48_1                   Sv48 in S mode with 2 MiB, 1 GiB and 512 GiB pages
rnd_probe_1, _2              other cores touch 64 lines at 4% per cycle, 40% of them reads
rnd_flush_1, _2              random flushes (2% per cycle), squash answers late by up to 8, turns late by up to 6
rnd_misalign_1               30% misaligned, 8% page-crossing
rnd_mmio_1                   one 4 KiB MMIO region set through the registers, 10% MMIO loads and stores
rnd_atomic_1                 15% AMOs, 15% LR and SC pairs, 8% fences, on 8 lines
rnd_park_1                   the thread parks every 600 to 1,500 cycles for 10 to 210 cycles, other cores at 0.5%
rnd_small_1                  rnd_basic with LQ 32, SQ 16 and 4 MSHRs
rnd_rinit_1                  rnd_basic with ``lvl_top`` started from random state
rnd_t2_1                     rnd_basic at THREADS=2, 1,000 micro-ops per thread
rnd_t4_1 to _4               rnd_basic at THREADS=4, 2,000 micro-ops per thread, seeds 1 to 4
rnd_atomic_t2                rnd_atomic at THREADS=2, so siblings meet on the atomic lines
rnd_atomic_t4_1 to _4        rnd_atomic at THREADS=4, 2,000 micro-ops per thread, seeds 1 to 4
rnd_probe_t4_1 to _4         rnd_probe at THREADS=4, 2,000 micro-ops per thread, seeds 1 to 4
rnd_shared_t4_1, _2          four threads on 4 hot lines and 12 lines of one set (so the set evicts), 10% AMOs, 10% LR and SC pairs, 4% fences, other cores at 2%, random flushes at 1%, 2,000 micro-ops per thread
rnd_mmio2_1, _t2             both MMIO regions (4 KiB and 8 KiB) set and read back through the registers, 12% MMIO accesses, cacheable lines right behind each region, random flushes at 1%, at THREADS=1 and 2
rnd_flush_mmio_1             random flushes with MMIO loads and atomics in flight
rnd_err_mmio_1               UC_RD and UC_WR errors, misaligned MMIO inside and across a word, AMO, LR and SC to MMIO, misaligned LR and SC
rnd_small_t2                 rnd_basic on the reduced build (THREADS=2, LQ 32, SQ 16, 4 MSHRs)
rnd_park_t4_1 to _4          rnd_park at THREADS=4, so the SQ is repartitioned, 2,000 micro-ops per thread, seeds 1 to 4
rnd_mix_t4_1                 all at once at THREADS=4, 600 micro-ops per thread: hot, evicting, warm and cold lines, 8% AMOs, 8% LR and SC pairs, fences, misaligned and page-crossing accesses, 5% MMIO with odd forms, other cores at 2%, random flushes, Grant and uncached-response errors, 2 to 5 request and 1 to 3 acknowledgement credits held back 25% and late by up to 12 cycles, L2 jitter up to 40, issue delays up to 6, dispatch and commit held 15%, commit 1 to 4 cycles after a result, and a reset every 1,500 to 4,000 cycles with traffic in flight
rnd_overlap_t2_1             two threads on four lines, 45% stores of every size, 15% misaligned, flushes at 0.5% and other cores at 1%, so most loads meet older stores of their thread, fully or in part
rnd_mix_t4_13                rnd_mix without Grant errors at a seed where two threads wait at their turns with MMIO loads of one address
rnd_mix_sv39_t4_21           rnd_mix under Sv39 in S mode without MMIO and without Grant errors, walker ready half the time with walks of 20 to 70 cycles, 0.5% walker errors, and a core SFENCE.VMA by address, all addresses or all ASIDs for 0.5% of the micro-ops
rnd_err_split_1, _2          loads of 2, 4 and 8 bytes, most of them crossing from line A into line A+64, over 576 such pairs in sets 0 to 47 (24 lines a set), in bursts of one to three loads on a pair whose later loads issue 4 to 19 cycles after dispatch. On three pairs in four part 0's line answers in 60 to 99 cycles and part 1's in 20 to 35, the other way round on the rest, and one burst in three makes the next Grant of one of the pair's lines fail, so the request after it is clean. 8% stores to 16 lines of other sets and 1% fences. The run must see 15 misaligned loads that the rule of Loads after a failed miss judges
rnd_err_split_t4_1, _2       rnd_err_split at THREADS=4, 1,000 micro-ops per thread
rnd_err_split_t2_1, _2       rnd_err_split on the reduced build (THREADS=2, LQ 32, SQ 16, 4 MSHRs) over 240 pairs, 2,000 micro-ops per thread
============================ ====================================================================

Reservations, predictor, misaligned atomics and parking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ====================================================================
test                checks
=================== ====================================================================
dir_lrsc            two threads run 120 LR and SC pairs on their own resident lines, some with a flush of the micro-ops after the LR, and every SC must succeed
dir_mdp_reset       after a store-address squash trains a store set, 54 hit loads of the set return at t+4: behind 30 held store addresses of other sets, with no store in flight, and after the set's store drained
dir_mdp_clear       with MDP_INTERVAL at 128, 160 rounds each wait out a predictor clear and train a store set by a squash. While the squash waits for its flush, a hit load of the set issues behind 30 to 42 held store addresses of other sets and must return at t+4
dir_atomic_misalign all 30 misaligned AMO, LR and SC forms (W and D, every offset) raise address-misaligned and write nothing
dir_park_t2, _t4    the active set goes 4 to 3 to 2 to 1 and back, twice (2 to 1 and back at THREADS=2), with committed stores draining to slow lines in every thread, an AMO on a slow line with a sibling store behind it, and loads waiting on misses. It requires each of these to be pending at some change, and prints the longest time dispatch stays not ready once every partition is empty
dir_park_ready_t4   dir_park_t4, and that time must stay within the bound of the specification (``+park_bound=6``)
dir_park_caps_t4    with no traffic, threads 1 to 3 rejoin 1,018 to 1,032 cycles after they parked, across the end of the interval that the park started, and then rejoin one after another 0 to 5 cycles apart. The cap total assertion judges every cycle, and the test requires rejoins 1,024 to 1,027 cycles after the park and second changes 1 to 3 cycles after the first
dir_err_split_store 16 misaligned 8-byte stores that cross from line A into line B, with the Grant of A or of B in error and the other line cold or owned. The part whose line failed and every later part are dropped, and the sticky store error shows
dir_fwd_partial     400 rounds of one to three stores of random sizes around a resident word, some split or with late data, then a load in the word, mostly behind a held older load that keeps the stores uncommitted. Loads that the forwarding model classes as full, partial or no overlap return at t+4, and loads that must wait for an uncommitted store do not. At least 20 loads of each of the four classes
=================== ====================================================================

Design review, reset and translation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================= ====================================================================
test              checks
================= ====================================================================
dir_dr1           200 pairs of a store and a younger load to the same bytes, the load issued from 2 cycles before to 2 cycles after the store address
dir_dr2           24 rounds of two threads storing two bytes each into one 32-bit half of an M line, so both drains read and merge it. Both bytes land, and in some round the two stores are visible within 8 cycles
dir_dr4           200 pairs whose load issues 4 cycles after dispatch and store data 3 to 10 cycles after, so the data often arrives as the load reads the data-ready flag
dir_dr5           thread 0 holds an LR reservation on A and a younger load of A executed behind a held miss, thread 1 runs an AMO on A. The younger load is squashed and commits the AMO's value, and the SC fails
dir_dr7           a load at page offset 4092 split into page Q, first with an older store to Q whose address comes late, then with writes by another core to Q and to an older missing load's line
dir_dr7_sv39      dir_dr7 under Sv39 translation
dir_dr8           100 hits and 100 fully forwarded loads return at t+4 on their own port, and all 200 are checked
dir_dr9           1.7 loads and 0.8 stores per cycle when the 4-byte stores fall among the loaded lines
dir_dr10          0.35 fills per cycle with L1 hits mixed between the misses, over 10,000 cycles
dir_dr11          every victim dirty: at least 256 of 512 victims written back, fills faster than 4/44 per cycle, rate printed
dir_reset_mid     reset 1,500 to 2,000 cycles into random traffic with other cores active, then traffic again
dir_reset_first   three resets, two after traffic: every ready is 1 in the first cycle after reset, and a register read presented during reset is taken then and returns the ID. In every test, no valid output is 1 during reset or in the first cycle after it, and no ready is 1 during reset
dir_sfence        40 rounds of remapping or unmapping a page under Sv39 and SFENCE.VMA by address, all addresses or all ASIDs, then accesses that must use the new tables
dir_tlb_overlap   2 MiB pages filled over cached 4 KiB pages and the reverse, a 1 GiB page over both, accesses across the edges of adjacent superpages, and a global page over another ASID's entry, all with page tables changed without SFENCE.VMA but every mapping giving the same PA. A second thread shares the address space
dir_sfence_walk   24 rounds of a page remapped while its walk is in flight and SFENCE.VMA given 8 to 1 cycles before the walk response or in its cycle. Later accesses must use the new page, and the fence must meet a response in its cycle at least once
dir_sfence_pte    64 rounds in which the thread's own stores rewrite a leaf PTE through a page mapped onto the leaf table (another frame, invalid, read-only or unchanged), and a core SFENCE.VMA by address, all addresses or all ASIDs follows with younger accesses behind it. Accesses after the fence must use the new PTE, with a page fault where it is invalid and a store page fault where it is read-only. A third of the rounds first take the PTE line away with another core's write and slow its refill, and the fence must wait for the PTE store in some round
dir_pair_sta      160 loads that cross an 8-byte boundary and read both words as a pair, each with an older store to the second word whose address executes 8 to 17 cycles later, so the load is squashed. The store passes through every SQ position
dir_share         four threads: LQ_CAP after reset, with three hit streams beside a pointer chase, with SHARE_THRESH raised to 2,047, and with the chase stopped, each against the caps that the specification's rule gives for the classes the traffic makes (hit threads pressed, the chase miss-bound, then pressed), and SHARE_THRESH read back
================= ====================================================================

Targets
~~~~~~~

The rate tests set no issue delay, full dispatch groups, a 64-entry window,
a 40-cycle L2 without jitter and 32 credits of each class. They print a
``TARGET`` line with the measured figure and the limit.

================ ====================================================================
test             measures
================ ====================================================================
tgt_ld_st_bw     loads and stores per cycle in three windows of 20,000 cycles, each after a 2,000-cycle warm-up, two 8-byte loads to 64 resident lines for each store to 64 other resident lines, with 8-byte stores, with 4-byte stores and with a mix of 1-, 2-, 4- and 8-byte stores (targets 1.7 and 0.8 in each window)
tgt_fill_bw      line fills per cycle over 20,000 cycles after a 3,000-cycle warm-up, independent load misses to lines never touched (target 0.35)
tgt_fair         four threads, two windows of 20,000 cycles after 3,000-cycle warm-ups: threads 0 to 2 load from 16 resident lines each while thread 3 is active and idle, then while it chases pointers through 4,096 cold lines (every load a miss, checked against the fill count). Each hit thread's ratio of loads per cycle (target 0.85) and the longest wait for an LQ entry (at most 2,048 cycles)
tgt_fair_miss    four threads streaming independent load misses for 20,000 cycles after a 3,000-cycle warm-up, longest wait for an LQ entry (at most 2,048 cycles)
================ ====================================================================

Error protection
~~~~~~~~~~~~~~~~

Rows that fail against the current RTL are listed with their causes in the
known issues. ``ecc_code`` needs no RTL.

===================== ====================================================================
test                  checks
===================== ====================================================================
ecc_code              the testbench's code against the specification's column table (see Data code)
dir_ecc_load_ce       every one of the 39 bits flipped in a resident half, on each pipe: the load returns its value at t+4 with no replay, one CORRECTED event with the pipe, set, way, half and the bit's column, the counter reads 0 in t+5 and 1 in t+6, and the half reads clean after the scrub
dir_ecc_clean_refetch double errors in shared and exclusive lines: a load of the half, or an 8-byte load that takes the half's bytes from an older store kept uncommitted behind a held miss, completes with its value, the event is REFETCHED and the line is fetched again exactly once. A store's own GETM after a GETS answered shared is its upgrade and is not counted
dir_ecc_clean_snoop   double errors in clean lines: the clean recovery squashes a younger load that read the line while an older load of its thread waits at the L2, no later than the older load's result and from the younger load's ROB ID, and it clears an LR reservation on the line, so the next SC fails
dir_ecc_poison        double errors in dirty lines: the load faults at its VA, the half holds its data poisoned, later loads fault with no new event, the line leaves by a probe or an eviction with poison on exactly one beat, the half's, of the PROBE_ACK_DATA or PUTM, and no event, and the L2 answers the next miss with an error
dir_ecc_ec2           EC-2 over 16 offsets between thread 0's load of half 9 of an exclusive line with a double error and thread 1's store to half 0: the event is REFETCHED or POISONED, the store is in the trace and both threads read it, and at least one round is a dirty recovery
dir_ecc_ec3           EC-3: eight byte stores of values of both parities into a poisoned half keep it poisoned with the merged data, every later load faults, amoadd.w faults with cause 7 and leaves the word unchanged, no event, and a whole-half store or an SC clears the poison
dir_ecc_drain_merge   a partial store into a corrected half (CORRECTED by the drain, merged data written clean), into a dirty line's double error (POISONED, merged data poisoned) and into an exclusive line's double error (REFETCHED, the store lands after the refetch)
dir_ecc_amo           amoadd.w on a corrected half, on an exclusive line's double error (refetched, then performed) and on a dirty line's double error (cause 7, nothing written, POISONED), an LR of the poisoned half faults and the SC after it fails, an LR of an exclusive line's double error completes after the refetch
dir_ecc_probe         probes to I and to S and evictions of dirty lines with a corrected or a double error: corrected data leaves, a double error leaves with poison (POISONED by the probe or victim read), a probe to S scrubs a corrected half and recovers an uncorrectable one
dir_tag_ec1           EC-1: a tag flip that equals another way's tag, on each pipe: the load of the other line replays and returns its own value, TAG_REPAIRED with the copy's bit, and all three copies hold the tag again
dir_tag_repair        single flips in each copy, found by each pipe, a store, a probe, a load that waits while every MSHR is busy and a store's ownership prefetch, with the reader in the record. For the last two no miss of the set leaves and no other way of it is filled before the repair writes the way
dir_tag_ec5           EC-5: two copies flipped at different bits and three copies at different bits are repaired by majority (COPIES 101 and 111), the dirty line then answers a probe, and one bit in all three copies of a dirty line is fatal, after which the block is reset
dir_ecc_ec4           EC-4: a stuck bit in the third copy retires its way after the second repair (TAG_REPAIRED, then WAY_RETIRED), the probe is answered, the dirty line leaves by PUTM, stores and misses of the set finish; then stuck double faults retire seven ways of one set one by one (REFETCHED, then WAY_RETIRED in the UE counter), the eighth is fatal with no retirement, and after reset all eight ways hold lines
dir_ecc_inject        RAS_INJECT: a single, a double and a repeated data bit, a bit past the word, a disarmed flip, a flip lost to a Grant with error, and tag flips in each copy and in all three. The word in the RAM model is the encoded word XOR the mask, ARM clears, and the next reader reports the expected event (a lost tag of a clean line for all three copies, whose way is taken from the record)
dir_ecc_queues        six corrected halves read two per cycle (six events), halves left unscrubbed by dropped requests found again until all are clean, two pipes reading one half in one cycle (two events, pipe 0 recorded), and three tag errors at once with a repair queue of two
dir_tag_own           a store waits for an MSHR with its ownership request while thread 1 holds all of them, and the third copy of a valid way of its set is flipped meanwhile (another line of the set, or an upgrade of the flipped line): TAG_REPAIRED by the miss pipe (COPIES 100), no miss of the set and no fill before the repair, the store visible after it and read by both threads
dir_ecc_retire_lock   the second tag repair of an exclusive line's way retires it while thread 1's store drains into the line, at eight offsets: WAY_RETIRED in the CE counter, a PUTM of the line never leaves before the store's write and at least one round has one, both threads read the store, eight misses of the set finish with the retired way never written again, and a probe of the line is answered
dir_ecc_victim        a load of a corrected half of line C, made the PLRU victim of its full set, and a miss of line D of the set issued in one cycle on the two pipes, clean and dirty C, with D's fill 1 to 22 cycles after its request: one CORRECTED event (two with a victim read), D's copy of the half encoded with D's data and every half of D read right, C fetched again once when D took its way and clean afterwards, and at least one round where D takes C's way
dir_ecc_maint_stream  thread 1 drains 400 stores to six other lines of the set while a load of thread 0 finds a single or a double error: the scrub's write or the recovery's event comes by t+90 (request by t+6, 64 cycles at the head of the queue, 16 for the group and 4 for the event) while the stream still drains, REFETCHED or CORRECTED as expected, and every store visible
dir_ecc_store_first   rule 30 over eight places of thread 1's whole-half store in a stream of stores to other lines of the set, after thread 0's load reports a double error in that half of an exclusive line: when the store lands first (no refetch, store visible after the load's report) there is no event, the half holds the store's value clean, no beat carries poison, and both threads read the store before and after a probe of the line. At least one round must land the store first
dir_ecc_scrub_flip    rule 31: a dirty line's half with a single error is scrubbed after a load, and a second bit of the half is flipped 7 cycles before to 2 cycles after the scrub's write, timed from a first round without the flip. A flip before the scrub's read gives POISONED with the data as read, a flip between read and write leaves the half clean with the last written value, a flip after the write is CORRECTED by the next load, and no poisoning round may follow a clean one
dir_ecc_reserved_way  rule 32: the way of a shared line is retired by its second load-copy repair while thread 1's upgrade is held at the L2 for 80 cycles, the flip before or after the GETM: WAY_RETIRED only, and whenever the line leaves by PUTM (always when the flip follows the GETM) the Grant is installed first, the store is visible between the Grant and the PUTM, both threads read the store, and eight misses of the set never write the retired way
dir_ecc_stuck_probe   rule 33: a stuck bit in the third copy of a dirty line's way while thread 0's store to the line waits in the drain and another core reads the line 0 to 3 cycles after the store commits: TAG_REPAIRED by the drain or the probe and WAY_RETIRED (CE count 2), exactly two repair writes, a PUTM of the line, then the store's own GETM and its visibility (its lookup meets the stuck bit until the way is disabled), the read and the store finish, the store is read back, and misses of the set never write the way
dir_ecc_reset         three resets 10 to 40 cycles into traffic with scrubs, repairs and a stuck tag bit's retirement under way: in the first cycle after reset ``m_ras_irq`` is 0 and a register read presented during reset is taken and reads RAS_STATUS zero, a load waiting through the reset is dispatched in that cycle and returns its value, the counters, RAS_CTRL (0x3C) and RAS_INJECT read their reset values, nothing from before the reset is reported, and all eight ways of the set with the stuck bit hold lines
rnd_ecc_t4_1 to _4    rnd_basic at THREADS=4 with a flip every 200 cycles in a held line with no miss in flight, every fourth a double flip in a clean line, seeds 1 to 4. Every value goes through the model. RAS_CE_COUNT is at least the number of load results that surely read a single flip (the result came 8 cycles or more after the flip and 4 or more before the word's first write and the line's next miss, and no store of the thread gave it a byte of the half), RAS_UE_COUNT stays within the double flips and poisoned beats, and no fatal error comes
rnd_ecc_drain_t4_1-3  random traffic of four threads over 256 lines, 40% stores and 12% AMOs, most fills exclusive and frequent reads by other cores, with double flips aimed at the clean halves that a pending 1- or 2-byte store or aligned AMO will read, so that drain groups and AMOs stop in D3 beside other threads' groups, seeds 1 to 3. Every value goes through the model, and the store queue checkers stay quiet
tgt_ld_st_bw_ecc      tgt_ld_st_bw with one single flip after every 1,000 committed loads, figures printed with the suffix ``_ecc`` against the same limits
tgt_fill_bw_ecc       tgt_fill_bw with the same flips, in the line of the last Grant
tgt_fair_ecc          tgt_fair with the same flips in the hit threads' lines
===================== ====================================================================

Cancelled groups, failed fills and held evictions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================= ====================================================================
test                      what it drives and checks
========================= ====================================================================
dir_sq_cross_cancel_t4    thread 0's amoadd.d stops in D3 on a double flip of an exclusive line while thread 1's byte store into the same half and its younger stores to other lines drain close behind, at swept offsets that put thread 1's group in D1 in the cycle before the stop: the AMO performs once the line is fetched again, and each of thread 1's stores is visible once, in program order (also _t2 at THREADS=2)
dir_sq_cancel_state       a byte store whose GetM Grant brings its half with a double flip stops in D3 while the next group of its thread, a hit on an exclusive line, is in D2, at swept spacings: every store is visible once and in order, and no line state is written for the cancelled group (the store queue checker's locked-state-write assertion)
dir_sq_stop_beside_miss   a byte store stops in D3 on a double flip of an exclusive line while the next group of its thread, a store to an absent line, misses in D2 and sends its GetM, at swept spacings and with that GetM's Grant clean or failed and sent at once, at the L2's latency or held until the first store is visible. A round counts as the case when the GetM leaves one cycle later after the first store's commit than a lone group's GetM after its own, and each variant must reach it. The first store is visible once after its line is fetched again, the later stores once and in order, loads after a FENCE read them, and no round hangs. A failed GetM sent after the thread's restart drops its store with ST_ERROR and ``m_st_error``, the drop falling between its neighbours' visibility. For a failed GetM sent before the restart the interface specification does not say whether the restarted group's request is still the store's own, so the test accepts the drop or a second GetM that writes the store with ST_ERROR clear, and prints which it saw (also _t4, thread changing each spacing)
dir_err_join_freed_t1     a load's Grant carries an error, and two older loads of an absent line issue on both pipes at swept delays, so that one allocates the freed MSHR and the other joins it in the cycle of the error event: only the younger load takes the access fault, and both older loads return their data (also _t4)
dir_probe_retire_wait     set 11 full of shared lines, a way retired by its second load-copy flip while its eviction waits for a held upgrade, then a probe of an unrelated shared line: the probe is answered within 24 cycles, the listed waits rounded up, and also in a control round with no retirement (also _t4)
dir_mis_tval_part1        a 2-byte load at offset 0x3F whose part 0 hits and whose part 1 misses with a Grant error: access fault with tval part 1's VA
dir_pair_err              a misaligned load at the end of a line whose two lines are absent, at six sizes and offsets, with the first Grant of one line failed 40 cycles before or after the other line's clean Grant: access fault with the failed part's VA as tval, and the same load then returns the reference model's value. Also part 0 joining an older load's miss, and one part waiting for an older byte store's held data or, across a page under Sv39, for a 300-cycle walk while the other part's Grant fails. When both Grants fail, tval must be part 0's VA. Control rounds with clean Grants must return the model's value (also _t4 and _t2)
dir_ecc_scrub_fill_way    a load's fill with a single flip queues a scrub of way 0 while a store's fill of the same set writes way 1, the two Grants 0 to 47 cycles apart: the scrub and the fill are both done, and the fill-write checker stays quiet (also _t4)
dir_err_store_coalesce    store A to an absent line commits and its GetM's Grant carries an error, while two later stores of the line (one inside A's word) commit 0 to 29 cycles later: A is dropped with ST_ERROR and ``m_st_error``, each later store committed after the GetM is visible once, in order, and read back after a FENCE (also _t4, thread changing every two rounds)
dir_recover_upgrade       a line in S with a double flip in one half, a store's upgrade GetM held at the L2, then a load of the bad half: one REFETCHED event and no WAY_RETIRED, the line invalidated before the Grant, every access right after it, one fetch only (also _t4)
dir_recover_probe_wait    a clean recovery of line B whose eviction waits behind a retirement held by an upgrade or behind B's own held upgrade, then probes of B and of an unrelated line at eight timings: both answered with PROBE_ACK within 24 cycles, and every word of B right after the Grant (also _t4)
dir_probe_wb_full         four PutMs held without PUT_ACK, a dirty line retired whose eviction needs a writeback entry, and a probe of an unrelated line: the probe is answered within 24 cycles before any PUT_ACK, and the retired line's PutM follows the first PUT_ACK (also _t4)
dir_repair_probe          a dirty line with a flip in load copy 0 from RAS_INJECT, a load of it on pipe 0, and a probe of the line to I with another core's write or to S, sent 0 to 15 cycles after the load's release: the probe answered with the model's data, every load value right, TAG_REPAIRED with all three copies holding the tag after a probe to S, TAG_REPAIRED or no event after a probe to I, and at least one probe of each kind writing the way's state in the cycle of the repair's tag write (also _t4)
dir_repair_victim         the same line made the PLRU victim of its full set, and a miss of another line of the set on pipe 1 released 0 to 15 cycles after the load: every load value right, TAG_REPAIRED with all three copies holding the tag unless the line left by PutM, and at least one victim of the set chosen in the cycle of the repair's tag write, which the L1D checker requires to be another way (also _t4)
========================= ====================================================================

Prefetcher
~~~~~~~~~~

``+pf=XX`` makes the testbench write PF_CTRL after every reset with the byte
``XX`` (hex) for every thread and RSV at its reset value, or at
``+pf_rsv=N``. ``+pf=83`` turns on stride and next-line prefetch at distance
8. The rows named ``_pf`` run the random tests of four threads, two parameter
sweeps with few MSHRs, the litmus suite and the three targets that way, with
the same thresholds. In tgt_fill_bw_pf only fills of lines that loads read
count. Such a test prints PERF_PF_GETS and PERF_PF_USEFUL at its end, and a
random test over the cold lines with no reset in the middle fails if no
prefetch was sent. The directed tests take GETS and GETM from the L2 BFM's
log, record PUTM, Grants and the first load issue of each line at the ports,
and tell a prefetch from a demand miss by which lines the test accesses.

=================== ====================================================================
test                checks
=================== ====================================================================
tgt_pf_stream       one thread, 40-cycle L2, at most eight loads in flight, 8-byte loads in order through 1 MiB in 2 MiB pages under Sv39. Loads per cycle with stride prefetch at distance 8 (target 1.0) and the share of lines covered (target 0.9), where a line is covered when its GETS left before the first load of the line issued or it needed none. The same stream without prefetch over 64 KiB is printed
tgt_pf_stream_4k    as tgt_pf_stream over 256 KiB in 4 KiB pages, neighbouring pages swapped, no threshold
tgt_pf_stream_s192  as tgt_pf_stream with a stride of 192 bytes, no threshold
tgt_pf_stream_m64   as tgt_pf_stream with a stride of minus 64 bytes, no threshold
dir_pf_dirty_victim every line of the L1D dirty except in the odd sets from 33 up, which are clean. 32 paced load misses and store drains to even sets, whose next lines fall in the odd sets. No GETS may reach a dirty odd set and no odd set may send PUTM, PERF_PF_GETS must equal the next-line GETS, and some prefetch must reach a clean odd set. The same accesses run without prefetch after a reset, and demand load and drain latencies with prefetch may exceed those without by at most 10% plus 2 cycles
dir_pf_reserve      PF_CTRL after reset and after writes of DIST 0 and of RSV above its range. For RSV from 0 to MSHR_ENTRIES - 1, a next-line prefetch must be sent when its trigger leaves more than RSV MSHRs free and dropped when it leaves exactly RSV, with PERF_PF_GETS to match. Then every MSHR is held busy, four loads wait for one, and a second thread's hit stream offers stride prefetches while the MSHRs are freed one by one: no prefetch GETS may leave before the last waiting load's GETS or a waiting store's GETM, and some must leave after them
dir_pf_reserve_m4   dir_pf_reserve with four MSHRs
dir_pf_join         twelve prefetches held at the L2. Another thread's load joins (PERF_PF_USEFUL counts it once, and a later hit does not), or its store meets the MSHR and writes the line after a unique Grant without GETM (a later load counts as useful) or with one GETM after a shared Grant. Then two loads of one prefetched line in one cycle count once. One GETS per line
dir_pf_upgrade      24 rounds in which thread 0's next-line prefetch of P is granted shared and its store to P then upgrades the line with one GETM, while thread 1 hits its own lines on both pipes. The store's start and P's latency are swept so that loads of thread 1 on pipe 0 and on pipe 1 are issued in the upgrade's tag-write cycle (two cycles after the last Grant beat), and both cases must be reached. The store and the other hits leave PERF_PF_USEFUL alone, the first loads of P afterwards raise it by one and return the store's value, and its total must equal the testbench's count of prefetched lines loaded after their GETS. dir_fill_hit_result runs these rounds again and checks every pass of thread 1
dir_fill_hit_result thread 1's eight lines are placed in sets 32 to 39, four in way 0 and four in way 4 by the testbench's PLRU model. Four of them evict a line of a full set, and in two of those sets a hit first moves the victim from way 0 to way 4. Then 24 rounds in which thread 0's load misses a cold line while thread 1 hits its lines on both pipes, with the load's start and the line's latency swept, and the rounds of dir_pf_upgrade. Each pass of thread 1 is predicted as a replay when it is issued the cycle after a Grant beat and reads a bank that the beat writes, when it is on pipe 1 and pipe 0 reads another word of its bank (the LSU's own replays included), or when it is issued in the tag-write cycle and the way model holds its line in the fill's way of another set, and as a result otherwise. A replay that was not predicted and a predicted one that did not happen both fail, each replayed load must commit the reference model's value, and m_ld_ready may be low only in a cycle in which a replay of the LSU enters that pipe. Each part must reach a tag-write replay and a result in the tag-write cycle on each pipe and a bank replay for each beat, and prints its counts
dir_pf_probe        another core writes a line whose prefetch GETS is held, so the probe to I meets the MSHR, and the Grant's new value is read without a second GETS. Another core writes or reads a prefetched line 0 to 7 cycles after its Grant: after a probe to I the next load misses and is not useful, after a probe to S it hits and is
dir_pf_grant_err    Grant errors on prefetches: with no waiter nothing is reported and the line misses again, and a load that joined takes an access fault at its VA. ST_ERROR stays clear
dir_pf_victim       a set of eight clean lines, and a second thread's misses whose next lines fall in the set, while the first thread holds an LR reservation in the set (its held SC must succeed), runs AMOs or drains stores into the set, or waits on a held miss of the set. Every line of the set is read back under the reference model
dir_pf_reset        four threads with every prefetcher on and random traffic, reset once prefetch GETS have left. In the first cycle after reset every ready is 1 and a PF_CTRL read presented during reset is taken and returns the reset value, and both counters read zero
dir_reset_mid_pf    dir_reset_mid with ``+pf=83``, so the prefetcher is on before the reset and again after it
=================== ====================================================================

The tests below check the prefetch GETS against a prefetch model. The model
is written from the interface specification (section Prefetch) and keeps,
for each thread, PF_CTRL as the register holds it and the stride table of
eight entries. It takes one training record per load, with the load's
thread, PC hash, virtual address, physical page and page size from the
testbench's own translation. The record order is the order in which the
core BFMs issued the loads, by cycle and pipe 0 first, which is the order of
the first passes when every first pass hits or misses. It applies the table
update, the pair and queue rules of one cycle, the targets and the page and
MMIO rules, and drops a target to a line that the test has read or
prefetched already, as the miss pipe would. It does not model the request
queue's occupancy or the miss pipe's resources, so the tests that compare
the lists either run one load at a time and wait until no miss has been
outstanding for 40 cycles, or keep the MSHRs and credits ample. A GETS
counts as a prefetch when no load of its line issued before it. Where loads
run free, a first pass can replay for a reason other than a miss, and the
model then takes the passes from the wakeup ports with their result or
replay four cycles later: a pass trains when it returns a result, or when it
replays and its line had no fill written before it entered the pipe. The model's
own test (``pf_model``) feeds it records worked by hand from the
specification and checks every target line.

==================== ==============================================================================
test                 checks
==================== ==============================================================================
dir_pf_stride        strides of 8, 64, 192, 1,024 and minus 64 bytes at distances 1, 8 and 15, one load at a time under Sv39. A stream runs in a 4 KiB page when every target stays in it (8, 64 and minus 64 bytes, and 192 bytes at distance 1) and in a 2 MiB page otherwise. The prefetch GETS must be the model's lines, in order
dir_pf_next_line     NEXT alone: a miss that allocates requests the next line, a hit, a hit on a prefetched line and a load that joins a held miss do not, a next line already held is not fetched again, and the last line of a page requests nothing. Then 48 loads over 24 lines
dir_pf_page          under Sv39 and then Sv48: streams that reach the end of a 4 KiB page and go on in the next page, mapped elsewhere, streams across 4 KiB boundaries in 2 MiB and 1 GiB pages, across a 2 MiB boundary in a 1 GiB page, and up to the end of a 2 MiB page
dir_pf_large_stride  strides of 9,216, 6,144 and minus 9,216 bytes in a 2 MiB page request nothing. The same entry then learns a 1,024-byte stride and prefetches
dir_pf_replay_train  four streams of 256 8-byte loads of one PC, two a cycle, at distances 8 and 15, with some lines held 120 cycles at the L2. Loads miss and replay after the fill while younger loads of the PC train, and both pipes carry the PC in one cycle. The model takes each load's training pass from the ports (below), and the prefetch GETS must be its lines in order
dir_pf_mmio          streams up to an MMIO region over the upper half of each page of a block, down to one over the lower quarter, and up to a region of one word in each line of the upper halves. The prefetch GETS must be the model's lines, which leave out every line with an MMIO byte
dir_pf_mmio_move     two threads with stride streams, and each round region t moved over the eight lines ahead of thread t's stream, with the write swept over 24 cycles after the training of the first target in the region. No GETS to those lines from the cycle after the write takes effect, some before it, and in every round a target in the region trained at most 12 cycles before the write
dir_pf_ctrl          PF_CTRL after reset and after 24 random writes (DIST 0 reads 1, RSV above MSHR_ENTRIES - 1 reads MSHR_ENTRIES - 1, bits 8t+3 and 8t+2 and the bytes of absent threads read zero). PERF_PF_GETS and PERF_PF_USEFUL against the testbench's counts over a stream, with two loads of one prefetched line in one cycle. A write of another thread's byte or of the same value keeps the stride entry, and a changed byte or a park clears it
dir_pf_ctrl_m4       dir_pf_ctrl with four MSHRs, where RSV resets to 1
dir_pf_clear_queue   four threads. Threads 0 and 1 run stride streams at distance 15 into cold pages, their even and odd loads under two PCs, while threads 2 and 3 drain stores, which keeps the miss pipe busy. 18 rounds then change thread 0's byte, park thread 0 or rewrite or change MMIO1_BASE, 0 to 5 cycles after the last load. A queue model takes each target of the prefetch model three cycles after its training pass ends at the ports, lets the heads leave in cycles in which the drains and load misses leave the miss pipe free, and gives each thread's queued lines at the clear. A round in which the cleared queues hold none fails. No prefetch GETS of a removed target may leave more than 4 cycles after a PF_CTRL write or a park, or more than one cycle after an MMIO write, which removes the targets of passes that ended three cycles or more before it. Thread 1's queued lines must still be sent after a write of thread 0's byte
==================== ==============================================================================

Spike traces
~~~~~~~~~~~~

spk_memcpy, spk_list, spk_hash, spk_misalign, spk_atomic, spk_forward and
spk_queue replay the trace of the program of the same name.

Litmus
~~~~~~

litmus_enum_sb, _mp, _lb, _iriw, _2p2w, _sb_fence and _mp_line check the
enumerator against each test file, without the RTL. litmus_sb, litmus_mp,
litmus_lb, litmus_iriw, litmus_2p2w, litmus_sb_fence and litmus_mp_line run
each test 1,000 times in a THREADS=4 build.

Ordering corner cases
~~~~~~~~~~~~~~~~~~~~~

===================== ======= ====================================================================
test                  threads checks
===================== ======= ====================================================================
dir_sibling_drain     2       thread 0 loads a cold line A and then B, thread 1 stores B and then A while load A waits. Never A new with B old
dir_half_cover        2       an 8-byte load half covered by its thread's held 4-byte store while thread 1's store to the other half drains. The low half is the own store's. Then both halves stored by the two threads within 3 cycles must both land
dir_flush_amo_lock    2       thread 1 flushed 0 to 5 cycles after the Grant of thread 0's AMO to the line that thread 1 loads and stores. The AMO returns the old value
dir_mdp_late          1       the middle of three same-address stores has its address held back. The load commits the middle store's data, and a load that forwarded from the oldest is squashed
dir_split_tlb_probe   1       Sv39 load at page offset 0xffc, second page behind a 400-cycle walk, another core writes the first line and then the second page. Never a new second part with an old first part
dir_wb_refetch        1       a dirty line evicted and read again while its PutM and PutAck are late, then dirtied again and written by another core. Reloads return the line's last value
dir_squash_replace    2       the second review's R2-2 case with a late squash answer. Never new y with old x
dir_sc_amo_forward    1       SC without reservation fails, AMO ADD 1 on 5 gives 5 and then 6, SC after LR succeeds to any word of the line, SC after another core's write fails, and younger loads see exactly that
dir_mshr_starve       4       threads 1 to 3 keep every MSHR busy with misses, a store of thread 0 to a cold line takes one of the next five MSHRs freed
dir_sta_ls0           1       a load issued 0 to 3 cycles after an older store's address returns the store's data
===================== ======= ====================================================================

Protocol races, replacement and miss-path errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are named after the cases of the protocol note. The L2 model can
hold the misses of a line unserved, keep request credits back, and fail the
Grants of a line or the next uncached read, and the tests use that to place
a probe or an error at the moment they need. Each test fails unless its case
was reached. The tests named after the later counterexamples also hold a
store address or a load issue until a chosen cycle, and have the L2 model
send a PutAck or a probe in a chosen cycle. Where such a test places an
operation at a store's D1, it takes D1 as three cycles before the store's
visibility record, with the commit-to-visibility time measured on a line held
unique at the start of the test.

================================= ======= ====================================================================
test                              threads checks
================================= ======= ====================================================================
lvl_dir_probe_meets_getm          1       a probe to I meets GetM A with A held S and a younger load of A executed behind a held miss of Y. Another core then writes Y, so Y returns the new value and the younger load must commit the other core's value of A. The Grant brings that value with the store in it
lvl_dir_probe_meets_gets          1       a probe to I meets GetS A with A in I. The load returns the value written after the probe
lvl_dir_getm_without_data         1       a store to a line the L1D dropped silently from S. The Grant carries the whole line and the store lands in it
lvl_dir_miss_on_writeback         1       a load of a line whose PutM waits for a late PutAck sends no GetS before the PutAck and returns the stored value
lvl_dir_probe_unsent_putm         1       with one request credit, a GetM holds back its victim's PutM, and every line of the set is probed. All eight answers carry data, and no PutM is sent. Then 32 rounds place the return of the one credit around the probe of a line whose PutM waits, from 2 cycles before to 3 after its arrival and, behind three probes of dirty lines of the set, from 1 to 24 after it, each of -2 to 3 and 1 to 7 reached. Either the PutM started first and the answer follows PutAck without data, or the probe takes the entry and no PutM follows. The line's data leaves in exactly one message. Some round must return the credit between the probe's arrival and its answer while the probe takes the entry
lvl_dir_probe_frees_writeback     1       as above, with a load waiting on the writeback entry when another core reads the line. The load is woken and returns the stored value
lvl_dir_probe_unsent_get          1       with one request credit kept back after a GetS of another line, a store to A in S waits with its GetM unsent, and in odd rounds a load of A, dropped silently from S, with its GetS unsent. Another core's write of A is probed 60 cycles later, in all 8 rounds. The answer has no data, the request leaves only after the credit returns, the Grant brings the other core's value, and the store lands over it
lvl_dir_probe_passes_putm         1       a probe sent after the first PutM beat with PutAck held back is answered only after PutAck, without data. The build has one request credit, and the credit sweep of lvl_dir_probe_unsent_putm follows
lvl_dir_probe_passes_grant        2       a probe to I sent 1 to 4 cycles after the GrantAck of a store's GetM is answered, and the store and the other core's write both land. GrantAck leaves no earlier than 3 cycles after the last Grant beat, the cycle after the tag write when the accept cycle counts as the first fill stage
lvl_dir_probe_on_lock             1       probes meet an AMO lock and a drain lock. The answer carries the locked write and comes at most 8 (AMO) or 4 (drain) cycles, plus one for the banks, after an unlocked probe's
lvl_dir_evict_clears_reservation  2       thread 1's loads evict thread 0's reserved S line, then another core writes it. The SC fails
lvl_dir_evict_executed_load       2       thread 1's loads evict a line read by thread 0's younger load behind a held miss. The eviction squashes the load before any probe
lvl_dir_putm_behind_busy_line     1       GetM A held with A S, PutM B behind it, then the L2 model probes B and A to I in the next two cycles. The probe of B is answered after PutAck B and without data, and the probe of A after it. The L2 model grants A only after both answers, and both stores and both other-core writes land. The build has one request credit, and the credit sweep of lvl_dir_probe_unsent_putm follows
lvl_dir_fill_in_cam               2       thread 0's load misses on A, which comes in S. Thread 1's store to A reaches D1, or its load of A LS1, 1, 2 and 3 cycles after the last Grant beat, each reached. No second GetS, no GetM before the fill's tag write, and after another core's write both threads read its value. Then 12 rounds start thread 1's AMO to A from 5 cycles before to 6 after the last beat of the Grant of GetS A, with 0, 1 and 2 cycles after it each reached. GetM A leaves once and never before the fill's tag write
lvl_dir_probe_lock                2       A is M with the other seven ways of its set reserved by thread 1's held misses, and thread 0's load miss on B, whose only victim is A, reaches LS1 0 to 9 cycles after another core's read of A is probed. A's data reaches the L2 exactly once, the read returns the stored value, and A then reads it too
lvl_dir_lock_same_cycle           2       as above, with B's LS1 in the cycle a probe to I of A arrives and in the next cycle, and then in the cycle of the D1 of thread 0's store to A. The other core's write and the store both land. When B's LS1 is in or after the D1, GetS B leaves after the store is visible, and A is written back once, with the stored value and no GetM A
lvl_dir_snoop_in_pipe             2       thread 0's load of Y waits at the L2 model while its younger load of A reaches LS2 from 2 cycles before to 2 after thread 1's write of A, and in the write cycle in some round. Another core then writes Y, and the younger load must commit thread 1's value
lvl_dir_wake_same_cycle           2       A is evicted dirty and the L2 model holds PutAck A, then sends it from 2 cycles before to 2 after the D1 of a store to A, and in that cycle in some round. The store becomes visible within 100 cycles of the later of the two. Then thread 0's load misses on A and thread 1's store to A reaches D1 from 2 cycles before to 1 after the last beat of the Grant, which brings A in S, each reached. The store becomes visible within 100 cycles of the later of D1 and that beat
lvl_dir_fill_guard                2       thread 0's held misses reserve seven ways of a set and its older load of A the eighth, then thread 1's store to B of the set commits with no victim. After A's fill the load of A and the store both complete within 2,000 cycles, GetS A and GetM B are each sent once, and GetM B leaves no earlier than the fifth cycle after A's tag write (the victim choice itself is not seen at the ports)
lvl_dir_writer_gets_mshr          4       build with 4 MSHRs. Threads 0 to 2 stream load misses, and thread 3 commits a store to a cold line with every MSHR busy, 8 times. Its GetM must use one of the first three MSHRs freed from three cycles after its D1, and in some round a load is given a freed MSHR first
lvl_dir_pf_demand_first           2       thread 0's next-line prefetch and thread 1's load miss, whose LS1 is swept from 6 cycles before to 6 after the prefetch's turn in the miss pipe, 13 rounds. The load's GetS leaves as many cycles after its issue as with the prefetcher off (measured at the start), plus only cycles in which the request channel carries another beat. In some round the prefetch is dropped or its GetS leaves next to the load's
lvl_dir_pf_fill_wakes             2       the L2 model holds thread 0's next-line prefetch of P. Thread 1's load of P reaches LS1 1, 2 and 3 cycles after the last Grant beat, each reached, or thread 1's store to P commits while the GetS waits. The load completes without a second GetS, and the store's GetM leaves once, after the fill's tag write
lvl_dir_pf_miss_pipe_lock         2       build with 4 MSHRs. A is S, thread 1's held misses fill every MSHR and thread 0's store to A waits for one. One miss is released, and another core's write of A is probed 1 to 5 cycles after the freed MSHR's last Grant beat, each reached. A load of A after the probe returns the other core's value, GetM A leaves once, and A ends with both writes
lvl_dir_pf_credits                2       build with 3 request credits, kept back during each round. Two stride prefetches of threads 0 and 1 reach the miss pipe a cycle apart. With all three credits free both are sent, and with one taken by a held miss exactly one is sent and a later demand miss still finds a credit
lvl_dir_pf_joined_probe           2       the L2 model holds a prefetch of P, which it records as shared, and another core writes P before and after a load of P joins it. The probe is answered without data before the Grant, the joined load returns the new value without a GetS of its own, and a write after the Grant invalidates P
lvl_dir_pf_grant_error            2       the Grant of a prefetch fails. With no load joined there is no fault and ST_ERROR stays clear, and the next load of P sends a GetS and returns P's value. With a joined load, that load takes an access fault at its address
lvl_dir_pf_train_pair             2       both threads train a stride prefetcher on four resident lines with their loads released in the same cycles, 12 rounds. Thread 1 reads another word of its lines, so that a load pair in one cycle meets no bank conflict. Each thread's fourth load sends its stride prefetch, because only records of one thread and one entry displace each other. In some round both fourth loads return their results in one cycle
dir_plru                          1       24 rounds of loading the line installed last and then storing to a new line of its full set of dirty lines. The PutM never names the line used last
dir_err_grant_load                1       a load whose Grant fails takes an access fault at its address, the failed Grant gets its GrantAck, and the next load of the line asks the L2 again
dir_err_store_own                 1       a committed store whose GetM fails is dropped, m_st_error and ST_ERROR are set, a load returns the old value, and writing ones clears the bit
dir_err_uc_read                   1       an MMIO load whose uncached read fails takes an access fault, and the next read does not
dir_err_atomic_grant              4       every thread at once runs each AMO function and SC on W and D to a line of its own, absent or held S, whose Grants fail. Each returns a store/AMO access fault with its VA as tval, writes nothing, and leaves ST_ERROR and m_st_error clear. The same atomic then runs without the error
dir_err_atomic_grant_sv39         2       the same under Sv39 in S mode, with tval the virtual address
================================= ======= ====================================================================

Coverage holes
~~~~~~~~~~~~~~

Tests named ``cov_*`` reach RTL that the coverage run found unreached. Their
expected values come from the specification and from events counted on the
ports, never from the design.

===================== ======= ====================================================================
test                  threads checks
===================== ======= ====================================================================
cov_csr               1       every register and unused offset after reset (ID, STATUS active bits, SHARE_THRESH 256, MDP_INTERVAL 65,536, zero counters), the read-write registers written and read back, ID and PERF_LOADS unchanged by a write, ST_ERROR unchanged by ones, unused offsets zero after a write, RAS_STATUS, RAS_INJECT and both error counters zero and RAS_CTRL 0x3C after reset, RAS_STATUS still zero after a write with nothing recorded, RAS_CTRL written back as its five enables with FATAL reading 1, RAS_INJECT written back as its fields, armed and disarmed, with no fill between, and both counters zero after a write. Then 600 plain loads and stores with probes: PERF_LOADS, PERF_REPLAYS and PERF_PROBES equal the load results, replays and probes seen on the ports, PERF_STORES lies between the visible writes and the committed stores, PERF_SQUASHES is at least the squash requests raised, and PERF_FILLS is nonzero and at most the Grants. No error is recorded or counted by the traffic and ``m_ras_irq`` stays 0
===================== ======= ====================================================================

Unit tests
~~~~~~~~~~

================ ============================================ ====================================================================
test             parameters                                   run
================ ============================================ ====================================================================
unit_lq_1        THREADS 4, LQ 72                             20,000 cycles, seed 1
unit_lq_32       THREADS 4, LQ 32                             20,000 cycles, seed 2
unit_lq_t2       THREADS 2, LQ 96                             20,000 cycles, seed 3
unit_lq_t1       THREADS 1, LQ 32                             20,000 cycles, seed 4
unit_lq_rinit    THREADS 4, LQ 72                             10,000 cycles from random state, seed 5
unit_sq_1        THREADS 4, SQ 48                             20,000 cycles, seed 1
unit_sq_t1       THREADS 1, SQ 16                             20,000 cycles, seed 2
unit_sq_t2       THREADS 2, SQ 64                             20,000 cycles, seed 3
unit_sq_tval     THREADS 4, SQ 48                             60 groups per thread, seed 1
unit_sq_tval_t1  THREADS 1, SQ 16                             60 groups, seed 2
unit_sq_tval_t2  THREADS 2, SQ 64                             60 groups per thread, seed 3
unit_sq_tval_s16 THREADS 4, SQ 16                             60 groups per thread, seed 4
unit_sq_tval_sc  THREADS 4, SQ 48                             with SCs, seed 5
unit_sq_tval_err THREADS 4, SQ 48                             ST_ERROR checked, seed 6
unit_miss_1      16 MSHRs                                     20,000 cycles, seed 1
unit_miss_4      4 MSHRs                                      20,000 cycles, seed 2
unit_miss_rinit  16 MSHRs                                     10,000 cycles from random state, seed 3
unit_miss_viol   16 MSHRs                                     the L2 sends an uncached read and write response, a PutAck and Grant beats that nothing asked for, and one probe past its credits. The miss checker must flag each
unit_miss_pf_1   16 MSHRs                                     20,000 cycles with prefetch requests and moving MMIO regions, seed 5
unit_miss_pf_4   4 MSHRs                                      150,000 cycles with prefetch requests and moving MMIO regions, seed 6
================ ============================================ ====================================================================

Parameter sweep
~~~~~~~~~~~~~~~

Nine points of the parameter space run random traffic with every checker and
the reference model. They take in the corners of the ranges and odd sizes, at
which the SQ partitions, the LQ and the MSHR pool are not powers of two.

===================== ======= ==== ==== ===== ============================
test                  THREADS LQ   SQ   MSHRs stimulus
===================== ======= ==== ==== ===== ============================
swp_t1_lq33_sq16_m5   1       33   16   5     rnd_basic, seed 1
swp_t1_lq96_sq64_m16  1       96   64   16    rnd_basic, seed 2
swp_t2_lq32_sq24_m5   2       32   24   5     rnd_basic, 1,000 ops, seed 3
swp_t2_lq96_sq64_m16  2       96   64   16    rnd_basic, 1,000 ops, seed 4
swp_t2_lq60_sq40_m8   2       60   40   8     rnd_atomic, 1,000 ops, seed 5
swp_t4_lq32_sq16_m4   4       32   16   4     rnd_basic, 600 ops, seed 6
swp_t4_lq95_sq60_m13  4       95   60   13    rnd_basic, 600 ops, seed 7
swp_t4_lq48_sq32_m6   4       48   32   6     rnd_probe, 600 ops, seed 8
swp_t4_lq33_sq20_m5   4       33   20   5     rnd_atomic, 600 ops, seed 9
===================== ======= ==== ==== ===== ============================

``make lint`` and ``make elab`` also take two corner builds beside the shipped
ones: THREADS=4 with LQ 32, SQ 16 and 4 MSHRs, and THREADS=2 with LQ 96, SQ 64
and 16 MSHRs (``CORNERS`` in the Makefile).

Cover points
------------

Each case below must be reached by some test. The last column says how the
test shows that it was reached:

- *reach check*: the test fails when the case never occurred (directed tests
  report ``dir: the case was never reached``),
- *race counter*: the miss-handling testbench counts the race from internal
  registers and fails when the count is zero,
- *count check*: the test fails unless a stated number of cases were checked,
- *values only*: the test checks the outcome, but not that the timing of the
  case actually occurred,
- *rate*: the test measures a figure against its target,
- *by construction*: the test drives the case itself, so it occurs in every
  run,
- *not counted*: random traffic can create the case, but no test counts it,
- *not reached*: no test creates the case yet.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - case
     - test
     - shown by
   * - A sibling store drains between a younger load's execution and an older load's completion
     - dir_sibling_drain, unit_lq_1
     - reach check (store B visible while load A has no result), directed case in the unit
   * - An 8-byte load is half covered by its own older 4-byte store while a sibling store to the other half drains
     - dir_half_cover
     - reach check (the sibling store drained while the load had no result)
   * - One thread is flushed while another holds a line locked for an AMO
     - dir_flush_amo_lock
     - reach check (flush while the AMO had no result). The lock itself is not visible at the ports
   * - A store-set mispredict is caught only after the load forwarded from an even older store
     - dir_mdp_late, unit_lq_1
     - reach check (the load returned the oldest store's data), directed case in the unit
   * - A page-crossing load misses the TLB on its second half while a probe hits its first line
     - dir_split_tlb_probe
     - reach check (both external writes served while the load had no result)

Design-review rows
~~~~~~~~~~~~~~~~~~

The Design review names a covering test for each row. The table below gives
the tests that reach the failing case as the files stand.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - row
     - test
     - shown by
   * - DR-1
     - dir_dr1, unit_lq_1
     - values only. The same-cycle issue is not confirmed
   * - DR-2
     - dir_dr2, dir_half_cover (second part)
     - reach check in dir_dr2 (the two read-modify-writes of one half are visible within 8 cycles). 4-byte stores to the two halves of a word, as in dir_half_cover, need no read
   * - DR-3
     - unit_miss_1, unit_miss_4
     - reach check. The unit fails unless loads attach to a fill between its MSHR's release and its tag write. A second GetS for the line fails its L2 model's checks
   * - DR-4
     - dir_dr4, unit_lq_1
     - values only, with the watchdog for a lost wake. Directed case in the unit
   * - DR-5
     - dir_dr5
     - reach check (the sibling AMO squashes the younger load), and the SC after it fails
   * - DR-6
     - rnd_flush_mmio_1
     - values only. It flushes at random among AMOs, SCs and MMIO loads. The core BFM fails on any flush or squash of a started micro-op, and the L2 BFM counts one uncached read per started MMIO load
   * - DR-7
     - dir_dr7, dir_dr7_sv39, unit_lq_1
     - values only at the top level, directed case in the unit
   * - DR-8
     - dir_dr8
     - count check (200 load-to-use latencies)
   * - DR-9
     - dir_dr9, tgt_ld_st_bw
     - rate
   * - DR-10
     - dir_dr10, tgt_fill_bw
     - rate
   * - DR-11
     - dir_dr11
     - count check (256 PutM) and rate
   * - R2-1
     - dir_wb_refetch, unit_miss_1
     - values only at the top level, race counter in the unit
   * - R2-2
     - dir_squash_replace, unit_lq_1
     - reach check, directed case in the unit
   * - R2-3
     - dir_sc_amo_forward
     - values only
   * - R2-4
     - dir_mshr_starve, unit_miss_1
     - reach check (every MSHR busy at the store's commit)
   * - R2-5
     - tgt_fill_bw
     - rate
   * - R2-6
     - dir_sta_ls0
     - reach check (load issued two cycles after the store address)

Protocol races
~~~~~~~~~~~~~~

The rules are those of the L1D to L2 protocol note, section Settled rules.
rnd_probe_1 and rnd_probe_2 create probes at random at the top level but
count no race. The directed tests named after the protocol note's
counterexamples show their races at the top level from port events, and the
miss-handling unit testbench shows the others from internal registers.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - case
     - test
     - shown by
   * - A probe meets an outstanding GetS (rule 1)
     - unit_miss_1, rnd_probe_1
     - not counted
   * - A probe meets a GetM from S (rule 2)
     - unit_miss_1
     - race counter
   * - A probe to S meets an E line (rule 3)
     - unit_miss_1, rnd_probe_1
     - not counted
   * - A probe takes a writeback entry before its PutM (rule 4)
     - unit_miss_1
     - race counter
   * - A probe waits for the PutAck of a sent PutM (rule 5)
     - unit_miss_1
     - race counter
   * - No probe between Grant and GrantAck (rule 6)
     - L2 models of both levels
     - kept by the L2 models. The miss-handling checker checks the GrantAck
       cycle and one GrantAck per Grant in every test
   * - A line with an MSHR is never a victim (rule 7)
     - none
     - not reached as a case
   * - A store meets an outstanding GetS (rule 8)
     - random tests
     - not counted. A second request for the line fails the L2 BFM's checks
   * - A miss finds its line in the writeback buffer (rule 9)
     - dir_wb_refetch, unit_miss_1
     - race counter in the unit
   * - An error Grant drops an S copy (rule 10)
     - unit_miss_1, rnd_err_1
     - race counter in the unit
   * - A probe to S takes dirty data
     - unit_miss_1
     - race counter
   * - A probe meets a line locked by a drain or an AMO
     - unit_miss_1
     - race counter. No top-level test creates it
   * - An eviction of a line that holds an LR reservation or that executed loads have read
     - rnd_atomic_1, unit_sq_1, unit_lq_1
     - not counted
   * - A PutM follows a GetM that waits for a busy line, and two probes queue behind its PutAck (rule 5 and the L2 rules)
     - lvl_dir_putm_behind_busy_line
     - reach check (both probes sent after the first PutM beat and before PutAck, the Grant after both answers)
   * - A store's D1 or a load's LS1 meets a fill between its last beat and its tag write (rule 9)
     - lvl_dir_fill_in_cam, unit_miss_1
     - reach check for each of the three cycles after the last Grant beat
   * - A probe lock holds off the victim choice of a miss whose only victim is the probed line (rule 12)
     - lvl_dir_probe_lock
     - reach check (the miss in LS1 between the probe's arrival and its answer, with seven ways reserved)
   * - A probe lock or a drain lock counts for the victim choice in the cycle it is taken (rule 13)
     - lvl_dir_lock_same_cycle
     - reach check (LS1 in the probe's arrival cycle and the next, and in the cycle of the drain's D1)
   * - A snoop event meets a load in LS1 to LS3 (rule 14)
     - lvl_dir_snoop_in_pipe
     - reach check (LS2 in the cycle of the sibling's visibility record)
   * - A wake event comes in the cycle in which D1 records its wait (rule 15)
     - lvl_dir_wake_same_cycle
     - reach check (PutAck in the cycle of the store's D1)
   * - A way is no victim in the four cycles after its fill (rule 16)
     - lvl_dir_fill_guard
     - reach check (the store waits for a victim across the fill). The victim choice is seen only through the GetM that follows it
   * - A waiting writer gets an MSHR after at most two load grants (rule 19)
     - lvl_dir_writer_gets_mshr, dir_mshr_starve
     - reach check (a load takes a freed MSHR while the store waits)
   * - A load miss in LS1 meets a prefetch in the miss pipe (rules 22 and 23)
     - lvl_dir_pf_demand_first
     - reach check (a prefetch GetS dropped or next to the load's)
   * - A load or store waits on a prefetch's MSHR or fill (rule 24)
     - lvl_dir_pf_fill_wakes
     - reach check (LS1 1 to 3 cycles after the last Grant beat, store D1 before it)
   * - A probe meets the miss pipe's upgrade of an S line (rule 25)
     - lvl_dir_pf_miss_pipe_lock
     - reach check (probe 1 to 5 cycles after the freed MSHR's last Grant beat)
   * - Two prefetches meet the last two request credits (rule 26)
     - lvl_dir_pf_credits
     - counted on the request channel
   * - A probe meets a prefetch MSHR before and after a load joins it
     - lvl_dir_pf_joined_probe
     - reach check (the answer before the Grant, in both orders)
   * - A Grant error meets a prefetch with and without a joined load
     - lvl_dir_pf_grant_error
     - reach check

Every counterexample of the protocol note has a directed top-level test
under its own name. The probe passing a Grant and
the GetM without data are broken L2 rules, which the testbench's L2 models
never commit, so those tests check the L1D side of the race. For the PutM
behind a busy line, lvl_dir_putm_behind_busy_line has the L2 model send both
probes itself while the GetM waits, which a strictly in-order L2 would not
survive.

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - case
     - test
     - shown by
   * - Reset in the middle of traffic
     - dir_reset_mid, unit_lq_1, unit_sq_1, unit_miss_1
     - by construction. dir_reset_mid does not confirm that traffic was in flight
   * - Every ready is 1 in the first cycle after reset
     - dir_reset_first
     - checked in that cycle
   * - A transfer in the first cycle after reset
     - dir_reset_first
     - checked for the register port. A dispatch is offered in that cycle but not confirmed
   * - Start from random state
     - rnd_rinit_1, unit_lq_rinit, unit_miss_rinit
     - by construction. The SQ unit has no such run

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - case
     - test
     - shown by
   * - Load and store page faults (W, A, D, U, R and unmapped pages)
     - rnd_err_1, _2
     - values only (cause and tval as the specification gives them)
   * - Walker fault and walker error
     - rnd_err_1, _2
     - values only
   * - Grant error for a load miss and for an ownership request
     - rnd_err_1, _2, unit_miss_1
     - values only. A dropped store needs its error, and the sticky error must then be seen
   * - Grant error for an AMO or SC, and AMO or SC translation faults
     - unit_sq_tval, _t1, _t2, _s16, _sc, _err
     - values only (cause and tval)
   * - UC_RD and UC_WR errors
     - unit_sq_1 (UC_WR only)
     - not reached at the top level, because no test sets an uncached error rate
   * - Misaligned AMO
     - random tests
     - not counted. About one AMO in 20 is drawn misaligned
   * - Misaligned LR or SC
     - none
     - not reached. LR and SC are drawn aligned
   * - AMO, LR or SC to MMIO, misaligned MMIO access
     - none
     - not reached
   * - Address above PA_W without translation
     - none
     - not reached

Backpressure and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - case
     - test
     - shown by
   * - Few L2 credits, late credits and late responses
     - rnd_bp_1, _2
     - by construction
   * - Walker not ready, slow walks
     - rnd_sv39_1
     - by construction
   * - Core holding back dispatch, issue and commit
     - rnd_bp_1, _2
     - by construction
   * - Squash requests answered late
     - rnd_flush_1, _2, dir_squash_replace
     - by construction
   * - Every MSHR busy
     - dir_mshr_starve
     - reach check
   * - A thread parks and rejoins
     - rnd_park_1
     - fails if the thread does not park within 5,000 cycles. At THREADS=1 no partition moves between threads

Assertions
----------

Each unit has a checker module in ``dv/chk``, bound to the unit with
``bind`` and holding concurrent assertions on its handshakes, FIFOs and
invariants. ``dv/chk/chk.f`` lists every checker, and the test runner
compiles it into every top-level test, so a failed assertion fails the test.
The allocation checker's a_lq_wait_bound holds every thread to the LQ
allocation bound of the interface specification, using as ``F`` the longest
lifetime of an LQ entry seen so far, the age of entries still allocated
included. The unit file lists compile ``lvl_lq_chk``, ``lvl_sq_chk``,
``lvl_dcache_chk`` and ``lvl_miss_chk``.

Six checkers hold the formal properties below in every top-level test, on
the full design and at every size the test builds:

=========================== ================ =================================================================
checker                     bound to         assertion
=========================== ================ =================================================================
``lvl_fwd_own_chk``         ``lvl_sq_fwd``   a_fwd_own_thread: the bytes a load takes from the queue, on a
                                             hit or a partial cover, are those of one store of its thread
                                             that was older than the load in LS0
``lvl_drain_order_chk``     ``lvl_sq_drain`` a_store_order: each record is the next part of the oldest store
                                             of its thread that owes one, with its address, mask and data;
                                             a_free_valid and a_free_recorded: an entry leaves only while
                                             allocated, and a store leaves without its record only with a
                                             sticky store error; a_free_after_record: a store leaves
                                             within two cycles of its last record
``lvl_lq_free_chk``         ``lvl_lq``       a_lq_free_once, a_lq_alloc_free: an LQ entry is freed only
                                             while allocated, and allocated only while free
``lvl_lq_count_chk``        ``lvl_alloc``    a_lq_count: each thread's LQ count is the number of entries
                                             it holds, a free counted until two cycles after the free mask
``lvl_mshr_unique_chk``     ``lvl_miss``     a_mshr_id_unique, a_mshr_line_unique: a GET leaves on an MSHR
                                             whose last request has had its Grant, for a line that no
                                             request holds until its GrantAck; a_gack_match, a_gack_depth:
                                             a GrantAck answers the oldest Grant of its MSHR still waiting,
                                             with that Grant's line, and no MSHR has three Grants waiting;
                                             a_pf_mark_gets, a_pf_mark_no_waiter: an MSHR marked as a
                                             prefetch sends a GetS, and no load waits on it
``lvl_write_unique_chk``    ``lvl_dcache``   a_write_unique: a drain write lands only in a way whose line
                                             is held E or M
=========================== ================ =================================================================

The LQ allocation bound is held in simulation by a_lq_wait_bound above. The
drain proof's bound on a thread's share of the queue (the head never passes
the tail) is held by a_free of ``lvl_sq_chk``, which keeps every thread's free
count within its partition.

``lvl_secded_chk`` is bound to every instance of ``lvl_secded`` and holds
the properties of the SECDED proof, checking the codec's outputs against a
second encoder of the same code. It also checks that a word flagged as a
single error differs in exactly one bit from the codeword of its corrected
data. The codec has no clock, so the checker samples on every change of the
codec's inputs and skips words with unknown bits. The bind names the module,
so it reaches every instance, and ``dv/chk/chk.f`` is in the file list of
every top-level test. The release tree has 46 instances:

======================================= ========= ======================================
instances                               count     use
======================================= ========= ======================================
``lvl_ld_decode``, two per load pipe    4         load hit halves
``lvl_miss_fill``                       8         fill beat encode
``lvl_miss_wb``                         8         victim and probe data decode
``lvl_sq_group`` store code             8         store data encode
``lvl_sq_group`` AMO code               2         AMO result encode
``lvl_sq_merge``, four per group        16        merge read decode and kept-byte code
======================================= ========= ======================================

The store queue and miss unit testbenches compile the codec without the
checker.

Protocol models
---------------

The three Murphi models of the protocol note (section Models) run with
``make model``, outside CI. Each run must end without error, or a run with
one rule switched off must stop on the named error. Every pipeline run has
one probe credit, and the runs without prefetch have one request credit.
The figures below come from one ``make model`` run of 26 minutes on a
machine shared with other jobs. A run that stops on an error explores a
slightly different number of states each time, because two threads search.

.. list-table::
   :header-rows: 1

   * - Run
     - Size and operations
     - States
     - CPU time
   * - proto
     - message model as specified
     - 602,484
     - 15 s
   * - proto_wb_until_putm
     - message model, a miss held only until its line's PUTM is sent
     - 1,323,213
     - 35 s
   * - pipe_miss
     - 2 lines, 1 way, 2 MSHRs, thread 0 loads, thread 1 stores, probes
     - 733,780
     - 124 s
   * - pipe_wide
     - 3 lines, 2 ways, 2 MSHRs, thread 0 loads, thread 1 stores, no probes, one value
     - 192,622
     - 22 s
   * - pipe_lock
     - 2 lines, 1 way, thread 0 stores, thread 1 AMOs, probes
     - 628,616
     - 104 s
   * - pipe_lrsc
     - 2 lines, 1 way, thread 0 LR and SC, thread 1 stores, probes, one value
     - 196,724
     - 29 s
   * - pipe_fair
     - 2 lines, 1 way, 1 MSHR, threads 0 and 1 load, thread 2 stores, no probes, one value
     - 76,491
     - 11 s
   * - pipe_grantack_at_last_beat
     - pipe_miss with GRANT_ACK sent with the last GRANT beat
     - 933,092
     - 155 s
   * - pipe_pf
     - 2 lines, 1 way, 2 MSHRs, 2 request credits, thread 0 loads, thread 1 stores, prefetches, GRANT errors, probes, one value
     - 236,657
     - 49 s
   * - pipe_pf_load
     - 2 lines, 1 way, 2 MSHRs, 2 request credits, one thread that loads, prefetches, GRANT errors, probes
     - 161,308
     - 21 s
   * - pipe_pf_wide
     - 3 lines, 2 ways, 2 MSHRs, 2 request credits, one thread that loads, prefetches, no probes, one value
     - 578,947
     - 95 s

.. list-table::
   :header-rows: 1

   * - Run
     - Rule switched off
     - Error found
     - States
   * - proto_miss_on_writeback
     - 9
     - L1 copy holds the last write
     - 33,077
   * - proto_probe_passes_putm
     - 5
     - other core reads a stale value
     - 14,483
   * - proto_probe_passes_grant
     - 6 (L2 side)
     - probe between Grant and GrantAck
     - 566
   * - proto_getm_without_data
     - L2 answers GETM with data
     - Grant without data for a line the L1 does not hold
     - 14,471
   * - proto_putm_behind_busy_line
     - L2 serves PUTM past a busy line
     - deadlock
     - 310,701
   * - pipe_miss_on_writeback
     - 9
     - PutM from an L1 that does not own the line
     - 7,435
   * - pipe_fill_not_in_cam
     - 9 (fill pipeline compare)
     - line held once
     - 560
   * - pipe_probe_unlocked
     - 12
     - two writes to one way in a cycle
     - 1,108
   * - pipe_snoop_misses_pipe
     - 14
     - executed load is covered
     - 21,104
   * - pipe_lock_next_cycle
     - 13
     - other core reads a stale value
     - 12,458
   * - pipe_wait_misses_wake
     - 15
     - every wait has a wake in flight
     - 28,743
   * - pipe_probe_frees_writeback
     - 10
     - every wait has a wake in flight
     - 31,322
   * - pipe_fill_evicted_at_once
     - 16 (pipe_miss without probes)
     - liveness
     - 54,097
   * - pipe_eviction_keeps_reservation
     - 17
     - reservation implies no foreign write
     - 6,615
   * - pipe_loads_first
     - 19
     - writer waits for a bounded number of load grants
     - 32,797
   * - pipe_pf_entry_holds_miss
     - 22 (pipe_pf_load)
     - a prefetch holds a demand miss behind it
     - 41
   * - pipe_pf_takes_allocation
     - 23 (pipe_pf_load)
     - a prefetch holds a demand miss behind it
     - 45
   * - pipe_pf_fill_wakes_nothing
     - 24 (pipe_pf_load)
     - every wait has a wake in flight
     - 4,516
   * - pipe_miss_pipe_probe_unlocked
     - 25 (pipe_pf)
     - two writes to one way in a cycle
     - 1,661
   * - pipe_pf_credit_unsent
     - 26 (3 lines, 3 ways, 3 MSHRs, one thread that loads, prefetches, no probes)
     - a prefetch GetS holds the credit of a demand request
     - 554
   * - pipe_pf_on_present_line
     - 27 (pipe_pf)
     - single writer
     - 23,124
   * - pipe_pf_takes_waiting_mshr
     - 28 (pipe_pf_wide)
     - a prefetch takes the MSHR of a waiting op
     - 28,247
   * - ecc_drain_merges_poison
     - 29 (error model, two ways, two halves, data faults)
     - a store is merged into poison while the L2 holds the half
     - 124,421
   * - ecc_recovery_by_state
     - 30 (error model, two ways, two halves, data faults, first draft)
     - a half with good data is poisoned
     - 1,329,293
   * - ecc_retire_reserved_way
     - 32 (ecc_tag, first draft)
     - retired way holds nothing
     - 278,870

The error model runs are cuts of the model (protocol note, section Models),
each with one storing thread, one MSHR, one request credit and a
maintenance age and fill guard of one cycle. They run with rumur's deadlock
detection for stuck states only, because a fatal error stops the set.

.. list-table::
   :header-rows: 1

   * - Run
     - Size and faults
     - Result
     - States
     - CPU time
   * - ecc_store
     - 1 way, 1 half, 2 data flips, stores, loads, probes
     - no error
     - 2,340,740
     - 284 s
   * - ecc_store_halves
     - 1 way, 2 halves, 2 data flips, stores, loads, no probes
     - not run yet
     -
     -
   * - ecc_tag
     - 2 ways, 1 half, 2 tag flips, stores, loads of both copies, no probes
     - no error
     - 778,889
     - 74 s
   * - ecc_stuck_tag
     - 2 ways, 1 half, 1 stuck tag bit, stores, probes, no loads
     - not decided yet on the current model
     -
     -
   * - ecc_stuck_data
     - 2 ways, 1 half, 1 stuck data bit and 1 data flip, stores, probes, no loads
     - no error
     - 495,796
     - 45 s

The ecc_store figure was taken before rules 32 and 33 and the fatal stop
were added, and the ecc_stuck_data figure before rule 33 and the fatal
stop. Neither cut can reach a second retirement or a tag repair, so the
changes do not reach their states. About half of the CPU time of ecc_store
goes to the liveness pass after the search. Generating and compiling each
error model verifier takes about four minutes of CPU time for rumur and
over one for the compiler, more than most searches, because rumur copies
the state type for every reference to it.

The first drafts of ecc_tag and ecc_stuck_tag found the counterexamples of
rules 32 and 33 and two faults of the model itself (two retirements at once
in the one writeback entry, and the fatal stop read as a deadlock). ecc_tag
with probes had explored 5.6 million states with no error when it was
stopped, and ecc_stuck_tag and ecc_stuck_data with loads had explored 7.3
and 12.1 million, with no safety error, at 216 s and 449 s of CPU time.
The ecc_drain_merges_poison figure is from a ``make model`` run with every
other rule in place. The ecc_recovery_by_state and ecc_retire_reserved_way
figures come from the first-draft runs that found them.

Formal proofs
-------------

SymbiYosys proves the ordering, ownership and no-loss properties at
``THREADS`` = 2, ``SQ_ENTRIES`` = 8 (four per thread), ``LQ_ENTRIES`` = 8 and
``MSHR_ENTRIES`` = 4. The top level does not fit the solvers at these sizes,
because the L1D and DTLB arrays, the pipes and the queues together hold far
more state than the properties need. Every proof therefore runs over the units
involved, inside a harness in ``formal/`` that plays the neighbours. A
harness keeps its own model of what the neighbours hold (the queue entries,
the L1D state of one line, the L2), gives the unit only the inputs that the
specification allows, and checks the unit's outputs with immediate
assertions on auxiliary state.

The harnesses are read by read_slang. ``lvl_sq_fwd``, ``lvl_sq_drain`` and
its submodules are read by Yosys's own Verilog frontend instead, because
read_slang in the Yosys release on our machines ties together the argument
nets of functions that are called from several places (``lvl_sq`` then shows
``ent_wrap_reg`` and ``s_fwdq_tail`` driven by the LS3 registers of the
forwarding pipes), and it rejects ``lvl_sq_pick`` with a net driven twice.
That frontend turns loop indices that are left unassigned on some paths of
``lvl_sq_drain``, ``lvl_sq_group`` and ``lvl_sq_pick`` into latches that
nothing reads, and the script deletes them. read_slang ignores the anyconst
attribute and gives an undriven net a free value at every use, so the drain
harness samples its free choice of line and way in the reset cycle. The
drain harness also plays the error unit's maintenance queue. A head (set,
way, half) can appear in any cycle and stays until the group end pops it.
``mnd_ready`` answers ``mnd_valid`` after a free number of cycles,
``mnt_urgent`` can rise while the head waits, ``ras_end[0]`` follows the pop
by one cycle, and ``mnt_reserved`` is free in every cycle. The check bits of
a maintenance group's read are free, so a group can scrub, poison or end
clean, while the merge reads of store groups stay clean. A line locked by a
group past its hit check is found in no other way of its set, because victim
choice keeps off locked ways. A maintenance group that has ended is exempt,
because a clean recovery may see its line installed again. The
drain harness also takes the registers of the drain's slots, pointers and
write stage as inputs, and its script ties them to the flattened nets,
because a harness read by read_slang cannot name nets inside a module read by
the other frontend. The miss harness replaces the writeback RAM by one whose
read data is free, because no checked behaviour depends on line data.

``make formal`` runs every proof, several at once, and prints one line per
proof with its status and time, ending with ``N passed, N failed``. A
counterexample, an undecided proof, a time-out or a tool error fails the
target. An undecided proof or a time-out is excused only when the known
issues list the proof as ``formal_`` and its name, with the reason. It is
then printed as KNOWN with that reason, and a listed proof that passes is
printed with a note that its entry can go. A counterexample always fails.
A bounded proof that reaches its depth is printed as BOUNDED and counts like
a time-out. No proof is bounded at present.

=========================================== ====================== ============ ================== ======
property                                    units                  engine       result             time
=========================================== ====================== ============ ================== ======
own-thread forwarding and partial covers    ``lvl_sq_fwd``         abc pdr      proved             93
store order, drain frees, unique writes     ``lvl_sq_drain``,      smtbmc       proved by          222
                                            ``lvl_sq_pick``,       bitwuzla     1-induction
                                            ``lvl_sq_group``,
                                            ``lvl_sq_write``
drain cover points                          ``lvl_sq_drain``       smtbmc       all reached        255
                                                                   bitwuzla
LQ entries freed once, counts               ``lvl_alloc``,         smtbmc       proved by          24
                                            ``lvl_lq``             bitwuzla     2-induction
LQ allocation bound                         ``lvl_alloc``          smtbmc       proved by          12
                                                                   bitwuzla     2-induction
one MSHR or fill per line, prefetch marks   ``lvl_miss``           smtbmc       proved by          141
                                                                   bitwuzla     1-induction
MSHR cover points                           ``lvl_miss``           smtbmc       all reached        252
                                                                   bitwuzla
SECDED correction, detection and poison     ``lvl_secded``         smtbmc       proved, no state   115
                                                                   bitwuzla
SECDED cover points                         ``lvl_secded``         smtbmc       all reached        20
                                                                   bitwuzla
=========================================== ====================== ============ ================== ======

Every proof has a limit of 480 seconds. ``make formal`` runs half as many
proofs at once as there are cores, because each proof runs its base case and
its induction step side by side. The table gives the wall-clock seconds of a
run of ``make formal FORMAL_JOBS=2`` on the release RTL, in a clean clone
with an empty HOME, two proofs at a time beside a layout run of
``make pnr`` (load average 7 to 20), and for its last proofs beside the
compiles of ``make test`` and ``make coverage`` as well (load average up to
60). The drain property is proved in eight tasks, and the table gives the
slowest (group 2). The others took 94 to 199 seconds. The MSHR cover task
ran last in that run, beside the compiles, and stopped at the limit with
three of its points not yet reached, so its row comes from the earlier run
of the whole target on a tree with the same RTL and proofs except the drain
harness's maintenance model, four proofs at a time beside other simulations
at a load average near 40, where it reached every point in 252 seconds. The
forwarding proof and every drain task of that earlier run stopped at the
limit, with the machine loaded past its cores by other work. About a minute
of each proof goes to reading and flattening the design. No run on an idle
machine was measured for this release.

The LQ proofs are unbounded. Their harness asserts, beside the properties,
invariants that tie the allocator's registers to the harness's model of the
entries, and with them the properties are 2-inductive:

- every entry is in exactly one place: held by a load, in the free mask, in
  the allocator's freed stage, in its free list, or in the pick slot of its
  bank,
- the allocator's owner of every entry that is held or on its way back
  matches the model, and its per-thread counts, released counts and free
  count match the entries held up to the stage at which a free reaches them,
- the queue's entries are valid exactly where the model holds a load, with
  the model's thread and ROB ID, and each entry's one-hot copy of its
  thread matches its thread number (``lq_alloc_noloss``),
- for the bound, a thread is ready only while it holds no entry, it never
  holds two entries of one bank, and every entry that a held thread still
  owns is younger than its held count, so a thread held for six cycles owns
  none and is ready in the next cycle (``lq_alloc_bound``).

A cover run at the same settings reaches a held count of 6 with the other
thread holding four entries. The proofs were also run on copies of the RTL
with one fault each (the allocator without the reservation of the
guarantees, and an LQ entry that ignores some flushes), and neither proof
passes on them.

The MSHR proof is unbounded too. Its model of the L2 keeps the busy lines
per MSHR ID, as the line of the outstanding GetS or GetM and, from the last
Grant beat to the GrantAck, as the line of the Grant. The L2 may grant an
MSHR again before the GrantAck of its previous Grant has left, as the
interface specification allows. One record per ID is still enough, because
that GrantAck leaves by the cycle of the new Grant's last beat, which the
harness asserts.

The prefetcher itself is left out. The harness drives the miss pipe's
prefetch request with a free valid, a line from the same small set as the
loads, a free cancel and a free MSHR reserve, and it gives the MMIO
registers and the LR reservations free values, the reserved lines again from
the small set. Every prefetch allocation, every join of a marked MSHR and
every drop is therefore inside the proof, and no rule of the prefetcher (its
queue, its training or the cancel on an MMIO register write) is assumed.
Beside the properties the harness asserts these invariants, and with them
the properties are 1-inductive:

- the credits that the request channel counts are those that the model has
  handed out, less a first beat in the output register, and the
  acknowledgements that the model is owed are the Grant in flight, the
  Grants not yet acknowledged and the probes in the probe buffer, in its
  acknowledgement register or in the output register,
- the probe credits held by the model and those in the probe unit add up to
  the probe credits of the interface,
- an ID with an outstanding GetS or GetM has a valid MSHR in the sent phase
  with that line, a sent MSHR has an outstanding request, a request in the
  output register or a failed fill whose error event waits, and the valid
  MSHRs hold distinct lines,
- the busy lines of the model are distinct,
- a request in the output register finds no second beat due in the channel
  and at most one GrantAck pending, its own ID's if that ID still has a Grant
  waiting, and an ID with both an outstanding request and a waiting Grant
  has that Grant's GrantAck in the output register,
- every Grant not yet acknowledged is in exactly one place (the fill stage
  F1, the channel's pending GrantAcks or the output register) with its line,
- an MSHR holds the line of a Grant not yet acknowledged only while that
  GrantAck is pending in the channel or leaving, and never in the sent
  phase, because a pending GrantAck leaves ahead of every GetS or GetM,
- the miss pipe's V1 stage names a valid MSHR that still needs a victim,
  and the channel holds no uncached access, which this harness never sends,
- a valid MSHR with the prefetch mark was allocated for a GetS. The mark
  property reads the kind of the request on the channel, which the channel
  takes from the MSHR one cycle earlier, so without this invariant the
  induction step starts from a marked MSHR allocated for a GetM.

The cover task of the same file reaches, within 10 steps, two outstanding
requests, a GrantAck, a request while another ID waits for its GrantAck, a
request on an ID whose last Grant failed, a request for the line whose
GrantAck left in the cycle before, a Grant to an MSHR whose previous
GrantAck has not left, a prefetch GetS (step 4), a load joining a marked
MSHR (step 5) and the install of a prefetched line (step 8).

The proof was also run on copies of the RTL with one fault each. These
faults are deliberate test bugs and are not in the design. Each fails the
induction step of the proof, and bounded model checking finds a trace from
reset:

================================================ ==============================================
fault                                            bounded model checking stops at
================================================ ==============================================
line CAM ignored for load pipe 1                 step 3, two valid MSHRs hold one line
GetS and GetM sent ahead of pending GrantAcks    step 9 with the property alone, a GetS or GetM
                                                 for the line of a Grant whose GrantAck waits
prefetch request allocated without the line CAM  step 5, a GetS for a line that another MSHR's
                                                 request holds, with two valid MSHRs for it
mark kept when load pipe 1 joins                 step 5, a marked MSHR that a load has joined
================================================ ==============================================

The drain proof is unbounded as well. Beside the properties its harness
checks invariants that tie the drain's slots, pointers and write stage to the
harness's model of the queue, the L1D line and the stores in flight:

- each thread's head is the store it records next, its drain pointer lies
  between the stores recorded in this cycle and its oldest uncommitted store,
  and the model's entries are valid exactly from the head to the tail, with
  the model's wrap bit, none recorded yet, and every committed one with its
  address and data,
- a busy slot holds only STOREs (no split pair, drop or uncached write), one
  to four units at consecutive positions from its start, each naming the
  entry at its position, and its write pointer is zero before the write stage
  and below its count in it,
- the units still owed by the slots of a thread run without a gap from the
  stores recorded in this cycle to the drain pointer, because a slot's first
  owed unit is the next record or follows the end of another slot of its
  thread, a partly written slot owes the next record, and the drain pointer
  follows the youngest slot,
- a slot's age bits follow the order of the slots' ends within a thread, an
  older slot ends before a younger one's first owed unit, a slot in its
  lookup or hit check is younger than none past it, a slot in its last access
  cycle ends among this cycle's records, and at most one slot is in the hit
  check, in each merge-read stage or in its fill cycle,
- the write stage frees exactly the entries it records,
- every owed unit holds the model's line, bank and mask, its data holds the
  store's bytes (under the merge mask as well until the merge), every ready
  entry holds the data of its current store, and a group past its hit check
  for the watched line finds it unique,
- at most one maintenance group is in flight. It holds the head's set, way
  and half as one unit with no last flag and no age bits, its write pointer
  stays at zero until its write, and a write of its record covers exactly
  the head's half. It is in its end state whenever the error unit has seen
  the end, and past its hit check no store group past its own hit check
  holds its line.

The checks fall into eight groups: queue pointers, the gapless owed units,
model entries, slot contents, slot ages, data, the properties and the
maintenance group. ``sq_drain.sby`` has one task per group (``g1`` to
``g8``). Each task asserts its own group and assumes that every check of
every group held in the cycle before, so the eight proofs together show that the conjunction is
1-inductive. Each of them fits the limit. A single proof of all the checks,
in an earlier form that counted the owners of each position, ran past the
limit with bitwuzla and past ten minutes with yices. The cover task of
the same file reaches, within 12 steps, two records of one thread in
one cycle, records of both threads in one cycle, the record of the first
store of a group that missed and was cancelled, a record of the watched line
after its unique state was taken away, a merge read, a group of three
stores in its last access cycle, a maintenance write, a maintenance write
beside a store record, and a group end with no write. The proof was also run on copies of the RTL
with one fault each, as bounded model checking of all seven groups at once.
With the hit check taking a line in any state as unique, it stops at step 7
on a group in its write stage for the watched line while the line is not
unique. With the second writer of a thread going while the first one waits
for its bank, it stops at step 9, where a group's store is recorded ahead of
the store of the older group of its thread. Two faults were added for the
maintenance group. With store groups no longer waiting for a maintenance
group's lock of their line, bounded model checking stops at step 6, where a
store group takes the line locked by a maintenance group (the lock check of
group 8). With a maintenance group neither waiting in D1 for a lock of its
way nor sent back from D2, it stops at step 8 on a store record of the
group's half while the group is past its hit check.

The SECDED codec has no state, so a proof at depth 1 covers every input and
is unbounded. Its harness encodes a free data word, clean or poisoned, flips
one free bit of the 39 and then a second one, and decodes all three words.
The proof was also run on two copies of the codec with one wrong column
each. With data bit 5 given the column of data bit 4, it fails the
single-error and double-error checks, and with data bit 17 given a column of
weight 2, it fails the double-error check.

Properties
~~~~~~~~~~

- Own-thread forwarding (``sq_fwd``, over ``lvl_sq_fwd``). The bytes that a
  load takes from the queue (every byte of its mask on a hit, and on a
  partial cover with no wait the bytes of the selected store) hold the data
  of one store that, when the load looked it up in LS0, was in the queue,
  belonged to the load's thread and was older than the load's SQ position.
  The bytes of a partial cover that come from the L1D are not checked. The
  model
  fills every byte of a store's data with its entry number and allocation
  count, so data of another thread, of a younger store or of an earlier
  occupant of the entry cannot pass. The queue entries come from a model of
  the store queue in the harness.
- Store order, drain frees and unique writes (``sq_drain``, over
  ``lvl_sq_drain`` with ``lvl_sq_pick``, ``lvl_sq_group`` and
  ``lvl_sq_write``). Every visibility record of a thread is the next
  committed store of that thread in program order, with its address, mask
  and data, so no store gives a second record and none is skipped. The drain frees only entries in the
  queue and only after their record, and a recorded store leaves within two
  cycles. For the unique writes, one line and one way are chosen freely. The
  line lives only in that way, and the model's L1D may take its unique state
  away whenever no drain group holds the line, counting the lock from D1 in
  the cycle it is taken. The drain never writes the line while it is not held
  E or M. A maintenance group that has passed its hit check sees no record
  of a store to its half of its line until it ends, and when it writes, no
  store group past its hit check holds the line. Lines are compared, not
  ways. A fill that lands in the group's way is handled by the reserved-way
  flag, which the harness leaves free, so that case is not covered here.
- LQ entries (``lq_alloc_noloss``, over ``lvl_alloc`` and ``lvl_lq``). The
  allocator never hands out an entry that is in use or twice in one group,
  the load queue frees exactly the entries that the core retires or
  flushes, one cycle later, and the allocator's per-thread counts follow the
  entries held, three cycles late for a free.
- LQ allocation bound (``lq_alloc_bound``, over ``lvl_alloc``). Every entry is
  freed within ``F`` = 4 cycles, counted as in the interface specification,
  and caps are free values of at least ``G`` = 4. No active thread then sees
  ``m_disp_ready`` low for more than ``2F + 8`` = 16 cycles in a row. Both
  threads stay active, so every low ready is a wait for LQ entries. Which
  held entries are freed in a cycle is a free choice, which covers every
  order of commits and flushes, so this harness keeps no ROB IDs. The proof
  shows a tighter bound of 7 cycles at this size, as an invariant.
- MSHRs (``miss_mshr``, over ``lvl_miss`` with four MSHRs). A GetS or GetM
  leaves only with an MSHR whose last request has had its Grant, and only for
  a line that no request holds until its GrantAck, which follows the fill's
  tag write. So no two MSHRs or fills hold one line. An MSHR may be reused
  before the GrantAck of its previous line, as the interface specification
  allows. A GrantAck names an MSHR whose Grant waits for it, with the line of
  that Grant. An MSHR marked as a prefetch sends a GetS, and its mark is
  clear while a load waits on it. A load waits on an MSHR from its answer
  until the MSHR is freed, when it allocated the MSHR or joined it while the
  MSHR held its line.
- SECDED (``secded_prove``, over ``lvl_secded``). For every data word the
  clean codeword decodes with a zero syndrome, no flag and its data. One
  flipped bit of the 39 is corrected and flagged single only. Two flipped
  bits are flagged uncorrectable only, and the data passes unchanged. A
  poisoned word (check bits inverted) decodes with syndrome 1111111, flagged
  poisoned and uncorrectable, and with one more flipped bit it is flagged
  uncorrectable only. Two flipped bits of a poisoned word are not checked,
  because some pairs give the syndrome of a single error.

Assumptions
~~~~~~~~~~~

Each harness constrains its inputs by these rules, each of which the
interface specification or the architecture states:

- Dispatch groups are contiguous from slot 0, never overflow the thread's
  SQ partition (interface specification, Dispatch) and never meet a flush of
  the same thread (Ordering where requests meet).
- Two active threads hold the lower and upper half of the store queue, and
  no repartition happens (architecture, Store queue).
- A store's address and data arrive once each, after its dispatch. A STORE
  commits after its address and data, in program order, up to four at once
  (Commit and flush). A flush kills only uncommitted stores, from some
  position to the tail, and the thread's next ROB IDs start at the flushed
  one.
- A load's SQ position lies between the oldest uncommitted store of its
  thread and the tail, and stores younger than a load in the pipe do not
  commit before it (Commit and flush, Memory model).
- The bank arbiter grants only requested halves (architecture, Store queue).
- A probe or an eviction does not touch a line that a drain group holds from
  D1 to its last write (architecture, Store queue, and the protocol note).
- Every active thread's LQ cap is at least ``G`` (LQ shares and the allocation
  bound), and the core retires or flushes every load within ``F`` cycles.
- A load's tag read skips at most one way (``s_ldt_skip``), the way whose tag
  a fill writes in that cycle, so both load pipes skip the same way
  (architecture, L1D). The miss harness gives the other tag and state bits
  free values.
- The L2 returns credits only up to four per class, sends each Grant as two
  consecutive beats for an outstanding request, a PutAck only for a sent
  PutM, and a probe only with a probe credit and never for a line between its
  Grant and the GrantAck (L2 channels).
- The L2 sends a Grant or a probe only while the ACK credits that the LSU
  holds cover every acknowledgement it owes, that one included, and it
  answers a GetM with GRANT_UNIQUE (protocol note, Credits and ordering).
  The request channel sends a GrantAck only with an ACK credit and lets a
  GetS or GetM go ahead of one that has none, so the first rule is what
  keeps a line's GrantAck ahead of the next request for that line.

What the harnesses leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The store-queue harnesses dispatch only loads and aligned STOREs of any
  size. AMOs, SCs, FENCEs, MMIO stores, misaligned stores, address
  exceptions and Grant errors are not exercised by them.
- Addresses are drawn from a small set: in the drain harness, one tag bit,
  two set bits and three word bits; in the forwarding harness, three
  index bits and three line bits. Tags read from the L1D differ only in that
  tag bit, and merge reads return zero. The checks look only at bytes that
  stores write.
- The LQ harness issues no load into a pipe, so the queue frees entries
  only by commit and flush. The bound proof takes the queue's frees from its
  model, one cycle after the commit or flush.
- The miss harness sends no uncached access and returns zero data.
- In the LQ harnesses an undefined value (a read past the end of an array)
  is taken as zero, and in the others as a free value.
- "Exactly once" is proved as "never twice and never skipped". That every
  committed store is written in the end is left to the end-of-test checks of
  the simulation.

Mutation table
--------------

``dv/mutants/mutants.tsv`` holds 55 one-line RTL faults. Each is applied to a
copy of the RTL in the build folder and run against the test named in its
row. The columns are the row ID, unit, file, line, kind (control or data),
operator, old text, new text, the test that must catch the fault, and status.

``dv/mutants/draw_mutants.py`` draws the rows. Each unit has a fixed share of
the 30 (miss handling 5, load queue, store queue and pipes 4 each, DTLB and
L1D 3 each, allocation and atomics 2 each, core interface, predictor and
registers 1 each). A candidate line is an assignment, condition or select
outside declarations and comments, and its fault is the first operator of a
fixed list of eleven that applies (``==`` to ``!=``, ``&&`` to ``||``,
``1'b0`` to ``1'b1``, a dropped ``!`` and so on). A line is control when it
holds ``if`` or ``case`` or a name such as valid, ready, state, head, lock or
miss, and data otherwise. The
script draws the lines of each unit with ``shuf`` from a fixed random source,
taking the larger half of the share from control lines, which gave 18
control rows and 12 data rows. A top-up of one row for a unit took its line
from the control group. Four such top-ups replaced control rows, but M31
replaced the data row M17, which moved the mix to 19 control and 11 data
rows. A top-up now names the kind of the row it replaces with ``--kind``,
as the draw of M36 did. The script only appends rows and never draws a
line already in the table.

``dv/mutants/run_mutants.py`` first runs each named test on an unmutated
copy, and stops if one fails, because its rows could not be judged. For each
row it copies ``rtl/``, replaces the old text on the line nearest the given
number, elaborates, and runs the test with a 15-minute limit. A row is killed
only when the mutated design builds and its test fails. A row whose old text
is no longer in its file, that does not build or that times out is reported
as not run. Any row not run, and any survivor that is not waived, fails the
run. A waived row that survives is reported with its reason.

A row whose status begins with "equivalent" names a proof instead of a test.
The runner calls ``make mutant-equiv ROW=<id>``, which runs
``dv/mutants/prove_equiv.py``, and the run fails unless the proof passes. The
script writes the mutated module under a new name, builds a miter of the
original and the mutant with ``miter -equiv`` in Yosys, and proves it in
SymbiYosys by k-induction with no bound. Both copies start from one
arbitrary state and see the same inputs, reset included. Every register pair
is asserted equal except the mutated register, which gets an invariant of its
own in the script. Those assertions make the induction close in one step. An
undecided or failed proof fails the run.

The prefetcher added ten rows, M38 to M47, drawn once with
``draw_mutants.py --since`` over the lines that the feature and the
release review added or changed after release 1.0, and committed before
their first run: four in the prefetcher, two in miss handling and one each
in the pipes, the load queue, the L1D and the registers (seven control and
three data rows). The prefetcher unit has its own share in the script.
dir_pf_stride survives M45 and M46, whose faults show only with two table
entries in use: M45 writes every target into every entry's last requested
line, which dir_pf_page kills, and M46 lets a record write every entry but
its own, which dir_pf_ctrl kills. M42 keeps the prefetched bit of a line
that a store upgrades only when no load of another set reads the L1D in the
same way in the install cycle, and dir_pf_upgrade, which sweeps such loads
on both pipes past the upgrade and counts PERF_PF_USEFUL, kills it. M40 sets
the training record's valid bit in reset, and the load pipe checker's
assertions on the record's operation and outcome (a_pft_load_only,
a_pft_outcome) fire in rnd_basic_1.

The error protection added twelve rows, M48 to M59, drawn once with
``draw_mutants.py --since`` over the lines that it added or changed, and
committed before their first run: three in the RAS unit, two each in the
store queue, miss handling, the pipes and the L1D, and one in the registers
(seven control and five data rows). Each row names a short error test that
kills it:

- unit_ras_1 kills M48 (a second pop of the repair queue after a tag write),
  M49 (no event ever reported) and M50 (every copy bit set in a data event's record).
- unit_sq_ecc kills M51, which sends every group that is not a maintenance
  group to S_MEND when its line is invalid.
- dir_ecc_victim kills M53, which picks entries outside the victim phase, so
  a second GetS goes out for a line with one outstanding. unit_miss_1 also
  finds it, but its testbench then repeats the error in a loop that never
  advances time, so the run ends at the time-out and does not count.
- unit_miss_1 kills M54, on which a_own_tag_bad_answer fires.
- dir_ecc_reset kills M55, which holds the LS2 valid bit set through reset.
  The load pipe checker's a_reset_clears fires in the first cycle of reset.
- rnd_err_mmio_1 kills M56, which takes the access fault away from an MMIO
  LR or two-part MMIO access. The thread then never commits, and the
  watchdog ends the test.
- unit_dcache_1 kills M57, which flags every way of every load as a tag
  parity error. a_ld_bad_issued and a_protection_known fire.
- dir_ecc_load_ce kills M59, which sets the overflow bit whenever a record
  is held. dir_ecc_queues does not, because it checks the record only after
  several events, when overflow is expected.

M58 compares an install with the loads of every other set that ask for its
tag, and no longer with those of its own set. unit_dcache_1 survives it, so
we added dir_ecc_install_tag. Thread 0 streams 240 loads of one line of a
full set while thread 1 misses on the line of the same tag in another set.
The fill's set holds 0 to 7 other lines in the eight rounds, so the install
lands above the way of the hit line in at least one round, which the test
checks. Every load must return the value the test stored. The mutant reads
the data of the install's way in the home set, and the model and the test
both flag it in round 1.

M52 sets a store group's defer flag at allocation. The flag is written again
in S_TAG and read only in S_RDREQ, S_RD1 and S_RD2, which only S_TAG enters,
so the value written at allocation is never read. The proof equiv_M52
asserts that the two copies' flags differ only in slots outside those three
states, with every other register pair equal. The lookup and the read take
the flags through ports, and their copies of them are left free as well. The
proof took 229 s in its last run and about six minutes in an earlier one.

The miss watch of a pair added three rows, M60 to M62, drawn with
``draw_mutants.py --since`` and committed before their run. dir_pair_err
kills M60, which lets every deciding load of pipe 0 give a watch. The load
queue checkers' a_watch_with_status and a_watch_pair fire on such watches,
and in the walk round a spurious watch marks part 0 as failed, so the load
faults with part 0's address where part 1 failed.
unit_lq_1 kills M61 and M62 on the compare of a watch being written with
the fill events of its own cycle. M62 drops that match. It survived until
the unit round of a clean watched fill in the LS3 cycle was added, after
which the stale watch marks the load on the reused MSHR's failed fill.
When the load queue came to take pipe 0's watch alone, its per-pipe compare
was replaced by one compare in the entry's loop over the fill events. M61
and M62 were moved to that compare and its match flag, and unit_lq_1 kills
them there as well.

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS`` in the
Makefile, which lists all thirteen units. The status column records the
last run:

=================== ======
result              rows
=================== ======
killed              50
proved equivalent   3 (M04, M37, M52)
waived              2 (M06, M13)
survived            0
=================== ======

M13 is waived, because it changes the reset value of the replay record,
which no consumer reads while its valid bit is 0. M06 is waived for the same
reason, because it changes the reset value of the replay ROB output. M03 is
killed by dir_pair_sta. M28 (the started output set by reset) dies in every
top-level test on the reset check of the valid outputs, and M30 (the
MMIO0_MASK write decode) dies in rnd_mmio2_1 on the register read-back and
on the uncached-access checks. M20 (the PLRU touch of one set by one port)
leaves the PLRU bits unchanged, and dir_plru kills it because the line used
last becomes the next victim.

M04 sets the ready flags of the store pipe's retry buffer at reset. A flag is
written whenever its slot is filled and is read only together with the
slot's valid bit, so the mutant cannot be seen at any port. The proof
equiv_M04 asserts that the two copies' flags differ only in empty slots. It
passes at the default SQ_ENTRIES of 48 in about 20 seconds.

M37 lets the store queue's fill loop in lvl_sq_lookup take one unit past the
fresh group (``u <= fill_count``). The drain's pick gives every unit at or
past a group's count a zero mask. While every fresh slot keeps that rule, the
extra unit adds no write half and no read-need half, and on the AMO path its
term repeats the term of the last unit in its bank. The fill fields are an OR
over the fresh slots, and an OR of counts is at least each count, so the rule
also holds for the selected fields when more than one slot is fresh. The
lookup holds no registers, and the proof equiv_M37 is made of three parts,
each at the default sizes (6 slots, 4 units per group):

============= ==========================================================
module        proved
============= ==========================================================
lvl_sq_pick   every unit at or past ``m_count`` has a zero ``m_mask``,
              with every input free
lvl_sq_group  with the same rule assumed on ``s_new_count`` and
              ``s_new_mask``, every fresh slot register keeps it, and so
              do the ``s_fresh``, ``s_count`` and ``s_mask`` inputs of
              its lookup instance, by 1-induction from reset
lvl_sq_lookup the miter of the lookup and the mutant is equivalent with
              the rule assumed on those three inputs
============= ==========================================================

The second part checks the connection of the lookup instance, because it
asserts the rule on the lookup's own inputs. lvl_sq_drain connects the pick's
``m_count`` and ``m_mask`` to the group's new-group inputs directly, which was
read, not proved. Any part that fails fails the row. The three parts take
about one minute.

M19 sets every entry of the predictor's last-fetched-store table valid at a
periodic clear, where the design clears them. A flush of the thread clears
its row again, and every store-set training ends in a flush, so the mutant
shows only between a training after a clear and the flush that follows it.
dir_mdp_clear sets MDP_INTERVAL to 128 and runs 160 rounds, more than there
are store-set IDs, so every ID is trained again and its table entry holds
the SQ position of an old store. In each round a load of the new set issues
behind 30 to 42 stores whose addresses are held, while the squash waits for
its flush, and it must return at t+4. A store of the set follows the load,
so that the table entry is written before the next clear. At seed 1 the
mutant fails that check in seven rounds between 124 and 143, and at seeds 2
and 3, run by hand, in six and fourteen rounds. The predictor checker's
a_clear_empties fires on it at every clear.

When the table held its first 30 rows, the pipes and predictor rows (M03 to
M06 and M19) added 3 minutes 51 seconds of wall time and 3 minutes 50
seconds of processor time to ``make mutants`` with ``JOBS=2``
(``MUTANT_UNITS=pipes,mdp``). An earlier run of these rows on a
busier machine took 10 minutes 18 seconds. Most of it is the runs of rnd_basic_1,
dir_pair_sta and dir_mdp_clear on the unmutated copy and on the mutants. A
whole ``make mutants`` with ``JOBS=2`` took 17 minutes 26 seconds of wall
time and 12 minutes 17 seconds of processor time, and one with ``JOBS=3`` on
a loaded machine took 16 minutes of wall time. Both whole runs were of those
30 rows.

Rows M17 and M21 left the table because their lines are gone, and M31 and
M32 were drawn in their place. M09 left it when the DTLB match vector became
an encoded entry number, and M33 was drawn in its place. Row M15 left it
when the drain's merge read stopped waiting for a cycle without writes, and
M35 was drawn in its place. M32 left it when the L1D's replay of a load that
cannot rule out a skipped way changed its line, and M34 was drawn in its
place. M16 left it when partial forwarding replaced its line in the store
queue's forwarding select, and M36 was drawn in its place as a control row.
M35 left it when the drain's hit check began to read the fields of its slot
in the search for that slot, and M37 was drawn in its place as a control
row.

Rule-removal probes
-------------------

``dv/mutants/probes.tsv`` checks that the protocol-race tests catch the faults
they are named for. Each row removes one settled rule of the L1D to L2
protocol note from a copy of the RTL, by dropping a guard term, disabling a
compare or swapping a priority in one line, and names the lvl_dir test that
must fail. The rows have the columns of the mutation table, with the
operator ``rule-removal``. They are deliberate test bugs, never applied to
the product, and they are not part of CI.

The table runs with the mutation runner::

    make mutants MUTANT_TABLE=dv/mutants/probes.tsv MUTANT_UNITS=dcache,miss,pipes,sq JOBS=2

As in the mutation table, a row is killed only when the mutated design
builds and its test fails or stops on the cycle watchdog. The first run of
the whole table with the command above, each test at the seed of its line in
the test list, found 13 rows killed and 14 survived, and the target exits
with an error while any row survives. The tests were then strengthened and
the survivors run again, alone or in small tables, as described below. The
table gives the latest result of each row: 21 killed and 6 survived, of
which 5 keep their rule by a second mechanism and 1 is unreached. The whole
table has not been run again after its first run, and later changes to the
RTL moved the lines of several rows. P02's line was rewritten when the miss
CAM's side lookup was split per requester. Its fill guard now stands in the
free term of each side, and the row, run alone with the runner on that RTL,
is killed by lvl_dir_fill_in_cam.

===== ==== ============================================ ================================ ====================
probe rule removed                                      test                             result
===== ==== ============================================ ================================ ====================
P01   9    writeback-buffer compare of every new miss   lvl_dir_miss_on_writeback        killed
P02   9    fill-pipeline compare of D1 and miss pipe    lvl_dir_fill_in_cam              killed
P03   9    fill-pipeline compare of LS1 (first stage)   lvl_dir_fill_in_cam              killed
P04   9    LS1 compare with the tag write of a fill     lvl_dir_fill_in_cam              killed
P05   5    P0 hold on a started PutM                    lvl_dir_probe_passes_putm        survived, rule kept
P06   5    P1 wait on a busy writeback entry            lvl_dir_probe_passes_putm        killed
P07   4    probe take barred while its PutM starts      lvl_dir_probe_unsent_putm        killed
P08   6    GrantAck after the tag write                 lvl_dir_probe_passes_grant       killed
P09   10   wake on a writeback entry freed by a probe   lvl_dir_probe_frees_writeback    killed (watchdog)
P10   12   probe lock against victim choice             lvl_dir_probe_lock               killed
P11   13   drain lock counted in D1                     lvl_dir_lock_same_cycle          killed
P12   14   snoop compare of loads in LS1 and LS2        lvl_dir_snoop_in_pipe            killed
P13   15   wake in the cycle of the drain's status      lvl_dir_wake_same_cycle          killed
P14   15   wake of the cycle before the drain's status  lvl_dir_wake_same_cycle          survived, rule kept
P15   16   fill guard                                   lvl_dir_fill_guard               killed
P16   7    reserved way never a victim                  lvl_dir_fill_guard               killed
P17   17   snoop event of an eviction                   lvl_dir_evict_clears_reservation killed
P18   14   snoop event of an eviction                   lvl_dir_evict_executed_load      killed
P19   19   writer's share of freed MSHRs                lvl_dir_writer_gets_mshr         killed
P20   18   LS1 allocation held while a writer waits     lvl_dir_writer_gets_mshr         survived, rule kept
P21   21   GetS and GetM ahead of an unstarted PutM     lvl_dir_probe_unsent_putm        killed
P22   5    P1 wait on a busy writeback entry            lvl_dir_putm_behind_busy_line    killed
P23   lock P0 hold on a locked line                     lvl_dir_probe_on_lock            survived, rule kept
P24   lock P1 hold on a locked line                     lvl_dir_probe_on_lock            survived, rule kept
P25   2    snoop event of a probe on an S copy          lvl_dir_probe_meets_getm         killed
P26   14   snoop compare of loads in LS3                lvl_dir_snoop_in_pipe            killed
P27   4    no PutM for a probed writeback entry         lvl_dir_probe_unsent_putm        survived, unreached
===== ==== ============================================ ================================ ====================

Rule 1 has no probe, because the RTL keeps it by never comparing a probe with
the MSHRs, so no line can be removed. lvl_dir_probe_meets_gets and
lvl_dir_getm_without_data therefore have no row, and neither has the L2
model's part of lvl_dir_putm_behind_busy_line. Rules 3, 8, 11 and 20 have no
lvl_dir test and no row. Rows P23 and P24 remove the wait of the line-state
table's row "locked by a drain, AMO or SC", which has no number among the
settled rules. A survivor marked "rule kept" changes a line whose rule a
second mechanism still enforces, which the row's status names. We found these
by reading the RTL, not by proof:

- The probe pipe checks both locks and writeback entries in P0 and again in
  P1, so either check alone keeps the probe waiting (P05, P23).
- A lock that appears while the probe is in P1 belongs to a drain in D1,
  whose hit check reads the line state after the probe has written it
  (P24).
- No wake that can match the drain's status arrives in the cycle before the
  status (P14).
- The load pipes skip a freed MSHR in the cycle after its fill, and the
  waiting writer takes it in that cycle (P20).

To test these claims, every survivor was also run with the runner's
copy-and-run steps against rnd_probe_t4_1, the "rule kept" rows also
against rnd_probe_t4_2, and P14 and P20 also against rnd_small_t2. These
runs are not in the table, and some of them ran on the RTL before the last
merge. rnd_probe_t4_2 killed P02, which is listed below, and rnd_probe_t4_1
killed P25 with an SC that succeeded after a probe should have cleared its
reservation. Every other survivor passed these runs.

P02 and P27 were run again alone, with the same command and a table of just
those two rows, after lvl_dir_fill_in_cam gained its AMO rounds and the
credit sweep its later credits. On its earlier line, P02 is killed in the
round whose AMO starts one cycle after the last beat of the Grant of GetS A.
The AMO's GetM then leaves in the next cycle, before the tag write, and the
MSHR checker flags the second request for a line whose GrantAck is still to
come. Two other
setups on the full build did not kill it and are not in the list. In both,
every MSHR was held busy and a load of A, or a committed store to A, waited
for a free one when the Grant of A arrived. No second request for A
followed, so the load had joined an MSHR or the fill of A, and the store's
GetM left 9 cycles after the last Grant beat, once it had looked A up again
after the tag write.

P27 survives and is marked "unreached". The credit sweep of
lvl_dir_probe_unsent_putm now returns the REQ credit at every cycle from 1 to
24 after the probe of the buffered line, behind three probes whose answers
carry data. The answer of the buffered line leaves about 16 cycles after its
probe, so 17 rounds return the credit between the probe's arrival and its
answer while the probe takes the entry, and no PutM starts under P27 in any
of them. By the
protocol note (section Pipelines and rule 4), the probe lock holds off the
first PutM beat from P0 to P1 and the take frees the entry, which would keep
the rule without the removed term. This is read from the specification, not
shown at the ports, so the row stays in the known issues.

Coverage
--------

``make coverage`` runs ``dv/cov/run_cov.py``. It compiles the RTL in
Verilator with line and user coverage, once for each top and parameter set,
and runs the tests of ``dv/tests/tests.list`` on those binaries in parallel,
with the plusargs of each line. The data files of the runs are merged with
``verilator_coverage``, and the script counts the lines and branches of
``rtl/`` in the merged file. The counts of a point are summed over the builds
and the instances of its module first. A line is then covered when every
block and branch arm that spans it has run, as ``verilator_coverage
--annotate`` marks it, and a branch is an arm of an ``if``, a ``case`` or a
conditional operator.
Continuous assignments carry no line of their own in Verilator. The targets
are 90% of lines and 90% of branches over the whole RTL. A test must pass under
Verilator by the rules of ``make test`` and write its coverage data, and a
failure fails the run unless the test is a known issue. A test is stopped
after 600 processor seconds, a limit that a loaded machine does not stretch.
Verilator stops at the first failed assertion and then writes no coverage
data, so each run is given ``+verilator+error+limit+100``. A known failure
then counts the coverage of its whole run, and its first error still fails
it.
The testbench, checkers and unit testbenches are not instrumented
(``dv/cov/coverage.vlt``).

Lines left out of the figures are listed in ``dv/cov/exclusions.txt``, each
with its reason, by line, by range or by the name of a function. The one entry
is the constant function that fills the LQ share tables of the interval
controller. It runs only at elaboration, but Verilator still counts its
lines.

Only some builds run under coverage, because each compile of the top-level
testbench is long. The builds are:

- the top-level testbench at THREADS=1, 2 and 4 with the default queue sizes,
- each unit testbench at its default sizes, the store queue code testbench
  (``tb_sq_ecc``) and the L1D arrays testbench (``tb_dcache``) among them.

The reduced builds, the other unit sizes and the parameter sweep run only in
the simulator. ``tso_model`` and the litmus enumeration contain no RTL. A row
that repeats an earlier row of the list with another seed alone also runs
only in the simulator, because it adds long runs and little coverage. The
coverage run prints the rows it leaves out under each rule.
A random-start test randomizes every register of the build in Verilator
(``+verilator+rand+reset+2``), not only the named module.

Every build is verilated and compiled by one make, so all compiles share one
pool of jobs, and the tests of a build start as soon as its model is linked.
The generated C++ is compiled at -O1. A file past 4 MB is compiled at -O0,
because GCC takes many minutes to optimize the long coroutines of the test
tasks and the tests spend little time in them. The compiles go through ccache
when it is installed. Each build writes the wall and processor seconds of its
verilation and of its compile to ``<build>.time`` beside its log.

Verilator inlines a task or function at every call. With the error tests the
initial block of the top-level testbench had grown to one coroutine of 85 MB
in the THREADS=1 build, and its compile at -O0 alone took over 1,670
processor seconds. We therefore mark the following
``/*verilator no_inline_task*/``:

- the test selectors (``ecc_dir_run``, ``pf_run``, ``prefetch_run`` and the
  others called from the initial block) and most ``test_*`` tasks that the
  initial block calls,
- the helpers that many tests call, such as the register access tasks,
  ``finish_test``, ``wait_idle`` and the error unit's register checks,
- the feed functions of the prefetch model and the memory and translation
  functions of ``lvl_tb_pkg``.

Verilator 5.052 refuses ``no_inline`` for tasks in a configuration file, so
the marks sit in the sources, where the simulator reads them as comments.
Verilator then reports IMPURE for each marked task, because it cannot order
the testbench variables the task writes. These variables are written between
clock edges exactly as by an inlined task, and the tests check the results,
so the coverage builds turn the warning off. A task that forks (``run_random``,
``measure_ld_st``, ``measure_fills``, ``test_share``, ``test_reset_mid`` and
``ecc_target_flips``) stays inline.

With the marks, the THREADS=1 build generates 99 MB of C++ in 199 files. Its
largest function is the initial block at 4.2 MB, followed by ``pf_run`` at
3.5 MB and ``ecc_dir_run`` at 2.5 MB. Verilation takes 83 processor seconds,
against 129 before.

Verilator gives a variable that is declared with an initial value inside a
loop of an initial or always block a static lifetime (IEEE 1800-2023, section
6.21), so the initial value is computed once and not on every pass. The
simulator computes it on every pass. Such declarations in the testbenches are
therefore written ``automatic``. The RAM fault module's request loops would
otherwise never empty their queues in Verilator, and the repair loop of the
error unit testbench would repair the same way of set 21 after it was
retired. ``verilator --lint-only -Wwarn-IMPLICITSTATIC`` finds these
declarations.

Verilator 5.052 crashes (signal 11, a few seconds into verilation) on a call
of a function in a named generate block by a relative name such as
``g_macros.read_word``. The same call by its path from the module
(``g_copy[c].g_way[w].g_macros.read_word``) verilates, so the RAM fault
module calls its tag macro functions that way.

A profile of tgt_fair in the THREADS=4 model (``perf``, 150 s) finds the
time spread over the generated code of the design, its checkers and the
BFMs' always blocks. The class, queue and string functions of the Verilator
run time take about 13% together, and none of them more than 1%. The
testbench draws its random numbers from its own generator and calls no
``randomize()``. The long runs seen earlier came from models compiled without
optimization on a loaded machine, so the testbench is unchanged.

Figures
~~~~~~~

================================ ============ =====================================
figure                           target       measured (``make coverage``)
================================ ============ =====================================
lines of ``rtl/``                90%          99.4% (5,291 of 5,325)
branches of ``rtl/``             90%          99.1% (1,884 of 1,902)
cover points hit                 every one    246 of 253
================================ ============ =====================================

These figures come from one run of ``make coverage`` inside ``.ci/run`` at
e7e1c37, whose RTL and tests are those of this tree: 224 tests on 10 builds
in 2,323 s on eight cores, beside ``make test``, with 3,286 processor
seconds compiling and merging and 2,613 running. The builds were ready
after 1,969 s. The seven cover points not hit are listed in the known
issues, and dir_ecc_reset, which fails in this build only, is listed there
too. The prefetcher's cover point of a load that waits for an MSHR and then
joins a prefetch MSHR was removed from the plan, because a prefetch never
allocates while a load waits and a load that finds a prefetch MSHR in LS1
joins it there. The 34 lines and 18 branches left by this run were not read
one by one.

Error protection
~~~~~~~~~~~~~~~~

The error unit and the two SECDED users were measured by their unit rows
alone (``run_cov.py --filter`` and ``--builds`` on the unit rows and
builds). The top-level error rows are not included.

=========================== ============== ============== ==========================
file                        lines          branches       rows
=========================== ============== ============== ==========================
``lvl_ras.v``               32 of 32       8 of 8         unit_ras_1, unit_ras_rinit
``lvl_ras_event.v``         124 of 124     22 of 22       unit_ras_1, unit_ras_rinit
``lvl_ras_history.v``       92 of 96       25 of 26       unit_ras_1, unit_ras_rinit
``lvl_ras_queue.v``         168 of 170     84 of 86       unit_ras_1, unit_ras_rinit
``lvl_secded.v``            none           none           unit_sq_ecc
``lvl_sq_merge.v``          none           none           unit_sq_ecc
=========================== ============== ============== ==========================

The two branches left in ``lvl_ras_queue.v`` are a recovery report that is
not taken in its first cycle (M_REPORT held) and a clean recovery that waits
in M_EVICT for ``s_clean_done``. The unit testbench takes the report and
answers the eviction in the first cycle.
``lvl_secded.v`` and ``lvl_sq_merge.v`` hold only continuous assignments,
which carry no line or branch point in Verilator. Their cases are counted by
the drain's cover points in ``lvl_sq_cov.sv``, and the codec has formal
tasks of its own.

The four lines and the branch left in ``lvl_ras_history.v`` disable a way at
once when a queue error retires it and its line has already left (a second
error on a pair whose tag was lost). The lost-tag case of the unit testbench
(set 50) has no earlier error on its pair, so it never retires.

The unit rows leave seven cover points of ``lvl_ras_cov.sv`` at zero:
``c_repair_dropped``, ``c_inject_tag_all``, ``c_amo_corrected``, and the
corrected and uncorrectable points of the victim and probe readers. The
top-level error rows are meant to reach all seven.

An earlier run on a loaded machine was made in pieces at 2 to 3 jobs, and
its step times are kept below. The processor time is the measure that
carries over to another machine:

=============================================== ================== ===========================
step                                            processor time     wall time, loaded machine
=============================================== ================== ===========================
verilate one top-level build                    55 s               9 to 12 min
compile one top-level build (169 files)         630 s              18 min at 3 jobs
of which the test-task file at -O0              100 s              18 min
compile one unit build                          about 200 s        10 min at 2 jobs
run the 116 tests                               1,630 s            about 2 hours at 2 to 3 jobs
longest test (litmus_2p2w)                      100 s              13 min
merge and count                                 15 s               20 s
=============================================== ================== ===========================

On eight idle cores the three top-level builds compile side by side in about
5 minutes after a minute of verilation, and the tests take about 4 more, so
``make coverage`` should take about 10 minutes. This estimate is not
measured.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
modules of ``dv/cov/`` that are bound to the units, and they count in every
build that holds the unit. The script reads every ``c_`` label from the
sources and fails the run when one has a count of zero over all builds. A
count is found by the file and the label, so a model built before the lines
of a cover file moved still counts, and a point whose meaning changes is
given a new label.
Verilator counts a plain ``cover property`` but not ``get_coverage()`` or
``binsof``, so no covergroup is used.
Loads read a locked line like any other, so no unit sets the LOCK wait
reason and it has no point. The L2 sends no probe for a line between its
GRANT and the GRANT_ACK (interface specification, Probe channel), so no point
counts a probe that meets a pending GRANT_ACK. ``lvl_dir_probe_passes_grant``
places a probe in the first cycle after the GRANT_ACK instead.

=========================== ======================================================== ===========================
group                       cover points                                             read from
=========================== ======================================================== ===========================
load wait reasons           every reason from TLB to PAIR but LOCK, and DONE         LQ update ports
squash causes               store-address check, snoop, and the snoop split into a   each LQ entry
                            probe or eviction and a sibling thread's L1D write
forwarding                  full, waits for data, partial, refused (partial cover    LS3 flags of the SQ
                            with another overlap, AMO or SC, split store), behind a  forwarding unit
                            fence, behind a predicted store
probes                      an MSHR in each of its four phases, a writeback entry    miss unit
                            in READ, DATA and ADDR
L2 request classes          request and acknowledgement sent, and a request held     L2 channel unit
                            without credit
L2 messages                 each request and response, a response error, probes      top-level ports
                            to I and to S, the L2 out of probe credits
atomics                     each AMO function, SC success and failure, LR            top-level ports
exceptions                  load and store page faults, access faults and            top-level ports
                            misaligned atomics
page crossing               a load and a store issued across a 4 KiB boundary        top-level ports
DTLB walks                  4 KiB, 2 MiB and 1 GiB pages, page fault, access error   top-level ports
SQ partition layouts        one, two and four partitions                             allocation unit
MMIO load                   the LQ hands an MMIO load to the atomics unit            LQ ports
data errors by reader       a corrected and an uncorrectable half for each load      error unit inputs
                            pipe, the drain (store group or SC), the AMO, the
                            victim read and the probe read, and a poisoned drain
                            half
maintenance outcomes        none, scrub, clean recovery, dirty recovery (poison)     maintenance queue
tag repair                  repair from the majority and from each good copy, a      repair queue
                            lost tag of a clean and of a dirty line, nothing to
                            repair, a repair not granted or dropped
queue drops                 maintenance and repair requests dropped because the      error unit queues
                            queue is full or holds the same entry, an urgent group
retirement                  a way retired from the queue and from the drain, the     error history
                            retirement limit, a way disabled, each eviction owner
injection                   RAS_INJECT armed for one and two data bits, for tag      register block
                            copy 0, 1 and 2 and all copies, taken and disarmed
error reporting             both interrupts, a saturated and a cleared counter,      register block and
                            an event overflow, FATAL and WAY_RETIRED events          error unit
=========================== ======================================================== ===========================

Not yet verified
----------------

- All five proofs are unbounded, at the sizes given above, and no proof runs
  over the top level. The proofs state safety only. That a store drains or a
  miss completes in the end is left to the end-of-test checks of the
  simulation.
- A store lost to a Grant error counts as visible from its drop, two cycles
  before ``m_st_error`` rises, and the model takes the rise, so it would
  refuse a load that reads memory under the lost store, or an AMO or SC of
  the thread that starts, in those two cycles. No test has met that case.
- A store lost to a Grant error while its thread's ST_ERROR bit is already
  set counts as visible from a cycle that the ports do not show. For the
  start of an AMO or SC the model takes the cycle after the Grant error. For
  loads it keeps the store's bytes until a younger store of the thread
  becomes visible, a load behind a fence or an AMO or SC commits, or the
  test ends, so a load that reads memory under such a store in between would
  be refused. No test has met that case.
- Rule-removal probe P27 is not reached at the ports (Rule-removal probes).
- The rule of Loads after a failed miss judges only a pass that met a GETS
  already sent for every line the load reads. The load whose own pass sent
  the GETS, and a load that waited for an MSHR and was given one through the
  miss pipe, are not judged. On the reduced build most misses wait for an
  MSHR, so rnd_err_split_t2 takes 240 pairs and 2,000 micro-ops per thread
  to reach its 15 cases.
  The other random rows with Grant errors (rnd_err_1, _2, rnd_mix_t4_1 and
  rnd_mix_t4_pf_1) pass with the rule, but it judges none of their loads.
- Two-thread random traffic is short: rnd_t2_1, rnd_atomic_t2, rnd_mmio2_t2
  and rnd_small_t2 (the reduced build) each run one seed.
- dir_park_ready_t4 counts the cycles of a low ready from the cycle in which
  every SQ partition is empty. The bound of the specification also counts
  from the last commit or flush of a load of a moving thread, so a run in
  which such a load commits after the partitions are empty would fail the
  test although the bound holds. Seed 1 measures at most 6 cycles.
- The parameter sweep runs one random test at each of nine points, on one
  seed each. Store-queue repartitioning is reached by rnd_park_t4_1 to _4
  and the dir_park tests.
- The interval controller's caps are checked only by dir_share, in four
  states whose classes the traffic makes plain, by dir_park_caps_t4 for the
  total, and by the cap floor and total assertions. No model follows the occupancy, miss-wait and refusal
  counts of random traffic, and the classes kept over a change of the active
  set are not checked.
- The registers are checked after reset, written and read back by
  cov_csr, and its traffic bounds the performance counters, but no model
  predicts ``STATUS`` or the counters in random traffic.
- The store-queue drain-rate mode of its unit testbench is not in the test
  list, and the L1D's pipe-1 share replay is counted by the unit testbench but
  not required.
- Error protection: the fault module flips bits in the RTL's RAM models
  named in ``lvl_ram_paths.svh``, so the netlist checks of ``make pnr``
  leave it out and run no error test.
- Error protection: after the error that would retire an eighth way, the
  specification leaves open whether the pair stays in the history, so
  dir_ecc_ec4 checks only the first event of that step, that FATAL is
  pending and that no retirement came.
- Error protection: the random tests bound RAS_CE_COUNT from below and
  RAS_UE_COUNT from above, but do not predict either counter exactly. The
  specification does not say whether a load pass that reads a corrected half
  and then replays for another reason reports it, drain, AMO, victim and
  probe reads of flipped halves are not counted by the testbench, and a
  probe can end a recovery before it runs.
- Error protection: a double error in a clean line is only "may be lost" in
  the random tests, so there a load of a half that was in fact poisoned is
  allowed to fault or to return its value. The directed tests, which know
  the line is dirty, require the fault.
- The synthesized netlist is simulated only by ``make pnr``, outside CI, and
  only from X. It runs the reset check and one top-level test (rnd_basic,
  seed 1), and both pass.
- Prefetcher: the seven litmus rows with every thread's prefetcher on send
  no prefetch, because their few lines never train a stride, so they add
  nothing over the plain rows. The random four-thread rows with the
  prefetcher on check every load value and print the two prefetch counters,
  but no model predicts their prefetches. rnd_atomic, rnd_mix_sv39 and the
  four-MSHR sweep with the prefetcher on send only one to five prefetches.
- Prefetcher: the drop of a prefetch whose GETS cannot leave in its
  allocation cycle is not visible at the ports. dir_pf_replay_train, whose
  stream meets its own GRANT_ACKs, therefore accepts the expected prefetches
  in order with at most a tenth of them left out. The other model-compared
  tests demand every expected prefetch.
- Prefetcher: no test measures whether a prefetch delays a demand request by
  a cycle on the request channel. dir_pf_dirty_victim compares the average
  latencies with a margin of 10% plus two cycles.
