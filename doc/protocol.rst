L1D to L2 protocol
==================

The L1D is a write-back, write-allocate cache kept coherent with the private
L2 by an invalidation protocol. The L2 is inclusive of the L1D, keeps a
directory entry for every line the L1D may hold and stands for every other
agent in the system. The L1D asks for lines on the request channel, the L2
answers on the response channel, and the L2 asks the L1D to give up or
downgrade a line on the probe channel. A store becomes visible when it writes
a line that the L1D holds in E or M.

Clean lines (S and E) are evicted silently, so the directory is imprecise in
one direction only: the L1D may hold less than the L2 records, never more.
Dirty lines leave through the writeback buffer with a PUTM.

The port-level encoding of these messages is in the interface specification
(section "L2 channels"). This note gives their rules, which are part of that
specification.

Messages
--------

.. list-table::
   :header-rows: 1

   * - Message
     - Channel and class
     - Beats
     - Meaning
   * - GETS
     - request, REQ
     - 1
     - read miss
   * - GETM
     - request, REQ
     - 1
     - ownership for a store, AMO, SC or prefetch, from I or S
   * - PUTM
     - request, REQ
     - 2
     - writeback of a dirty victim
   * - UC_RD, UC_WR
     - request, REQ
     - 1
     - uncached access
   * - PROBE_ACK
     - request, ACK
     - 1
     - probe done, the L2 copy is current
   * - PROBE_ACK_DATA
     - request, ACK
     - 2
     - probe done, with the modified line
   * - GRANT_ACK
     - request, ACK
     - 1
     - the granted line is installed and visible to probes
   * - GRANT
     - response
     - 2
     - GRANT_SHARED or GRANT_UNIQUE, with error flag, always with data
   * - PUT_ACK
     - response
     - 1
     - the L2 has taken a PUTM
   * - PROBE_TO_I, PROBE_TO_S
     - probe
     - 1
     - give up the line, or keep it read-only

A GRANT to a GETM is always GRANT_UNIQUE and always carries the whole line.
The L1D installs a unique line as E and turns it into M silently on its
first store, so the L2 does not know whether an owned line is dirty.

Credits and ordering
--------------------

.. list-table::
   :header-rows: 1

   * - Credit
     - Taken
     - Returned
   * - REQ (GETS, GETM, PUTM, UC_RD, UC_WR)
     - by the L1D with the first beat
     - by the L2 when it takes the message
   * - ACK (PROBE_ACK, PROBE_ACK_DATA, GRANT_ACK)
     - by the L1D with the first beat
     - by the L2 when it takes the message
   * - probe
     - by the L2 with each probe
     - by the L1D when it sends the answer to that probe

The L2 sends a GRANT or a probe only with an ACK credit reserved for its
answer, so an acknowledgement never waits for a credit or behind GETS and
GETM. Responses need no credit.

The L1D must assume no order between different responses (a GRANT may pass a
PUT_ACK) and none between the REQ and ACK classes (a PROBE_ACK may pass a
PUTM). Probes are answered in arrival order. The L2 serves the requests of
one line in arrival order.

L1D line states
---------------

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - I
     - not held (the way may be reserved for a fill)
   * - S
     - clean, read-only
   * - E
     - clean, unique, writable
   * - M
     - dirty, unique, writable

Besides its state, a line can have an MSHR (GETS or GETM outstanding), a
writeback entry (PUTM not started, or PUTM sent and PUT_ACK awaited) or a
GRANT_ACK still to send. A line in the writeback buffer is never in a way, an
MSHR or the fill pipeline (rule 9).

The table gives the L1D's answer to every message. A message in a row marked
"error" never arrives when the L2 follows its rules, and the testbench flags
it.

