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

The values of these messages are in the interface specification (section
"Encodings"), and their ports in its section "L2 channels". This note gives
their rules, which are part of that specification.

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
pipe (M1). The loser retries in the next cycle (D1 goes back to D0). Because
the tag write wins the port, neither D1 nor M1 can find a fill in its last
stage and record a wait on it.

A probe is looked up in P0 and applied in P1. From P0 to P1 the probe holds
the line with a probe lock, which holds off D1, victim choice and the first
PUTM beat of that line. The drain lock runs from D1 to the write stage,
four cycles when the write stage finds its banks free. An AMO also reads the
line and runs its ALU under the lock, which then lasts eight cycles. A probe
therefore waits on a lock for at most four or eight cycles plus the bank
wait. No new
lock can be taken on the line while the probe waits, because the line is
still locked and the probe then wins the tag port.

The fill pipeline has three stages, and stage 1 is the cycle in which the
last GRANT beat is accepted. The MSHR is free from stage 2, and the tag,
state and data are written in stage 3. GRANT_ACK is sent in the cycle after
stage 3, when the tag write is readable by the probe pipe, or one cycle later
when the request channel then carries the second beat of another message
(interface specification, Response channel). Until the tag write the fill
pipeline answers the line compares of LS1, D1 and the miss pipe.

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
6. Exactly one GRANT_ACK is sent for every GRANT, an error GRANT included,
   and never before the cycle after the fill's tag write. The L2 sends no
   probe for the line between GRANT and GRANT_ACK. A probe that passed the
   GRANT would find the line in I, be answered with PROBE_ACK, and the fill
   would then install a second writer.
7. A line with an MSHR keeps its way reserved, and a reserved way is never a
   victim. For a GETM from S the S copy stays readable in that way until a
   probe or the fill replaces it.
8. A store, AMO or SC to a line with an outstanding GETS waits for that fill
   and then asks for GETM if the line came in S. When that GRANT has an
   error, rule 11 applies instead. An MSHR never changes its request.
9. Every new miss, ownership request and prefetch (in LS1, D1 and the miss
   pipe) is compared with the writeback buffer as well as with the MSHRs and
   the fill pipeline, and waits while the line is in the buffer. The fill
   pipeline is compared until its tag write is readable.
10. Freeing a writeback entry is a wake event for its line, whether PUT_ACK
    frees it or a probe takes its data (rule 4). Without the second, a load
    that waits on the entry is never woken.
11. A GRANT with error installs nothing. Waiting loads get an access fault.
    A committed store drops its write and sets the thread's sticky error
    bit, or asks again, as the interface specification (section Errors)
    gives. An AMO or SC that waited on the GETS or GETM, its own or
    another's, takes an access fault, writes nothing and leaves the sticky
    error bit alone. A prefetch MSHR that no load joined before the last
    GRANT beat reports the error to no one (see Prefetch).
12. The probe lock (P0 to P1) holds off D1, victim choice and the first PUTM
    beat of the line.
13. A lock (drain, AMO, SC or probe) counts for victim choice in the cycle it
    is taken.
14. A snoop event (probe invalidation or downgrade, eviction, sibling write)
    is compared with every executed load and with the loads in LS1 to LS3.
15. A wake event also reaches a wait that D1 or the miss pipe records in the
    same cycle, as it does for LS1 to LS3. This matters for PUT_ACK, which
    can arrive in the cycle D1 finds the line in the writeback buffer.
16. A way is not a victim in the four cycles after its fill's tag write.
    Otherwise, in a set whose other ways are reserved or locked, a miss that
    retries every cycle evicts each fill before the op that asked for it
    reaches it, and the two ops evict each other forever.
17. An eviction clears every LR reservation on the line. A probe that finds
    the line gone clears nothing, so without this an SC can succeed after
    another core wrote the line.
18. One MSHR is allocated per cycle, D1 and the miss pipe before LS1. While
    any op waits for a freed MSHR, LS1 and D1 do not allocate directly, so a
    freed MSHR always goes through the miss pipe.
19. The miss pipe gives a freed MSHR to the oldest waiting load, except that
    a waiting drain, AMO or SC goes first once two loads have been given an
    MSHR by the miss pipe since it started waiting.
20. A miss whose set has no victim (every way reserved, locked or in its four
    cycles after a fill, or a dirty victim with the writeback buffer full)
    waits as if the MSHR file were full.