.. list-table::
   :header-rows: 1

   * - L1D state
     - Message
     - Action
     - Next state
   * - I, no MSHR
     - PROBE_TO_I or PROBE_TO_S
     - PROBE_ACK
     - I
   * - I, GETS or GETM outstanding
     - PROBE_TO_I or PROBE_TO_S
     - PROBE_ACK, the MSHR keeps waiting
     - I
   * - S (with or without GETM outstanding)
     - PROBE_TO_I
     - snoop event, clear reservations, PROBE_ACK, an MSHR keeps waiting
     - I
   * - S
     - PROBE_TO_S
     - error
     -
   * - E
     - PROBE_TO_I
     - snoop event, clear reservations, PROBE_ACK
     - I
   * - E
     - PROBE_TO_S
     - snoop event, clear reservations, PROBE_ACK
     - S
   * - M
     - PROBE_TO_I
     - snoop event, clear reservations, PROBE_ACK_DATA
     - I
   * - M
     - PROBE_TO_S
     - snoop event, clear reservations, PROBE_ACK_DATA
     - S
   * - locked by a drain, AMO or SC
     - any probe
     - wait until the unlock, then as above
     -
   * - writeback entry, PUTM not started
     - any probe
     - PROBE_ACK_DATA from the entry, free the entry, no PUTM is sent
     - I
   * - writeback entry, PUTM started
     - any probe
     - wait until PUT_ACK, then PROBE_ACK
     - I
   * - GRANT taken, GRANT_ACK not sent
     - any probe
     - error
     -
   * - I, GETS outstanding
     - GRANT
     - install, free the MSHR, wake waiters, GRANT_ACK
     - S or E
   * - I or S, GETM outstanding
     - GRANT_UNIQUE
     - install the whole line over any S copy, free the MSHR, wake waiters,
       GRANT_ACK
     - E
   * - I or S, GETS or GETM outstanding
     - GRANT with error
     - install nothing, drop an S copy with a snoop event, free the MSHR,
       report the error, GRANT_ACK
     - I
   * - writeback entry, PUTM sent
     - PUT_ACK
     - free the entry, wake requests held on the line
     - I
   * - any other
     - GRANT or PUT_ACK
     - error
     -

Pipelines
---------

The third tag copy serves one lookup a cycle. A fill's tag write comes first,
then the probe pipe (P0), then the drain and atomic pipe (D1), then the miss
pipe (M1). The loser retries in the next cycle (D1 goes back to D0).

A probe is looked up in P0 and applied in P1. From P0 to P1 the probe holds
the line with a probe lock, which holds off D1, victim choice and the first
PUTM beat of that line. The drain and AMO lock runs from D1 to the write
stage, four cycles, so a probe waits at most four cycles on a lock. No new
lock can be taken on the line while the probe waits, because the line is
still locked and the probe then wins the tag port.

The fill pipeline has three stages after the last GRANT beat is accepted. The
MSHR is free in the next cycle, the tag, state and data are written in the
third stage, and GRANT_ACK is sent in the cycle after that, when the tag
write is readable by the probe pipe. Until then the fill pipeline answers the
line compares of LS1, D1 and the miss pipe.

Settled rules
-------------

The two models settled these rules. The RTL must follow them, and the
testbench checks them.

1. A probe that meets an outstanding GETS or GETM with the line in I is
   answered with PROBE_ACK, and the MSHR keeps waiting. Its GRANT carries the
   value written after the probe.
2. A probe that meets a GETM for a line held in S invalidates the S copy with
   a snoop event and is answered with PROBE_ACK. The GRANT then carries the
   whole line, which replaces the copy. Grant data is never merged with an
   older copy.
3. A PROBE_TO_S on a line in E downgrades it and is answered without data,
   because E is clean.
4. A probe that finds a writeback entry whose PUTM has not started takes the
   entry's data into a PROBE_ACK_DATA and frees the entry, and no PUTM is
   sent. Once the first PUTM beat has left, the PUTM completes.
5. A probe that finds a writeback entry whose PUTM has started waits at the
   head of the probe pipe until PUT_ACK, and is then answered with
   PROBE_ACK. Answering at once is wrong, because the PROBE_ACK can pass the
   PUTM and the L2 would serve its stale copy.
6. GRANT_ACK is sent for every GRANT, an error GRANT included, in the cycle
   after the fill's tag write. The L2 sends no probe for the line between
   GRANT and GRANT_ACK. If GRANT_ACK left with the last beat, a probe could
   find the line not yet installed, be answered with PROBE_ACK, and the fill
   would then install a second writer.
7. A line with an MSHR keeps its way reserved, and a reserved way is never a
   victim. For a GETM from S the S copy stays readable in that way until a
   probe or the fill replaces it.
8. A store, AMO or SC to a line with an outstanding GETS waits for that fill
   and then asks for GETM if the line came in S. An MSHR never changes its
   request.
9. Every new miss, ownership request and prefetch (in LS1, D1 and the miss
   pipe) is compared with the writeback buffer as well as with the MSHRs and
   the fill pipeline, and waits while the line is in the buffer, until
   PUT_ACK. PUT_ACK is a wake event.
10. A GRANT with error installs nothing. Waiting loads get an access fault,
    and a committed store or AMO drops its write and sets the thread's sticky
    error bit.
11. The probe lock (P0 to P1) holds off D1, victim choice and the first PUTM
    beat of the line. Without it a drain that reaches D1 while the probe is
    in P1 locks a line the probe then invalidates, and the store is written
    into a line the L1D no longer owns.
12. A lock (drain, AMO, SC or probe) counts for victim choice in the cycle it
    is taken. A load in LS1 that picks its victim in the cycle a drain locks
    that line in D1 would otherwise evict it under the drain.
13. A snoop event (probe invalidation or downgrade, eviction, sibling write)
    is compared with every executed load and with the loads in LS1 to LS3.
14. A wake event (fill tag write, PUT_ACK) also reaches a wait that D1 or the
    miss pipe records in the same cycle, as it does for LS1 to LS3.
    Otherwise a drain that finds the fill in its last stage waits for a wake
    that has just passed, and its thread hangs.
15. A way is not a victim in the four cycles after its fill's tag write. In a
    set whose other ways are reserved or locked, a miss pipe that retries
    every cycle otherwise evicts each fill before the op that asked for it
    reaches it, and the two ops evict each other forever.
16. An eviction clears every LR reservation on the line. A probe that finds
    the line gone clears nothing, so without this an SC can succeed after
    another core wrote the line.
17. One MSHR is allocated per cycle, and the miss pipe and D1 go before LS1.
    While any op waits for a freed MSHR, LS1 and D1 do not allocate
    directly, so a freed MSHR always goes through the miss pipe.
18. The miss pipe gives a freed MSHR to the oldest waiting load, except that
    a waiting drain, AMO or SC goes first once two loads have been given an
    MSHR since it started waiting.
19. A miss whose set has no victim (every way reserved, locked or in its four
    cycles after a fill, or a dirty victim with the writeback buffer full)
    waits as if the MSHR file were full.
20. On the request channel a waiting GETS or GETM goes ahead of a PUTM that
    has not started, and the two PUTM beats are consecutive.

Decisions
---------

These points were open in the architecture, and we chose as follows.

- A probe never waits for an outstanding GETS or GETM (rule 1). The L2 is
  what orders the two, because it serves the request only after the probe's
  transaction has finished.
- PROBE_ACK_DATA is sent only from M or from a writeback entry, never from E.
- GRANT_ACK waits for the tag write (rule 6) rather than having the probe
  pipe compare against the fill pipeline.
- A probe waits on a drain or AMO lock for at most four cycles, and on a
  started PUTM until PUT_ACK (rule 5). The second wait is bounded only by the
  L2, which must therefore take a PUTM even while a probe for that line is
  outstanding and never hold a PUTM behind a request for a busy line.
- The probe pipe takes a lock of its own (rule 11) rather than comparing D1
  and the victim choice against P1.