21. On the request channel a waiting GETS or GETM goes ahead of a PUTM that
    has not started, and the two PUTM beats are consecutive.

Decisions
---------

These points were open in the architecture, and we chose as follows.

- A probe never waits for an outstanding GETS or GETM (rule 1). The L2
  orders the two, because it serves the request only after the probe's
  transaction has finished.
- PROBE_ACK_DATA is sent only from M or from a writeback entry, never from E.
- GRANT_ACK waits for the tag write (rule 6) rather than having the probe
  pipe compare against the fill pipeline. The pipeline model also passes
  with GRANT_ACK at the last beat, because a probe cannot reach P0 before the
  tag write at the model's shortest L2 turnaround. We keep the later
  GRANT_ACK so that correctness does not rest on the L2's latency.
- A probe waits on a drain lock for at most four cycles and on an AMO lock
  for at most eight, plus the wait for the banks, and on a started PUTM
  until PUT_ACK (rule 5). The second wait is bounded only by the
  L2, which must therefore take a PUTM even while a probe for that line is
  outstanding and never hold a PUTM behind a request for a busy line.
- The probe pipe takes a lock of its own (rule 12) rather than comparing D1
  and the victim choice against P1.
- A miss held on the writeback buffer waits until the entry is freed and not
  only until its PUTM has been sent. With rule 5 the message model also
  passes with the shorter hold, but the longer one keeps a line in one place,
  so the probe pipe never has to choose between two hits.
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

Prefetch
--------

A prefetch enters the miss pipe in a cycle in which no waiting operation
takes it, and it has no waiter. In M1 it reads the third tag copy after
every other reader and either takes an MSHR at once or is dropped. Its MSHR
sends GETS and keeps the prefetch mark until a load joins it. The pipeline
model settled these rules, which continue the list above.

22. A prefetch in the miss pipe holds off neither LS1 nor D1. Only a waiting
    operation that the miss pipe has taken keeps them from allocating.
    Otherwise a load miss in LS1 in the cycle a prefetch enters M0 replays.
23. The MSHR allocation of a cycle goes to D1, then to an operation in M1,
    then to LS1, and only then to a prefetch. A prefetch that meets an
    allocating LS1 or D1 in M1 is dropped. Otherwise a load miss in LS1 in
    the prefetch's M1 cycle replays.
24. The fill of a prefetch MSHR raises the wake event of its line like every
    other fill. No load waits on an MSHR that still has its mark, but a
    store, AMO or SC that met it waits for the fill (rule 8), and so does a
    load that finds the line in the fill pipeline. Without the wake both
    wait forever.
25. The probe lock also holds off the miss pipe's M1 for its line (rule 12).
    A store that gets a freed MSHR through the miss pipe for a line in S
    would otherwise reserve the way in the cycle in which the probe
    invalidates it. Prefetch traffic exposed this at the model's size, but
    the rule holds for every upgrade through the miss pipe.
26. The credit check of a prefetch counts the credits that allocated and
    unsent requests will take, and the prefetch is dropped unless two REQ
    credits are left after them. Otherwise two prefetches in consecutive
    cycles both see two credits, and the demand miss that follows finds
    none.
27. A prefetch is dropped when its line is in the L1D, an MSHR, the fill
    pipeline or the writeback buffer. A GETS for a line held in E or M makes
    the L2 record the L1D as a sharer while it can still write the line.
28. A prefetch is dropped while an operation waits for an MSHR, so a freed
    MSHR always goes to the waiting operation.

A GRANT with error on a prefetch MSHR installs nothing and frees the
reserved way. When a load joined the MSHR before the last GRANT beat, the
MSHR is an ordinary load miss and its loads take the access fault.
Otherwise the error is reported to no one. A load that joined in the cycle
of the last beat or found the fill in the fill pipeline is woken without a
fault, replays and takes the outcome of its own miss, and a waiting store,
AMO or SC is woken and asks again.

We decided these points:

- A load that finds a prefetch's line in the fill pipeline has not joined,
  and the mark stays. It takes no fault from a GRANT error, and after a
  fill without error its first pass clears the prefetched bit.
- A demand request finds the pipe free when no waiting operation uses the
  miss pipe. Such a request never waits, replays or loses its allocation
  because of a prefetch (rules 22, 23 and 28). A prefetch GETS can still go
  ahead of a later demand GETS on the request channel, which delays it by
  one beat, and the prefetch's MSHR stays busy until its fill, which the
  MSHR reserve bounds.