- A miss that is held on the writeback buffer keeps waiting until PUT_ACK and
  not only until its PUTM has been sent. With rule 5 the message model also
  passes with the shorter hold, but the longer one keeps a line in one place
  (rule 9), so the probe pipe never has to choose between two hits.
- The fairness bound for writers waiting on a freed MSHR is two load grants.

L2 rules
--------

The L2 is a testbench model, and it must follow these rules.

- It sends no probe for a line from the GRANT of that line until the
  GRANT_ACK.
- It answers every GETM with the whole line. Without data, a GETM sent after
  the L1D dropped its S copy silently would leave the L1D with no data.
- It takes a PUTM even while a probe for that line is outstanding, updates
  its copy, records the L1D as not holding the line and sends PUT_ACK.
- It never lets a GETS or GETM that waits for a busy line hold up a later
  request for another line. A strictly in-order L2 deadlocks with rule 5: a
  probe waits for a PUT_ACK whose PUTM sits behind a GETM for a line whose
  probe waits behind the first probe.
- A GETS or GETM from an L1D recorded as owner means that the L1D dropped a
  clean E copy, and the L2's own copy is current. A PROBE_ACK means the same.

Models
------

``make model`` runs both models with rumur, each run limited to five minutes
on two cores. Each run either must find no error or, for a variant with one
rule switched off, must stop on the named error. The models keep their rule
switches as constants, and the make target edits them in a copy.

The message model (``model/lvl_proto.m``) has two lines, one MSHR per line,
one writeback entry, two REQ credits, two probe credits, values 0 to 2 and an
abstract other core that reads and writes through the L2. Every message is
one step, and the core loads, stores and evicts at any time. It checks that a
valid L1D copy holds the last value in the global order and that every read
by the other core returns it, that a line in E or M is recorded by the L2 as
owned by the L1D, that a line in the writeback buffer is in no other L1D
structure, that every MSHR, probe, writeback entry and busy L2 line can still
finish from every state (rumur liveness, which proves that completion stays
reachable and not that it happens under every schedule), that no state is
stuck, and that no message arrives that its state does not expect. Cover
points confirm that the races of rules 1, 2, 4 and 5, a PUTM meeting a probe
at the L2, a probe to S taking dirty data, and an error GRANT dropping an S
copy are reached.

The pipeline model (``model/lvl_pipe.m``) is cycle by cycle. One load pipe
(LS0 to LS3), the drain and atomic pipe (D0, D1, D2, D3, write), the miss
pipe (M0, M1), the probe pipe (P0, P1), the fill pipeline and the request
channel each compute their next state from the current one. Each thread has
one operation at a time (load, LR, store, AMO or SC). In each cycle either
the core issues one operation or the L2 takes one action (serve a request,
send a GRANT beat or PUT_ACK, or let the other core read or write). It has
one set, and it checks the message model's properties plus these:

- a load returns the last write in the global order,
- an executed load that no snoop event has hit still finds its line and its
  value in the L1D,
- a store, AMO or SC writes only a line held unique, and an AMO is atomic,
- an SC succeeds only if no other agent wrote the line since its LR,
- a probe waits at most four cycles on a lock,
- a waiting writer sees at most two load grants before it gets an MSHR,
- every operation, probe and writeback can always still complete.

.. list-table::
   :header-rows: 1

   * - Run
     - Size and operations
     - States
     - Time
   * - proto
     - message model as specified
     - 602,484
     - 20 s
   * - pipe_miss
     - 2 lines, 1 way, 2 MSHRs, thread 0 loads, thread 1 stores, probes
     - 1,328,981
     - 99 s
   * - pipe_lock
     - 2 lines, 1 way, thread 0 stores, thread 1 AMOs, probes
     - 662,904
     - 202 s
   * - pipe_lrsc
     - 2 lines, 1 way, thread 0 LR and SC, thread 1 stores, probes, one value
     - 181,832
     - 46 s
   * - pipe_fair
     - 2 lines, 1 way, 1 MSHR, threads 0 and 1 load, thread 2 stores, no
       probes, one value
     - 79,361
     - 18 s

The times were measured with ``make model`` on two cores. The pipeline
configurations use one REQ credit and one probe credit, because two of each
pushed them past five minutes.

What the models leave out
-------------------------

- Uncached reads and writes, whose addresses never hold cached lines.
- The message model has no pipelines, locks or timing. It treats a GRANT and
  a PUTM as single messages.
- The pipeline model has one load pipe, no store queue (a load never
  forwards, and a thread's own drain never meets its own load), no
  coalescing, no read-modify-write merge, no GRANT errors, and only one of
  the core and the L2 acting in a cycle. Its LS0 picker always serves the
  lowest thread first, which is allowed only because liveness is checked as
  reachability. It runs with one REQ and one probe credit.
- The pipeline model has one way. At that size a PUTM always leaves before a
  new miss to its line can find a victim, so the stale-read race of rule 9
  is shown by the message model only, and the pipeline model checks only
  that the rule keeps a line in one place.
- The LR/SC and fairness configurations use a single data value, so they
  check no data. The fairness configuration has no probes.
- Liveness is checked as "can still complete", so starvation under an
  adversarial schedule is not excluded. The fairness rule (rule 18) is
  checked as a safety bound instead.

Counterexamples and their tests
-------------------------------

Each counterexample below is what a model found with one rule switched off.
The directed test named for it must pass with the rule in place. Line A and
line B map to the same set, and "fill the set" means loading other lines of
that set so that the named line is the PLRU victim.

``lvl_dir_miss_on_writeback`` (rule 9, run proto_miss_on_writeback)
  Thread 0 stores 1 to A, and A is M while the L2 holds 0. The L2 model
  returns no REQ credit, so PUTM A cannot start. A load of B (after filling
  the set) evicts A into the writeback buffer. A load of A then misses.
  The test checks that no GETS A is sent before PUT_ACK A and that the load
  returns 1. Without rule 9, GETS A passes PUTM A, the L2 serves 0, and the
  load returns 0.

``lvl_dir_probe_passes_putm`` (rule 5, run proto_probe_passes_putm)
  A is M with value 1. A is evicted, and both PUTM beats are sent. The L2
  model holds the PUTM, probes A to S, and delays PUT_ACK. The test checks
  that the PROBE_ACK comes only after PUT_ACK and that the other core then
  reads 1. Without rule 5 the PROBE_ACK arrives first and the L2 serves 0.

``lvl_dir_probe_passes_grant`` (rule 6, runs proto_probe_passes_grant and pipe_grantack_at_last_beat)
  Thread 1 stores to A, which is not held, so GETM A is sent. The L2 model
  sends both GRANT beats and probes A to I in the first cycle it may, which
  is the cycle after it takes GRANT_ACK. The test checks that GRANT_ACK comes
  no earlier than one cycle after the fill's tag write, that the probe is
  answered from the installed line (PROBE_ACK_DATA once the store has
  written), and that the other core's write is not lost. With GRANT_ACK at
  the last beat, the probe misses the fill, the line is installed unique
  after the PROBE_ACK, and two writers exist.

``lvl_dir_getm_without_data`` (L2 rule, run proto_getm_without_data)
  A is loaded in S, then dropped silently by filling the set. A store to A
  sends GETM A while the L2 still records the L1D as sharer. The test checks
  that the GRANT carries data and that the store merges into it. It also
  checks the L2 model itself, which must never answer GETM without data.

``lvl_dir_putm_behind_busy_line`` (L2 rule, run proto_putm_behind_busy_line)
  A is M and B is S. Thread 1 stores to B, so GETM B is sent. A is evicted
  and its PUTM follows GETM B. The L2 model probes A to I and then B to I
  before it serves GETM B. The probe of A waits for PUT_ACK A (rule 5). The
  test checks that the L2 model serves PUTM A while GETM B waits and that
  both probes complete. A strictly in-order L2 hangs here.

``lvl_dir_fill_in_cam`` (run pipe_fill_not_in_cam)
  Thread 0 misses on A. The last GRANT beat is accepted in cycle a. Thread 1
  issues a load of A that is in LS1 in cycle a+1, a+2 or a+3 (one test per
  cycle). The test checks that no second GETS A is sent and that A ends in
  one way. Without the fill pipeline in the line compare, the load allocates
  a second MSHR.

``lvl_dir_probe_lock`` (rule 11, run pipe_probe_unlocked)
  A is E in the L1D. Thread 1's store to A drains and reaches D1 in the
  cycle after a probe to I for A enters P0. The test checks that the drain
  waits, asks for ownership again and writes only after a new GRANT, and
  that the L2 ends with the store's value. Without the probe lock the drain
  locks the line in D1 while P1 invalidates it, and the write stage writes a
  line that is no longer held.

``lvl_dir_lock_same_cycle`` (rule 12, run pipe_lock_next_cycle)
  A is E and the set is otherwise full of reserved or locked ways. Thread 1's
  store to A reaches D1 in the same cycle as thread 0's load miss on B is in
  LS1. The test checks that B does not pick A's way and that the store is
  written to A.

``lvl_dir_snoop_in_pipe`` (rule 13, run pipe_snoop_misses_pipe)
  Thread 0's load of A is in LS2 while a miss on B evicts A in the same
  cycle. The test checks that the load replays and then misses. Without the
  compare of LS1 to LS3, the load returns A's data and stays executed
  although A has left the L1D, so a later write by another core is never
  seen by it.

``lvl_dir_wake_same_cycle`` (rule 14, run pipe_wait_misses_wake)
  Thread 1's store to A misses, and its GETM is granted. The drain is
  replayed (by a lost tag port) so that it is in D1 in the cycle the fill of
  A writes its tag. The test checks that the store completes within a
  bounded time.

``lvl_dir_fill_guard`` (rule 15, run pipe_fill_evicted_at_once)
  Every way of a set but one is locked or reserved. Thread 0's load of A and
  thread 1's store to B map to that set and miss repeatedly. The test checks
  that both complete, and that a way is not chosen as a victim in the four
  cycles after its fill.

``lvl_dir_evict_clears_reservation`` (rule 16, run pipe_eviction_keeps_reservation)
  Thread 0 runs LR A, and A is S. Thread 1's store to B evicts A. The other
  core writes A, and its probe finds nothing. Thread 0's SC A must fail.

``lvl_dir_writer_gets_mshr`` (rule 18, run pipe_loads_first)
  A build with four MSHRs. Three threads keep issuing loads that miss, so
  every MSHR is busy and loads wait for one. Thread 3's committed store needs
  GETM. The test checks that the store's GETM is sent after at most two
  further load GETS once the store started waiting.

The races that need a test but gave no counterexample are also covered by
directed tests:

- ``lvl_dir_probe_meets_gets``: a probe to I for A while GETS A is
  outstanding (rule 1).
- ``lvl_dir_probe_meets_getm``: a probe to I for A while A is S and GETM A is
  outstanding. A load of A before the probe returns the old value and is
  squashed by the snoop event if an older load of its thread is pending.
  The GRANT brings the other core's value (rule 2).
- ``lvl_dir_probe_unsent_putm``: the L2 model returns no REQ credit, so
  PUTM A waits, and a probe for A gets PROBE_ACK_DATA with the dirty value.
  No PUTM A is ever sent (rule 4).
- ``lvl_dir_probe_on_lock``: a probe for A arrives while an AMO holds A
  locked. The PROBE_ACK_DATA carries the AMO's result and comes at most four
  cycles after the probe would otherwise have been taken.
- ``lvl_dir_evict_executed_load``: an eviction of a line that executed loads
  have read raises a snoop event for them (rule 13).