- A prefetch that loses the third tag copy to the fill, the probe pipe, D1
  or a waiting operation is dropped and not retried.

Error protection
----------------

The error protection of the L1D (architecture, section "Error protection of
the L1D") adds no message, no line state and no credit, so the message model
needs no change. Every way in which the error path moves a line or marks a
beat is one the model already has:

- A line dropped by a clean recovery or by a lost tag leaves as the silent
  clean eviction. The L2's copy of a clean line is current, so the next miss
  is served from it, and the directory is left recording a copy that the L1D
  no longer holds, as after any silent eviction.
- A retired way leaves as an ordinary eviction, with a PUTM through the
  writeback buffer when the line is dirty and silently when it is clean.
  Retirement only takes the way out of victim choice, which the message
  model does not see.
- Poison is a flag on the data beats of PUTM and PROBE_ACK_DATA, and the L2
  returns it as the error flag of a GRANT, which is the GRANT error row of
  the table above. The flag changes the data of a message, never which
  message is sent or the state in which it arrives.

No state therefore meets a message that it did not meet before, and the
directory stays imprecise in the same direction only. What is new is how
the pipelines order the error path against the traffic, which the error
model checks.

The error path is a pipeline question: the maintenance groups run through
the drain pipe under the line lock, the repair shares the tag ports and the
tag-write slot with the fill, and victim choice must skip ways in repair.
The error model (``model/lvl_ecc.m``) settled these rules, which continue
the list above.

29. A drain whose merge read finds an uncorrectable half on a line that is E
    under the lock writes nothing. It queues a recovery, unlocks and starts
    again at D0, so the line is refetched and the store lands in good data.
    Only a line that is M under the lock takes the merged value poisoned,
    because there the half's data is already lost.
30. A recovery acts only when the half it reads in D2 is still
    uncorrectable. A half that now reads clean is left alone, one with a
    single-bit error is scrubbed, and a poisoned half stays poisoned.
    Without this, a whole-half store that lands between the report and the
    recovery is poisoned, and the store is lost.
31. A scrub writes the value it read in D2. The line lock keeps every store
    off the half, so that value is still the last write even when a further
    flip has made the array word uncorrectable after D2, and the write
    restores it.
32. A retirement waits while an MSHR keeps its way reserved. A store to a
    line in S upgrades in the way that holds the line, without victim
    choice, so the rule that victim choice skips a way being retired does
    not cover it. Without the wait the retirement disables the reserved way
    and the GRANT of the upgrade is installed in it.
33. No tag repair is queued for a way that is being retired. With a stuck
    bit in the third copy, a probe that waits on the bad parity queues a
    repair again after every repair write, and the repair reads take the
    third copy's port in the cycles in which the retirement reaches D1, so
    the retirement never runs and the probe never finishes.

We decided these points:

- The maintenance queue keeps no tag. D1 takes the line lock for the tag in
  the third copy, and every decision comes from the state and the half read
  under that lock, so a request that outlives its line acts correctly on the
  line that replaced it or does nothing.
- A drain that makes an E line dirty while another half of it is
  uncorrectable, and not yet read, is accepted. The L2's copy of that half
  becomes stale with the store, and the recovery poisons the half, which
  keeps the error visible.
- The history of four {set, way} pairs is modelled as one bit per way,
  which is exact for a set of two ways.
- A retirement is queued only while no other retirement is in progress,
  as the specification has it (section "Way retirement"). The first model
  queued a second one, and two dirty retirements in a row then met in the
  one writeback entry.
- A dirty retirement holds the writeback entry from D1 to its write stage,
  so a drain's victim eviction cannot take it in between. The RTL evicts a
  retired line through the miss unit's victim path, which waits for a free
  entry, and the hold stands for that wait.

Models
------

``make model`` runs the three models with rumur. Each run is limited to 600 s of
CPU time, which is five minutes on two cores, and the limit counts CPU time
so that a busy machine does not fail a run. A run either must find no error
or, for a variant with one rule switched off, must stop on the named error.
The models keep their rule switches and sizes as constants, and the make
target edits them in a copy.

The message model (``model/lvl_proto.m``) has two lines, one MSHR per line,
one writeback entry, two REQ credits, two probe credits, values 0 to 2 and an
abstract other core that reads and writes through the L2. Every message is
one step, and the core loads, stores and evicts at any time. It checks that a
valid L1D copy holds the last value in the global order and that every read
by the other core returns it, that a line in E or M is recorded by the L2 as
owned by the L1D, that a line in the writeback buffer is in no other L1D
structure, that every MSHR, probe, writeback entry and busy L2 line can still
finish from every state, that no state is stuck, and that no message arrives
that its state does not expect. Cover points confirm that the races of rules
1, 2, 4 and 5, a PUTM meeting a probe at the L2, a probe to S taking dirty
data, and an error GRANT dropping an S copy are reached.

The pipeline model (``model/lvl_pipe.m``) is cycle by cycle. One load pipe
(LS0 to LS3), the drain and atomic pipe (D0, D1, D2, D3, write), the miss
pipe (M0, M1), the probe pipe (P0, P1), the fill pipeline, the writeback
buffer and the request channel each compute their next state from the
current one, with the MSHR file, locks, reservations and line states as
tables. Each thread has one operation at a time (load, LR, store, AMO or SC).
In each cycle either the core issues one operation or the L2 takes one action
(serve a request, send a GRANT beat or PUT_ACK, or let the other core read or
write). It has one set, and it checks the message model's properties and
these:

- a load returns the last write in the global order,
- an executed load that no snoop event has hit still finds its line and its
  value in the L1D,
- a store, AMO or SC writes only a line held unique, no way is written twice
  in a cycle, and an AMO is atomic,
- an SC succeeds only if no other agent wrote the line since its LR,
- every wait on a line has a fill, MSHR or writeback entry in flight to wake
  it,
- a probe waits at most four cycles on a lock,
- a waiting writer sees at most two load grants before it gets an MSHR,
- every operation, probe and writeback can always still complete.

With the prefetch source on, a prefetch of any line can be offered to the
miss pipe in a cycle instead of a core operation, and the L2 can fail the
GRANT of a GETS. The model then also checks that a prefetch never makes a
load in LS1 replay, never keeps D1 from allocating, never takes the MSHR
that a waiting operation is given, and never holds, with other prefetches
and PUTMs, every REQ credit while a demand request waits for one. Cover
points confirm that a load joins a prefetch, that a store waits on one,
that a probe meets a prefetch MSHR before and after a load joins it, that a
probe meets a prefetched line, and that a GRANT error meets a prefetch with
no waiter and a joined load.

The error model (``model/lvl_ecc.m``) is cycle by cycle like the pipeline
model, over one set. It has the three tag copies of every way, each a tag
bit and its parity bit (two lines, so a flipped tag names the other line),
the SECDED state of every half (clean, single-bit, uncorrectable, poisoned,
poisoned with one more flip) with its value, the drain pipe (D1, D2, D3 and
the write stage) with its line locks, the two-entry maintenance queue and
its groups (scrub, recovery, retirement), the two-entry repair queue with
its read of all three copies and its write in a free tag-write slot, the
history and disable bits, victim choice, the fill's tag write, the
writeback buffer, probes from another core, and one load that reads a load
tag copy and a half. Drains of up to two threads are the only source of
misses (GETM). Faults are inputs of the cycle: a transient flip of a tag or
parity bit in one copy, a transient flip of a data bit, and a stuck bit of
either kind that flips again after every write of its word. Each kind has
its own budget, and a word takes at most one transient tag flip and a half
at most two data flips, which is the coverage of parity and SECDED. A ghost
keeps the last write of every half and whether it has been lost. The model
checks:

- no store is lost: the copy that stands for each half (the dirty way, the
  writeback buffer, a PUTM in flight or the L2) holds its last write, unless
  the half was lost to a fault and every such copy is marked,
- poison is never dropped, and a half is lost only by a fault on its only
  good copy (a store merged into poison, or a recovery that poisons good
  data, is an error),
- a clean copy holds the last write, no line is held in two ways, a unique
  line is owned at the L2, and a retired way holds nothing,
- no writeback leaves with an address other than its line's, no load or
  drain hits another line, and a repair writes only the right tag,
- a repair drops a dirty line only when no copy and not the majority has
  good parity (and that is the fatal error),
- every probe, drain, load and writeback can still complete, with a stuck
  bit present, or the set has reached the fatal error.

The whole error model does not finish within the CPU limit (4.8 million
states without a verdict at 400 s), so make model runs five cuts of it, one
for each group of properties, and the counterexamples of rules 29, 30 and
32 with the other rules in place. Every cut has one storing thread with one
MSHR, because the load stands for the second thread of the EC-2 case. The
64-cycle aging of a maintenance group is scaled to one cycle and the fill
guard to one cycle, which keeps both orders of a maintenance group and a
drain, and of a fill and the next victim choice, reachable. Lines and ways
are not symmetric in the model (a tag flip turns one line into the other,
and victim choice takes the lowest free way), so no symmetry reduction is
used.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - faults and inputs
     - properties it decides
     - what the cut gives up
   * - ecc_store
     - one way, one half a line
     - two data flips, stores, loads of one copy, probes
     - no store lost (EC-2), poison never dropped, clean copy current,
       progress
     - victim choice between ways, and a store that turns a line dirty
       over its other, unread half
   * - ecc_store_halves
     - one way, two halves
     - two data flips, stores, loads of one copy
     - the same, with the other half
     - probes
   * - ecc_tag
     - two ways, one half
     - two tag or parity flips, stores, loads of both copies
     - line held once, writeback address, repair tag and sources (EC-1,
       EC-5), retirement of a dirty line, progress
     - data faults and probes (ecc_stuck_tag has probes that meet bad
       parity)
   * - ecc_stuck_tag
     - two ways, one half
     - one stuck tag or parity bit in any copy, stores, probes
     - every probe, drain, miss and writeback finishes with a stuck bit
       (EC-4), retirement and its limit
     - transient faults, and loads, whose replay on bad parity in their
       own copy is in ecc_tag
   * - ecc_stuck_data
     - two ways, one half
     - one stuck data bit and one data flip, stores, probes
     - EC-4 for a stuck double fault met by a drain merge, retirement
       after a clean recovery
     - tag faults, the second half, and loads, so a recovery is started
       only by a partial store's merge read

A run that the CPU limit stops fails make model. No run stands for the
whole model, so an error that needs data and tag faults together, or a
probe, two halves and two data flips together, is not covered.

Liveness is checked in rumur's sense, which is that completion stays
reachable from every state. That does not prove that it happens under every
schedule, so the fairness rule and the wake rules are checked as safety
properties.

The runs, their sizes and their figures are listed in the verification note
(section Protocol models).

What the models leave out
-------------------------

- Uncached reads and writes, whose addresses never hold cached lines.
- The message model has no pipelines, locks or timing, and treats a GRANT
  and a PUTM as single messages.
- The pipeline model has one load pipe and no banks, so a load may read a
  line in the cycle a drain writes it, and the write stage never waits. The
  four-cycle bound on a probe's wait for a lock therefore leaves out the
  write stage's wait for its banks, which the drain priority rule of the
  architecture bounds.
- The pipeline model's lock lasts four cycles for drains and AMOs alike. The
  AMO lock of the RTL lasts eight, which changes the bound but no rule.
- The pipeline model has no store queue (a load never forwards, and a
  thread's own drain never meets its own load), no coalescing, no
  read-modify-write merge, no GRANT error on a GETM, and only one of the
  core and the L2 acting in a cycle. Its LS0 picker always serves the lowest
  thread first, which is allowed only because liveness is checked as
  reachability.
- Each pipeline configuration is a cut of the full model, because the whole
  model at two lines and two threads did not finish in five minutes. Only
  pipe_wide has two ways, and it has no probes. The LR/SC, two-way and
  fairness configurations use a single data value, so they check protocol
  state and ordering but no data. The fairness configuration has no probes.
- The prefetch source offers any line in any cycle, which covers whatever
  training, the request queues and the arbiter produce. PF_CTRL writes,
  MMIO regions and the cancel, and the counters are not modelled.
- The MSHR reserve is 0. The one writeback entry stands for the two that a
  prefetch must leave free, so a prefetch is dropped while the entry is
  busy. The rule on victims with an LR reservation is left out, because no
  prefetch configuration has LR. A dirty victim drops the prefetch, but no
  switch removes that rule, because it protects throughput only.
- Of the prefetch configurations, pipe_pf has stores and probes but one data
  value, pipe_pf_load has probes and data but one thread, and pipe_pf_wide
  has two ways but no probes. Rule 26 can only be broken with three ways,
  where pipe_pf_credit_unsent stops on it, and the same size with the rule
  in place did not finish in five minutes. The runs with rule 26 in place
  therefore have at most two ways, where it is not exercised.

- The error model has one set, two lines, at most two ways and two halves a
  line. The limit of seven retired ways of eight is scaled to one of two, so
  the second retirement in the set is the fatal one, and in the one-way cuts
  the first is.
- The error model has no load queue, no load misses, no MSHR waits or miss
  pipe (each thread has an MSHR, and a drain whose set has no victim starts
  again at D0), no LR, SC or AMO, one probe at a time handled in one stage,
  and one request credit. Loads do not wait for a repair of their set and
  replay at once. RAS_STATUS, the counters, RAS_CTRL and RAS_INJECT are not
  modelled, and a fatal error stops the model.

Counterexamples and their tests
-------------------------------

Each counterexample below was found by the named run with one rule switched
off. The directed test named for it must pass with the rule in place. Lines A
and B map to the same set, and "fill the set" means loading other lines of
that set first so that the named line is the PLRU victim.

``lvl_dir_miss_on_writeback`` (rule 9, runs proto_miss_on_writeback and pipe_miss_on_writeback)
  Thread 0 stores 1 to A, so A is M while the L2 holds 0. Thread 1 stores to
  B after filling the set, so A is evicted into the writeback buffer and GETM
  B goes first on the request channel. Thread 0 then loads A. The test checks
  that no GETS A is sent before PUT_ACK A and that the load returns 1. Without
  rule 9, GETS A passes PUTM A, the L2 serves 0, and the PUTM then arrives
  from an L1D that no longer owns A.

``lvl_dir_probe_passes_putm`` (rule 5, run proto_probe_passes_putm)
  A is M with value 1. A is evicted and both PUTM beats are sent. The L2
  model holds the PUTM, probes A to S and delays PUT_ACK. The test checks
  that the PROBE_ACK comes only after PUT_ACK and that the other core reads
  1. Without rule 5 the PROBE_ACK arrives first and the L2 serves 0.

``lvl_dir_probe_passes_grant`` (rule 6, run proto_probe_passes_grant)
  Thread 1 stores to A, which is not held, so GETM A is sent. The L2 model
  sends both GRANT beats and probes A to I in the first cycle after it takes
  GRANT_ACK. The test checks that GRANT_ACK comes no earlier than the cycle
  after the fill's tag write, that the probe is answered from the installed
  line, and that neither the store nor the other core's write is lost. An L2
  that probes before GRANT_ACK makes the probe meet the line before it is
  installed.

``lvl_dir_getm_without_data`` (L2 rule, run proto_getm_without_data)
  A is loaded in S, then dropped silently by filling the set. A store to A
  sends GETM A while the L2 still records the L1D as sharer. The test checks
  that the GRANT carries data and that the store lands in it. It also checks
  the L2 model, which must never answer GETM without data.

``lvl_dir_putm_behind_busy_line`` (L2 rule, run proto_putm_behind_busy_line)
  A is S and B is M. Thread 1 stores to A, so GETM A is sent. B is evicted
  and its PUTM follows GETM A. Before serving GETM A, the L2 model probes B
  to I and then A to I. The probe of B waits for PUT_ACK B (rule 5). The test
  checks that the L2 model serves PUTM B while GETM A waits and that both
  probes complete. A strictly in-order L2 hangs here.

``lvl_dir_fill_in_cam`` (rule 9, run pipe_fill_not_in_cam)
  Thread 0's load misses on A, and A comes in S. Thread 1's store to A
  reaches D1 in the cycle after the last GRANT beat (one test each for the
  three cycles until the tag write is readable, and the same for a load of A
  in LS1). The test checks that no request for A is sent before the fill's
  tag write and that A is in one way. Without the fill pipeline in the
  compare, D1 allocates a second MSHR for A while the fill is in flight.

``lvl_dir_probe_frees_writeback`` (rule 10, run pipe_probe_frees_writeback)
  Thread 1 stores to A, so A is M. Thread 1's store to B evicts A into the
  writeback buffer, and GETM B holds the REQ credit so PUTM A has not
  started. Thread 0 loads A and waits on the writeback entry. The other core
  reads A, and the probe takes the entry's data. The test checks that the
  load is woken, misses and returns the value written by thread 1.

``lvl_dir_probe_lock`` (rule 12, run pipe_probe_unlocked)
  Thread 1's store makes A M. The other core reads A, and the probe's P1
  falls in the cycle thread 0's load miss on B is in LS1 with A as its only
  victim. The test checks that B does not take A's way until the probe is
  done, that the other core reads the stored value and that A is not also
  sent as a PUTM. Without the probe lock the probe and the victim choice
  write A's way in the same cycle.

``lvl_dir_lock_same_cycle`` (rule 13, run pipe_lock_next_cycle)
  As in ``lvl_dir_probe_lock``, but the probe enters P0 in the cycle thread
  0's load miss on B is in LS1 and picks A. The test checks the same
  outcome. If the lock counted only from the next cycle, A would move to the
  writeback buffer, the probe would find neither copy and answer PROBE_ACK,
  and the other core would read the stale L2 copy. A second test does the
  same with thread 1's drain of A reaching D1 in that cycle.

``lvl_dir_snoop_in_pipe`` (rule 14, run pipe_snoop_misses_pipe)
  Thread 1's store to A drains. Thread 0 loads A so that the load reads its
  bank in LS2 in the cycle thread 1's write stage writes A, while an older
  load of thread 0 misses. The test checks that the younger load is replayed
  or squashed and returns the new value. Without the compare of LS1 to LS3,
  the load keeps the old value after the older load performs.

``lvl_dir_wake_same_cycle`` (rule 15, run pipe_wait_misses_wake)
  A is in the writeback buffer with its PUTM sent. Thread 1's store to A
  reaches D1 in the cycle PUT_ACK A arrives. The test checks that the store
  completes within a bounded time.

``lvl_dir_fill_guard`` (rule 16, run pipe_fill_evicted_at_once)
  Every way of a set but one is locked or reserved. Thread 0's load of A and
  thread 1's store to B map to that set and miss in turn. The test checks
  that both complete and that no way is chosen as a victim in the four
  cycles after its fill.

``lvl_dir_evict_clears_reservation`` (rule 17, run pipe_eviction_keeps_reservation)
  Thread 0 runs LR A, and A is S. Thread 1's store to B evicts A. The other
  core writes A, and its probe finds nothing. The test checks that thread
  0's SC A fails.

``lvl_dir_writer_gets_mshr`` (rule 19, run pipe_loads_first)
  A build with four MSHRs. Three threads keep issuing loads that miss, so
  every MSHR is busy and loads wait for one. Thread 3's committed store needs
  GETM and waits for an MSHR. The test checks that its GETM is sent after at
  most two further load misses get an MSHR.

``lvl_dir_pf_demand_first`` (rules 22 and 23, runs pipe_pf_entry_holds_miss and pipe_pf_takes_allocation)
  Thread 0 has next-line prefetch on, and its load miss on X sends a
  prefetch of X + 64. Thread 1's load miss on Y is placed so that its LS1
  falls from six cycles before to six after the prefetch's turn in the miss
  pipe. The test checks that Y's GETS leaves as early as with the
  prefetcher off, except for cycles in which the request channel carries
  another beat. In the first draft of the model a prefetch entering M0, and
  in the second a prefetch allocating in M1, made the load in LS1 replay.

``lvl_dir_pf_fill_wakes`` (rule 24, run pipe_pf_fill_wakes_nothing)
  The L2 model holds the prefetch of P. Thread 1's load of P reaches LS1 one
  to three cycles after the last GRANT beat, or thread 1's store to P
  commits while the GETS is outstanding. The test checks that the load
  completes without a second GETS and that the store sends GETM after the
  fill's tag write and becomes visible. With a prefetch fill that wakes
  nothing, the model's load waited on the fill forever.

``lvl_dir_pf_miss_pipe_lock`` (rule 25, run pipe_miss_pipe_probe_unlocked)
  A build with four MSHRs. A is S, thread 1's held misses fill every MSHR,
  and thread 0's store to A waits for one. One held miss is released, and
  another core writes A so that the probe arrives one to nine cycles after
  the freed MSHR's GRANT. The test checks that a load of A after the probe
  returns the other core's value, that GETM A is sent once, and that A ends
  with both writes. In the model the probe's invalidation and the miss
  pipe's upgrade wrote A's way in one cycle.

``lvl_dir_pf_credits`` (rule 26, run pipe_pf_credit_unsent)
  A build with three REQ credits, which the L2 model keeps back during a
  round. Both threads train a stride prefetcher, one cycle apart, so that
  their prefetches reach the miss pipe in consecutive cycles. With three
  credits both prefetches must be sent. With one credit taken by a demand
  miss at most one may be sent, and a later demand miss must still find a
  credit.

``dir_ecc_drain_merge`` (rule 29, run ecc_drain_merges_poison)
  Thread 0's byte store to A misses, and GETM A brings A in E. The testbench
  flips two bits of the half that the store merges into before the drain's
  D2. The test checks that nothing is written into the half, that a
  recovery drops A silently, that a second GETM A is sent, and that a load
  of A then returns the store's byte and the L2's other bytes with no access
  fault. In the first draft the drain wrote the merged value poisoned into
  the E line, and the store was lost although the L2 held the half.

Store before recovery (rule 30, run ecc_recovery_by_state)
  Thread 0's word store to half 1 of A misses, and A comes in E. The
  testbench flips two bits of half 1, and a load of half 1 queues its
  recovery and waits. The drain then writes the whole half, so A is M and
  the half clean, before the recovery reaches D1 (one test each for the
  recovery one to four cycles behind the write stage). The test checks that
  the recovery writes nothing, that no poison is reported, and that the
  load and a PUTM of A carry the stored word. In the first draft the
  recovery poisoned the half because A was M. The row is
  ``dir_ecc_store_first``. Its store lands somewhere between the load's
  report and the recovery, because the ports do not show the recovery's
  stage, and three of its eight rounds reach the case.

Scrub then flip (rule 31)
  A is M with a single-bit error in half 1, and a load queues its scrub.
  The testbench flips a second bit of half 1 in the cycle after the scrub's
  D2. The test checks that the scrub writes the corrected value, that no
  uncorrectable error or poison is reported, and that the next load
  returns the value with no error. No switch turns this rule off. The row
  is ``dir_ecc_scrub_flip``, which times the second flip from the scrub's
  write measured on a first clean round.

Retirement of a reserved way (rule 32, run ecc_retire_reserved_way)
  Thread 0 loads A so that A is S in way 1, and two tag flips in way 1
  (one per repair) make the second repair queue its retirement. Thread 1's
  store to A reaches D1 while the retirement waits in the maintenance
  queue, so GETM A is sent with way 1 reserved. The test checks that way 1
  is retired only after the GRANT of A is installed, that A then leaves by
  PUTM with the store's data, and that the next miss of the set never
  takes way 1. The row is ``dir_ecc_reserved_way``.

Probe behind a stuck tag bit (rule 33, run ecc_stuck_tag of the first draft)
  A is M in a way whose third-copy tag has a stuck bit, so every repair
  write leaves bad parity. Another core reads A while thread 0's store to A
  waits in D1. The test checks that the way is retired after its second
  repair, that A leaves by PUTM, that the probe and the store finish, and
  that the store lands afterwards through a new GETM of A, because a drain
  lookup does not act on a set with bad parity and only a disabled way is
  no longer checked. The row is ``dir_ecc_stuck_probe``.

Two more runs switch a drop rule off, pipe_pf_on_present_line (rule 27) and
pipe_pf_takes_waiting_mshr (rule 28). The specification had both drops from
the start, so no draft of the model broke them.

These prefetch races need a directed test too, although no rule was switched
off for them:

- ``lvl_dir_pf_joined_probe``: the L2 model holds a prefetch of P, which it
  records as shared, and another core writes P before or after a load of P
  joins the prefetch. The probe is answered without data, the GRANT brings
  the new value to the load, and a probe after the GRANT invalidates P.
- ``lvl_dir_pf_grant_error``: the GRANT of a prefetch fails. With no load
  joined, no fault and no store error is reported and the next load of P
  sends GETS. With a joined load, that load takes the access fault at its
  address.

These races need a directed test too, although no rule was switched off for
them:

- ``lvl_dir_probe_meets_gets``: a probe to I for A while GETS A is
  outstanding (rule 1).
- ``lvl_dir_probe_meets_getm``: a probe to I for A while A is S and GETM A is
  outstanding. A load of A before the probe returns the old value and is
  squashed by the snoop event if an older load of its thread is pending. The
  GRANT brings the other core's value (rule 2).
- ``lvl_dir_probe_unsent_putm``: the L2 model returns no REQ credit, so PUTM A
  waits, and a probe for A gets PROBE_ACK_DATA with the dirty value. No PUTM
  A is ever sent (rule 4).
- ``lvl_dir_probe_on_lock``: a probe for A arrives while an AMO holds A
  locked. The PROBE_ACK_DATA carries the AMO's result and comes at most four
  cycles after the probe would otherwise have been taken.
- ``lvl_dir_evict_executed_load``: an eviction of a line that executed loads
  have read raises a snoop event for them (rule 14).
