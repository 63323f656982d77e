Architecture
============

Laval-LSU is the load-store unit and L1 data cache of one SMT core with up to
four hardware threads. It executes loads out of order on two load pipes,
keeps stores in a store queue split by thread until they commit and drain,
and keeps a 32 KiB write-back L1D coherent with a private L2. Every thread
sees total store order. What the ports show is specified in the interface
specification; this note describes how the block produces it.

The block runs on one 400 MHz clock with one synchronous reset. Shared
constants live in ``lvl_defs.vh``.

Units
-----

================================ ====================================== ===============================================
unit                             modules                                job
================================ ====================================== ===============================================
allocation and partition control lvl_alloc, lvl_share_ctrl              LQ free list, per-thread caps and guarantees, SQ split, interval controller
address generation, pipes        lvl_ld_pipe (x2), lvl_ld_pipe_access,  AGU, stage registers, resource replay, misaligned pairs
                                 lvl_ld_pipe_ls3, lvl_st_pipe,
                                 lvl_misalign
bank scheduling                  lvl_bank_arb                           bank-half schedule two cycles ahead
DTLB                             lvl_dtlb, lvl_dtlb_match, lvl_dtlb_mq  48-entry CAM, payload macros, three lookup ports, miss queue, walker port
load queue                       lvl_lq, lvl_lq_entry, lvl_lq_age,      entries, age matrix, replay picker, ordering checks, squash requests
                                 lvl_lq_pick, lvl_lq_requests
store queue                      lvl_sq                                 partitions, forwarding CAM, commit, drain with coalescing, line locks
dependence predictor             lvl_mdp                                store sets tagged by thread, last-fetched-store table
L1D                              lvl_dcache, lvl_secded                 tag copies, data banks, line state, PLRU, data code and tag parity
miss handling                    lvl_miss                               MSHRs, fill pipeline, writeback buffer, probes, L2 channels
atomics and ordering             lvl_amo                                reservations, AMO ALU, MMIO loads, started handshake
prefetcher                       lvl_pf, lvl_pf_queue                   stride table, stride and next-line targets, request queues, arbiter
core interface                   lvl_core_if                            dispatch, issue ready, result ports, squash, commit, flush
error handling                   lvl_ras                                maintenance and repair queues, error history, way retirement, error events
registers                        lvl_csr                                control and status registers
================================ ====================================== ===============================================

Every array sits behind a ``lvl_ram_*`` wrapper. An array of more than 4,096
bits maps to ASAP7 fakeram macros and a smaller one to flops, unless the
wrapper is told to use a macro, as the DTLB payload does. The macros have
one port and no write mask, and the organization below never needs a masked
write.

L1D organization
----------------

The L1D has 64 sets of 8 ways with 64-byte lines. Set index bits [11:6] lie
inside the page offset, so the cache is indexed with the virtual address and
tagged with the 44-bit physical tag.

The data array is eight banks selected by address bits [5:3]. A bank holds
512 words of 64 bits, addressed by {way, set}, so a load reads only its hit
way. Each bank is two 32-bit halves, each built from two 256 x 32 macros, so an
aligned 4-byte or 8-byte write needs no read. Only a write that covers part of
a 32-bit half is a read-modify-write in the drain.

The tag array is three copies. Load pipe 0 and load pipe 1 each own one, and
the third serves the drain, probe and miss pipes. Each copy is built from one
64 x 44 array per way, so a fill writes the tag of its way in all three copies
in one cycle without reading the set first. Loads keep reading the other
ways in that cycle. A load of another set cannot see the written way's tag,
so the L1D also keeps a 4-bit hash of every tag in flops. Such a load
replays only when it finds its line in no other way while the written way is
valid and its hash matches, and it never takes that way as its victim.
The hash and the state of that way are read with the load's set in the
write cycle and registered, because a decode of the LS1 set register on this
path missed the clock.
Without this, the tag writes of 0.35 fills per cycle closed both load pipes
in a third of all cycles, and dir_dr10 of make test measured 0.31 fills per
cycle with hits mixed in.
Line state (MESI), PLRU bits, tag hashes, fill reservations and locks are flops.
The state and PLRU bits have three read ports, one for each load pipe and
one for the third copy. Each port registers the word of the set that it will
read in the next cycle, and the state writes and PLRU touches of that cycle
are registered beside it. In the read cycle these writes are applied to the
word in the order of the update, so the port returns what a read of the
updated flops would return. The state that goes with a tag read thus leaves
from flops through a short override rather than from a 64-set decode of the
set register.

Each line also has a prefetched bit in flops beside its state. The install of
a prefetch sets it, and every write of state I (victim, probe or fill) clears
it. A load hit is registered and clears the bit of its way a cycle later, so
the bit array puts no load on the tag compare. Only a load that reads the bit
still set counts as useful, which is why two loads of one line count once.

We chose per-way tag arrays because a whole-set tag word forced the fill to
read the third copy before writing it. With the victim read of the miss pipe,
that was three accesses per fill on a one-port array, which capped fills at
one in three cycles, below the fill target.

Bank use is scheduled two cycles ahead. A requester asks in cycle R for the
access clocked at the end of cycle R+1, and reads its data in R+2. A load asks
in LS0. Fill writes are registered twice before they write, so they are known
in time. The priority is fill write, probe and victim reads, a drain that has
waited 16 cycles or whose thread's partition is full, loads (pipe 0 first),
then other drain reads and writes. Pipe 1 shares a bank with pipe 0 only when
both read the same word of the same set and way. A load that loses only its
bank still looks up its tags, so a miss is requested on that pass and only a
hit replays.

The drain gives each bank its own {way, set}, so stores of different lines
can be written in one cycle when they fall in different banks. A store
prefetch looks up its line in the third tag copy before it takes an MSHR and
is dropped when the line is already held E or M. That lookup yields the tag
port to the drain.

Load pipe
---------

===== ====== =====================================================================
stage cycle  work
===== ====== =====================================================================
LS0   t      64-bit AGU; DTLB sum-addressed match of base and offset, encoded to an entry number that addresses the payload macro; SQ CAM on VA[11:3] and byte mask; misalignment and bank check; tag copy read with VA[11:6]
LS1   t+1    DTLB payload read, page merge and permission check; tag compare, state, hit way; data bank addressed with {way, set}; line CAM against MSHRs, fill pipeline and writeback buffer; PA written to the LQ entry
LS2   t+2    data bank read; SQ upper-PA compare of the LS0 candidates and youngest-older select; predictor wait check; miss status; speculative wakeup
LS3   t+3    forwarding flags and data, merge, align, sign-extend, hit or replay decision, LQ status update
out   t+4    result registered on the load result port
===== ====== =====================================================================

The core issues from its own flops, so LS0 works on the port signals
directly, and a dependent micro-op can issue at t+4. A load that does not
return data at t+4 stays in the LQ with a wait reason and re-enters a pipe
from the replay picker when its wait ends. Replays have priority over new
issues, and the picker decides one cycle ahead so that the core's ready is a
flop.

Every event that the LQ compares with its entries (a store-address check, a
snoop event, a wake event) is also compared with the loads in LS1 to LS3. A
store-address or snoop match replays such a load, and a wake event that
matches the wait it is about to record makes it record no wait. The SQ CAM
also sees the store address written in SA2 in the same cycle, so a load in
LS0 beside that store is not missed either.

An access that crosses an 8-byte boundary has two parts. The first pass
detects this and returns the load to the LQ. The picker then issues it as a
pair on both pipes in one cycle, each pipe handling one part with its own TLB
lookup, and LS3 of pipe 0 merges the parts. If either part misses or replays,
the pair replays, so no part is performed alone. Both parts' word addresses
and masks are kept in the LQ entry and compared in every check.

Each pipe also trains the prefetcher. A load carries its PC hash and its
trained bit from the LQ read of a core issue or from the replay record, and
the DTLB gives the page size of each translation beside the PA. LS3 decides
from the outcome of the pass whether it trains, sets the trained bit with the
LQ status update, and registers the training record, so the record leaves
from flops. In LS0 the core issue valid, not the replay valid, selects these
fields, because the replay valid already drives the worst path of the design
into the LS1 address. For a pair, pipe 0 gives the record with part 0's
address and page, and its new-MSHR flag is that of part 0.

DTLB
----

The DTLB holds 48 translations in one pool shared by all threads. The match
fields of an entry are flops, because every lookup compares them with every
entry. What a hit needs once its entry is known is the payload, and it is
held in 1R1W register-file macros (``fakeregfile_64x64``) through the
``lvl_ram_2p`` wrapper. Each of the three lookup ports (load pipe 0, load
pipe 1 and the store-address pipe) reads its own copy, and a fill writes the
same row of all three copies in one cycle. Rows 48 to 63 are never used.

============== ======= ======= ============================================
field          bits    held in use
============== ======= ======= ============================================
valid          1       flops   cleared by reset, SFENCE.VMA and overlap
thread         TID_W   flops   match, fence and overlap
ASID           16      flops   match against the thread's current ASID
global         1       flops   matches every ASID of the thread
VPN            36      flops   sum-addressed match, VA[47:12]
page size      2       both    match mask in flops, page merge in payload
PPN            44      payload leaf PPN
permissions    7       payload {D, A, G, U, X, W, R}
page fault     1       payload walk returned a page fault
access fault   1       payload walk returned an access fault
============== ======= ======= ============================================

A lookup works like this:

- In LS0 the port compares base plus offset with every entry's VPN under its
  page size, and with its valid bit, thread and ASID. An entry's ASID check
  uses the current ASID of the entry's own thread, so it is ready before the
  lookup's thread ID arrives.
- The 48-bit match is encoded into a 6-bit entry number at the end of LS0.
  It addresses the port's macro copy, and the hit bit is registered beside
  it. The lookup's thread ID comes late from the LQ read, so the match of
  each thread is encoded on its own and the ID selects one of the results.
  A port reads its copy on every lookup, so the read enable waits for no
  match.
- In LS1 the payload arrives about 0.22 ns after the clock. The VA is merged
  into the PPN by the page size, the permissions are checked, and the PA goes
  on to the L1D tag compare as before.

LS1 uses the payload only when the registered hit bit is set and zeroes it
otherwise, so a row that was read without a match, or that was never written
after reset, never reaches an output.

A walker response fills one entry at the end of its cycle. The victim is the
lowest invalid entry, else a round-robin pointer. The walk's fault or
access error fills a non-global 4 KiB entry that carries the fault, so the
page reports its fault without a new walk until an SFENCE.VMA of its thread
removes it or it is replaced.

At most one entry
~~~~~~~~~~~~~~~~~

An encoded match is only correct when at most one entry matches any lookup.
Two entries of one thread can cover the same address when a superpage is
filled over a cached 4 KiB page of its range, or the reverse, after the page
tables changed without an SFENCE.VMA. A fill therefore invalidates, in the
same cycle, every valid entry of the fill's thread whose range overlaps the
new page and whose ASID equals the fill's, or where either entry is global.
Two ranges overlap when their VPNs agree on every bit above the larger of
the two page sizes. Entries of other ASIDs can stay, because the ASID check
lets only one ASID of a thread match at a time. The DTLB checker asserts that
no lookup matches two entries.

Races
~~~~~

- A fill and a lookup in LS0 in the same cycle. The lookup is also compared
  with the new tag. If it hits the new entry, it takes the fill payload from
  a register in LS1, because the macro row is written on the edge that reads
  it and what an SRAM returns then is undefined. Any other entry that it
  matches overlaps the new page and is invalidated by the fill. If it hits
  only the old content of the victim row, its registered hit is turned off
  and the access misses. The walker response arrives late in the cycle, so
  neither case reaches the encoder and the macro address. An entry that the
  fill invalidates but that does not cover the new page can still serve the
  lookup in that cycle, because its row is not written.
- A fill while a lookup is in LS1. The lookup's read was taken on the edge
  before, so the write does not disturb it.
- SFENCE.VMA. It removes the matching entries at the end of its cycle: those
  of its thread, of its ASID unless rs2 is x0 (global entries only with
  rs2 = x0), of its page unless rs1 is x0, and every fault entry of the
  thread. A lookup in LS0 in that cycle that hits such an entry misses.
  The fence also cancels every walk of its thread in flight, a response in
  the fence cycle included, so no translation read before the fence is
  filled after it. The response of a cancelled walk still frees its ID and
  wakes its loads, which then miss again.
- Two misses to one page while its walk is in flight merge in the miss
  queue, so one page is filled once.
- Entries of other threads take part in no match, fence or overlap check of
  a thread, even when the ASIDs are equal.

The model of ``fakeregfile_64x64`` returns X for a read of the row that is
written on the same edge, so a design that used that read fails in a
four-state run.

Store pipe and drain
--------------------

The store-address pipe runs SA0 (AGU), SA1 (DTLB) and SA2, which writes the PA
and byte mask into the SQ, sends the store-address check, wakes loads waiting
on this store's address, and sends an ownership prefetch to miss handling. A
store whose translation misses waits in a four-entry retry buffer of the
pipe. A misaligned store takes two passes. The store-data port writes the SQ
entry in one cycle and wakes the loads waiting for that data.

After commit each thread drains in program order from the head of its
partition, one thread per cycle, round robin. The drain coalesces the head
store with the following committed stores of the thread to the same line.
D0 picks and merges, D1 looks up the third tag copy, D2 checks the hit and
asks for the halves that need a merge, D3 reads them and merges, and the write
stage writes the group's stores in program order, up to two banks a cycle,
whenever the banks are granted.
Several groups are in flight, and visibility keeps program order per thread.
A line that is not held E or M makes the drain ask for ownership, and the
thread restarts at D0 once the fill arrives.

From D1 until the group's last write the line is locked. The lock holds off
probes, other drains of the line by any thread, AMOs and SCs to the line, and
victim selection. A younger store group of the same thread may still take the
line when it reads no half that an older group writes, because its writes
follow in program order.

Load queue
----------

The LQ is one pool of LQ_ENTRIES entries shared by all threads and ordered by
an age matrix. An entry holds its thread, ROB ID, SQ tail position, VA, both
parts' PA words and masks once executed, its forwarding sources, its wait
reason and the PC hash for the predictor.

=================== ================================= ====================================
wait reason         ID                                ends with
=================== ================================= ====================================
TLB                 walk ID                           walker response for that walk
TLB_ANY             none                              any walker response
MISS                MSHR ID and part                  fill of that MSHR
MSHR_FULL           part                              the miss pipe hands it an MSHR
ST_DATA             SQ position                       store-data write of that store
ST_DRAIN            SQ position                       the thread's SQ head passes it
ST_ADDR             SQ position                       store-address execution of that store
TURN                none                              the non-speculative turn
WB                  writeback entry                   PutAck of that entry
PAIR                none                              issued at once as a pair
MAINT               none                              the end of any maintenance group
REPAIR              none                              the end of any tag repair
=================== ================================= ====================================

A miss wait names the part whose miss it waits for, in the bit above the
MSHR ID. A fill event with error sets the entry's failed-fill flag of that
part, and in a paired replay each pipe takes the flag of its own part, so the
access fault carries the VA of the part that failed.

Each entry matches the wake events against its stored wait and, apart,
against the wait that each pipe is writing in the cycle. The pipes' hits on
the entry pick among the three results last, because a pipe's wait arrives
late in the cycle. A wait being written ends at once on a matching event of
its own cycle, so that event is not lost. An MSHR_FULL wait being written
also ends on any MSHR free event of its cycle, while a stored one ends only
with its grant.

A pair records one wait, so the miss of its other part is kept in the entry
as a watch. The watch comes with the LS3 status update of pipe 0:

=================== =======================================================================
signal              meaning
=================== =======================================================================
m_lqu_watch_valid   pipe 0 merged a pair and either part ended its pass waiting for a miss
m_lqu_watch_id      MSHR ID and part, encoded like a miss wait ID
=================== =======================================================================

The watch names part 1's miss when part 1 missed and part 0's otherwise. It
is formed beside the outcome chain rather than from it, to keep it off the
status path, and a watch that repeats the recorded wait does no harm. Pipe 1
never decides a pair and drives no watch. Its watch outputs are tied to zero,
and the load queue takes the watch of pipe 0 only.

Each entry keeps one watch per part, because a later pass can name part 0
while part 1's MSHR is still pending. A fill event of the watched MSHR ends
the watch, and an error on that event sets the failed-fill flag of its part.
The replay that follows the recorded wait then faults through the paired
replay. When both flags are set, part 0 faults first, so the fault carries
the lower address. The watches are cleared at allocation and at free, and a
later update that carries a watch replaces the one of the same part. A
watch being written is compared with the fill events of its own cycle, like
a wait being recorded, and the stored one is still compared in the cycle
that replaces it.

A watch cannot outlive its MSHR, because every MSHR ends with a fill event.
A clean GRANT frees the MSHR with its event, and a failed one keeps it until
the error event is out. An MSHR that the miss pipe resolves queues its event,
and no MSHR is reused while its event waits.

The store-address check finds younger executed loads of the same thread that
overlap the store and took their data from the cache or from an older store.
The oldest is squashed and the predictor is trained. The snoop check compares
probes, evictions and other threads' L1D writes with every executed entry.
A matching entry that has returned data is squashed if its thread has an
older load that has not performed. One that has not returned data simply
re-executes.

Each thread has one squash request, held until the core's flush. An older
squash replaces the pending one, and the core may not commit at or past the
request's ROB ID, so a load that must be squashed cannot commit while an
earlier request is outstanding.

Each entry also keeps a trained bit for the prefetcher. It is cleared when
the entry is allocated and set by a load pipe's LS3 update that trains, so a
load trains its thread's prefetcher on one pass only. The entry read gives
the PC hash with the other fields of a core issue. A replay's PC hash and
trained bit are read by the registered replay ID in the replay cycle instead
of being selected with the replay record, to keep the picker's outputs, which
start the longest path into LS1, at their present load.

Store queue and forwarding
--------------------------

The SQ splits into 1, 2 or 4 equal partitions for 1, 2, or 3 to 4 active
threads. Each partition is a circular buffer with head, commit and tail
pointers and a wrap bit. Forwarding takes bytes only from older stores of the
load's own thread that have not drained. When a load forwards, waits for the
store data or waits for the drain is specified in the interface specification
(Ordering where requests meet). The implementation is:

- LS0 compares address bits [11:3] and the byte mask with every entry of the
  load's thread that is older than the load.
- LS2 compares the upper PA of the candidates and selects the youngest.
  Beside the compare, it ORs the byte masks of every candidate still in the
  queue into one union limited to the load's bytes. The union does not wait
  for the compare, so an alias 4 KiB away can only make a partial cover wait,
  and the compare drives no extra load.
- LS3 reads the selected entry's flags, data and byte mask. An entry whose
  mask holds every byte of the union leaves no byte of the load to another
  older store, so it may lend the bytes it covers. This term is formed per
  entry and then selected, so it settles with the other flags.
- The load pipe replaces cache bytes with store bytes lane by lane in LS3,
  where the data mux already was, and takes the lanes from the mask rather than
  from the outcome flags, so the select stays off the flag path.

A load that takes only some bytes from a store is recorded in the LQ as a
cache read. The store-address check then squashes it for any older store that
overlaps it, which is correct for the bytes read from the cache and only
conservative for the others. AMO and SC entries never forward, because an SC
can fail and an AMO writes a computed value. An older FENCE marker that is
not yet at the head, or an older SC that has not drained, holds every younger
load of its thread.

The drain runs two writers, so two groups of different lines can write
different banks in one cycle. Each bank gets its own {way, set}, and the L1D
writes only the halves that a writer uses. A merge read has its own {way, set}
as well, so it goes in the same cycle as the writes of other groups, in halves
that they do not use. Only an older group of the same thread that writes none
of the halves read may hold the line of a group that reads, so no older write
to those halves is still pending. The line goes to M in the cycle
after the tag lookup that finds it E or M. A group slot takes the next group
in the access cycle of its last write.

Repartitioning happens only when every thread whose range changes has an
empty partition. Those threads stop allocating stores until then.

Allocation and the interval controller
--------------------------------------

A thread may take an LQ entry when its count is below its cap and the free
entries exceed what the other active threads still need to reach their
guaranteed eight. Caps never take entries back. The per-thread dispatch ready
is a flop, so dispatch never stalls inside a group. Builds with fewer than
eight entries per thread (the reduced size of the formal proofs) guarantee
an equal split instead.

The interval controller follows the resource allocation table of the dynamic
workload management thesis. Each thread's row holds its LQ occupancy summed
over the interval, the cycles in which it had a load waiting on a miss, and
the cycles in which its dispatch was refused. Every 1,024 cycles the
controller reads the table, marks a thread whose miss-wait count exceeds
SHARE_THRESH as miss-bound, and gives each active thread its eight entries
plus a share of the rest from a constant table indexed by thread counts, so
no divide is needed.

Dependence predictor
--------------------

A 256-entry store-set table indexed by a PC hash and tagged by thread gives
each load and store a store-set ID at dispatch. A last-fetched-store table per
thread maps the set to the SQ position of its youngest dispatched store. A
load with a predicted store waits until that store's address executes. A
squash from the store-address check merges the two sets. Both tables are
cleared every MDP_INTERVAL cycles.

Miss handling
-------------

Each MSHR tracks one line. A miss on a line with an MSHR attaches to it,
whatever the thread. The victim is chosen by PLRU at allocation from the
allocating load's tag read, skipping locked and reserved ways. Both load
pipes search for a victim in every cycle and the first allocating pipe takes
its own, so the search does not wait for the line CAM. That victim takes
precedence over the miss pipe's, and the miss pipe forms its eviction without
it, so the load pipes' allocation only selects between the two at the end.
The PLRU walk forms the choice of every node from the way mask at once and
picks the chosen way's state through the same nodes, so the state does not
wait for the way number. A dirty victim is read into the four-entry
writeback buffer before the request leaves, and the victim way stays
reserved and invalid until the fill. Fill beats write
banks 0 to 3 and then 4 to 7, and the tag and state are written with the last
beat. The fill pipeline answers the line CAM until its tag write is readable,
so no second MSHR is taken for the line. A freed MSHR is taken again only once
its fill event is out, and the load pipes skip it in the cycle of that event
as well, so that no load takes an earlier fill's event or error for its own.

Every new miss, ownership request and prefetch is also compared with the
writeback buffer. A match waits until the entry's PutAck, because a GetS that
overtook the PutM would fetch stale data, and a later probe would meet the
leftover writeback address and lose a new store.

A freed MSHR goes to the oldest load that waits for one, through a miss pipe
that takes the PA from the LQ entry and reads the third tag copy for the
victim, with no pass through a load pipe. The LQ registers its oldest
MSHR_FULL entry as the request. It makes this pick twice, with and without
the entry that the miss unit grants in the same cycle, and the late grant
valid only chooses between the two picks. An ownership request of the drain
or an AMO that waits takes the next freed MSHR after at most two load
grants, so committed stores cannot starve behind load misses. The side's
line CAM is built twice, for the ownership request and for the other side
requesters, and the late ownership valid only picks the answer. The MSHR
grant to the oldest waiting load is formed for each of the four outcomes of
the load pipes' allocations, and the allocations only pick one of them.

Prefetch requests come last in the miss pipe. One is taken only in a cycle
in which no pending entry, waiting load or ownership prefetch reads the third
tag copy, and it yields to the drain there. Its line is checked against the
MMIO registers in V0, and against the tags, the victim, the LR reservations
and the MSHRs, writeback entries and REQ credits kept for demand misses in
V1, where it either takes an MSHR or is dropped. The reservations are
compared with every way beside the victim choice, so the V1 decision gains
only a select by the victim way.

A prefetch takes its MSHR only in a cycle in which the request channel sends
its GetS at once, and is dropped when the channel is busy with a second beat,
an acknowledgement, an older request or has no credit. The channel derives
this from its registered state, so the answer does not depend on the
allocation. The MMIO check and the cancel of a register write therefore
hold for the cycle in which the GetS is sent, and a load can join the MSHR
only after its GetS has left. A prefetch also yields the cycle's allocation
to a load pipe that allocates, and it needs two REQ credits beyond one for
every MSHR whose request has not been sent. That count is deep, so like the
tag checks it gates only the entry write and stays off the side's line CAM.

Writeback entries free their data once their PutM beats are sent and keep
the address until PutAck. The protocol and its races are described in the
protocol note.

Atomics, fences and MMIO
------------------------

AMOs, SCs and MMIO loads run at their non-speculative turn, after every older
store of the thread has drained. The LSU then reports that it has started the
micro-op, and from then on the core must commit it. An AMO or SC runs through
the drain: it takes the line unique, locks it, reads, computes and writes,
and returns its result on a load result port. An AMO or SC that faulted in
translation reports its exception at its turn too. When the ownership request
of an AMO or SC gets a Grant error, the access fault needs the virtual
address, which the SQ entry no longer holds once the address has executed.
An AMO or SC is never split, so its entry keeps virtual address bits 56 to 12
in the unused part 1 word, and no flip-flop is added. The page offset is the
part 0 word's, and the bits above 56 repeat bit 56 for every address that
has translated. The started AMO or SC is the head of its thread until its
result frees it, so the result reads that head entry. LR sets a per-thread
reservation that keeps the LR's ROB ID. Probes, evictions, other threads' L1D
writes, the thread's own SC and a flush that kills the LR clear it, and an SC
uses only a reservation set by an older LR. An LR whose bytes would all come
from the store queue replays while the L1D does not hold its line, because
a probe of the line may have sent its snoop and not yet its ack, and no
later event would clear a reservation set then. A FENCE is an SQ marker that holds the younger loads
of its thread until every older store has drained.

An MMIO load is one uncached read at its turn. An MMIO store drains in order
as an uncached write, and the thread's next store waits for its response.

Prefetcher
----------

Each thread has a stride prefetcher and a next-line prefetcher, both in
``lvl_pf``. They only ask the miss pipe for lines, so a prefetch adds no path
to the load pipes, no L2 message and no MSHR kind, and it never touches a load
value or an ordering rule. Both are off after reset. The unit sees three
things: one training record per load pipe and cycle, the thread's PF_CTRL
byte, and the MMIO registers.

The load pipes register the record after LS3. A load sends one on its first
pass that returns its data or leaves it waiting for a fill, and its LQ entry
then keeps a trained bit so that its replays send none. Replays after a fill
arrive long after younger loads of the same PC have trained, and they would
otherwise undo the stride. The record carries the PC hash, the virtual address,
the physical page and page size of the first part, and whether the pass took
a new MSHR.

Every thread has eight table entries in flops, indexed by PC hash bits [2:0]
and tagged with bits [7:3]. An entry holds the whole 64-bit last address, a
13-bit signed stride, a 2-bit confidence and the virtual line number of its
last request. The full address costs 51 flops per entry over a 13-bit one,
but without it a delta of 4 KiB or more can alias to a short stride. The
update rule is the one of the interface specification. A delta that is one to
four times the stride counts as a match, because two loads of one PC can issue
in one cycle and pipe 1's record is dropped when both address one entry.

The unit is a pipeline of five stages:

===== ============================================================================
stage work
===== ============================================================================
P1    records registered with their entry decoded; pipe 1's dropped when it shares pipe 0's entry
P2    entry read, tag compare, low 13 bits of the delta, zero and near (under 4 KiB) flags
P3    update rule and table write, stride multiples, target distance in lines
P4    target line, last-request compare and write, page check, physical line
P5    MMIO check, duplicate and full check, push into the thread's queue
===== ============================================================================

The entry's one-hot select is decoded from the record's ports in P1 and
travels with the record, so no later stage decodes a thread and index. P2
needs no 64-bit subtract. The delta is under 4 KiB in magnitude exactly when
the record's page number minus the entry's equals the borrow of the page
offsets, or one less than it with unequal offsets. P2 compares the entry's
page number with the record's page number and its two neighbours, which are
formed while the entry is read.

P2 reads an entry that P3 may write at the end of the same cycle. Every
update leaves the entry valid with the record's tag and ``last = va``, so P2
takes these three fields from P3's registers and needs nothing that P3
computes. Whether P3 holds the record's entry is found in P1, against the
records then in P2, so the select of the 64-bit address comes from a
register. P2 also reads the stride and confidence. A record whose entry P3
held takes in P3 the stride and confidence that the older record left, which
P4 holds, and every other record takes what P2 read, so P3 starts from
registers. The last request is read in P3 and written in P4, and P3 takes it
from P4 when P4 writes the same entry in that cycle. A new allocation in P3
clears it in the same cycle in which an older record of the same entry writes
it in P4, and the allocation wins.

The multiply of the distance and the stride is 4 by 13 bits and sits in P3
beside the multiple compare. P4 adds the target distance to the low 12 bits
of the record's line number, and the carry of -1, 0 or +1 selects the next
12 bits or one of their neighbours, which are formed from the register. A
kept target lies in the training page, so above the 1 GiB page offset its
line number is the record's. The page checks and the last-request compare
use the carry and compares made in advance against all three neighbours, so
the decision waits only for the 12-bit add. The table keeps the last request
with the carry out of its low 24 bits unresolved, in two extra bits.

A target is always a line offset from the training address, so the physical
line is the record's physical page with the target's offset in the page,
taken at 4 KiB, 2 MiB or 1 GiB. A target outside that page is dropped, and
no translation is ever needed. The MMIO check compares line bits [55:6] under
the mask, so a line that shares any byte with a region is dropped.

Each thread's queue holds four lines, head first. P5 compares both pipes'
targets with every queued line of their thread in parallel and picks pipe 0's
target over pipe 1's afterwards. The arbiter keeps its offer in a register
that drives the miss pipe. The offered line stays at the head of its queue
until the miss pipe takes it, so a new target of that line is still seen as
a duplicate. The next offer is chosen as if the present one were taken, with
the offered thread showing its second entry, and the ready input only
selects between holding and loading. One request can therefore leave in
every cycle.

A clear of a thread (its PF_CTRL byte changed, or its active bit fell)
empties its table and queue at the next edge, drops its records in P1 to P5
and drops its offer unless the miss pipe takes it in that cycle. A write to an
MMIO register empties every queue. The offer is withheld in the write's
cycle and the miss pipe sees the cancel, which stops a prefetch that it holds
before an MSHR is given.

The flops of the default build are:

=========================================== ======
part                                        flops
=========================================== ======
stride table, 32 entries of 146             4,672
request queues, 4 of 203                    812
pipeline P1 to P5, 2 pipes of 621           1,242
offer, arbiter and active bits              59
total                                       6,785
=========================================== ======

Error protection of the L1D
---------------------------

The L1D data carries a SECDED code on every 32-bit half and every tag word a
parity bit. We correct or contain every error inside the LSU: a single-bit
data error never reaches a load value, a double-bit one never reaches it
silently, and a tag error never lets a line live in two ways, hit the wrong
way or leave with a wrong address. The flops (line state, PLRU, queues, the
writeback buffer) are not protected. Checking is always on. No macro word is
read before a fill or a store has written it, so reset needs nothing new for
the arrays. The code, the decode rules and every register are given in the
interface specification, section Error protection.

Arrays
~~~~~~

Each half keeps its seven check bits in a second array beside its data, with
the same address, enable and write. A half therefore stays one access a
cycle and no write needs a mask. The check array is 512 x 7 bits, below the
wrapper's flop limit, so the wrapper is told to use a macro
(``fakeram_512x8``, one bit unused), sixteen in all. The tag word grows to 45
bits with its parity bit. Each way of each copy is built from a
``fakeram7_64x21`` and a ``fakeram7_64x25`` in place of the two 64 x 22
macros, which leaves one bit unused. The disable flops add 512 flops and the
queues and history a few hundred more. The area of the new and wider macros
will be taken from synthesis, and we give no figure before then.

Code and writers
~~~~~~~~~~~~~~~~

One module, ``lvl_secded``, holds the encoder and the decoder, and every
reader and writer instantiates it. The code is a (39,32) Hsiao code with
odd-weight columns, so the decoder tells a double error (even syndrome
weight) from a single one without an overall parity bit. Every writer
encodes the whole half:

- the fill in its second beat register, so the two registered beats
  still write on schedule;
- the drain after its merge in D3, which is also where a partial store into
  a lost half is written poisoned;
- the AMO after its ALU, and SC and whole-half stores from their data alone.

Aligned 4-byte and 8-byte stores still write without a read. A poisoned half
holds the code of its data with all seven check bits inverted. Its syndrome
is then all ones for every data value. A single or double error of a clean
word never gives that syndrome, and one more flip of a poisoned word gives
weight 4 or 6. A fixed check pattern would not do, because a byte store
merged into it gives a syndrome that depends on the data and often reads as
a single-bit error, which a scrub would then "correct" away.

Readers
~~~~~~~

The load pipes decode in LS2, after the bank select. LS2 only selected and
registered the macro output before, so it has most of its cycle free. The
macro's 0.22 ns, the select and a decode about as deep as a 32-bit add fit
there, and the result stays at t+4. A corrected half is corrected in the
datapath with no replay. LS3 acts on an uncorrectable or poisoned half with
the line state from LS1: a line in M faults, a clean line replays and waits.
The drain decodes in D3 between the macro output and the merge, so decode,
merge and encode share D3. This is the new path most at risk of the
clock, and synthesis will confirm it. The victim and probe reads decode on
their way into the writeback buffer and the probe answer, and a poison bit
per beat travels with the data.

Line maintenance
~~~~~~~~~~~~~~~~

Scrubs and recoveries run through the drain pipe as groups with no stores.
We chose the drain pipe because it already takes the line lock in D1 and
reads and writes halves. Every decision comes from what the group reads
under its own lock, never from what the reporting reader saw. A load that
reported an uncorrectable half of an E line can be overtaken by another
thread's drain, which makes the line M and its store visible. Dropping the
line then would lose the store, so the group poisons the half instead.

The queue has two entries and drops a request that is a duplicate or finds
it full. The error stays in the array, and the next reader reports it again.
A load, store group or AMO that waits on a recovery wakes at the end of any
maintenance group, not of its own, so a dropped request cannot leave it
asleep. The end of a group is a wake event, and like the other wake events
it is compared with the loads in LS1 to LS3. Without this, a load that
records its wait in the cycle in which the group ends would sleep for ever.
A group waits behind the drains for at most 64 cycles before it goes ahead
of them.

Tag parity and repair
~~~~~~~~~~~~~~~~~~~~~

The parity of a 45-bit word is a tree of XORs beside the 44-bit compare, so
LS1 checks every way of the set in its copy and registers the result without
lengthening the compare. A load whose set has a valid way with bad parity
replays, whatever it hit, and allocates no MSHR. A flipped tag can equal the
tag of another resident line, so a hit in another way of that set cannot be
trusted, and the data bank was addressed from an unchecked hit vector.

The third copy's users (drain D1, probe P0, miss pipe) check the same way
and do not act on a set with bad parity. The probe and the drain wait for
the end of a repair instead of retrying, because a retrying probe would
keep the third copy's port ahead of the repair that it waits for.

A repair reads its way from all three copies in one cycle. It takes the
third copy's port after fill tag writes and probes, and the two load copies
in a cycle in which their pipes' ready is low. The repair prefers the
bitwise majority of the three words when its parity is good, and otherwise
the first copy with good parity. A double flip in one copy keeps its parity
good, and the majority still outvotes it when the other two copies agree.
A repair that read only the third copy would drop a dirty line whose tag
survives in a load copy. The repaired word is written into all three copies in a free
tag-write slot of the fill pipeline, which the loads handle as a fill's tag
write. Victim selection skips a way in the repair queue, so no fill can
write the way between the read and the write.

When no copy and no majority has good parity, the line is dropped. A clean
line is a silent eviction. A dirty line's data cannot leave without its
address, and the L2 would serve its stale copy, so this is the one fatal
error. It raises the unmaskable bit of the error interrupt, and software must
reset the block.

Hard faults
~~~~~~~~~~~

A stuck tag bit in the third copy would make every probe, drain and miss of
its set wait for a repair that never holds, and a double stuck data bit
would refetch a clean line into the same faulty way for ever. An error
history of the last four ``{set, way}`` pairs with a recovery, a new poison,
a tag repair or a lost tag catches the second error on a pair and retires
the way. The miss unit evicts the retired line through its victim path, with
the repaired tag as the address, and the way's disable flop keeps it invalid
and out of victim choice from then on. One retirement runs at a time. At
most seven ways of a set are retired, and the eighth would leave the set with
no way for a miss, so that error is fatal. A single stuck data bit needs no
retirement, because every read corrects it.

Error reporting
~~~~~~~~~~~~~~~

Each unit sends its error events to ``lvl_ras``, which registers them,
selects the one to record and counts them, and ``lvl_csr`` applies the
result, as it does the performance events. The events of a load reach the
registers in cycle t+6. The record keeps the first event
since software cleared it, with a fixed priority among the events of one
cycle. The pending bits keep every kind, so an interrupt for an enabled kind
is never hidden behind a masked one that was recorded first. RAS_INJECT arms
a flip that the fill XORs into the encoded word of one half or one tag copy,
so software can test the whole path. The testbench also flips bits in its
RAM models directly.

Budgets
~~~~~~~

No target moves. A corrected error costs a load nothing, a scrub takes one
read and one write slot of a bank, and a repair takes one cycle of each
tag copy for the read and one tag-write slot. Maintenance uses drain slots
that the 0.8 stores per cycle leave free. The new logic sits in LS2, D3 and
beside the LS1 compare, and no path of LS0 or LS1 grows.

Units and ownership
~~~~~~~~~~~~~~~~~~~

The error handling that belongs to no reader sits in one new unit,
``lvl_ras``, beside ``lvl_dcache``. It holds the maintenance and repair
queues, the error history, the retirement in progress, the 512 disable flops
and the event collection. The other units keep their jobs and gain ports.
We build ``lvl_ras`` from three submodules, ``lvl_ras_queue`` (both queues
and their request arbitration), ``lvl_ras_history`` (history, retirement and
disable flops) and ``lvl_ras_event`` (event selection and counts), so that
each stays under 600 lines. The load pipe, the LS3 stage and the drain's
group unit are already near or past that size, so their new logic goes into
new modules (``lvl_ld_decode`` for the two decoders of a pass,
``lvl_ld_pipe_ls3_status`` for the fault, error and wait decision of LS3, and
``lvl_sq_merge`` for the decode, merge and encode of one drain unit) and
into ``lvl_sq_pick`` for the maintenance group's D0. The combinational parts
of the group unit are split out as ``lvl_sq_lookup`` (slot fill, D1 lookup,
D2 hit check, cancels and the lock list) and ``lvl_sq_read`` (merge read, D3
decode, merge and encode, error outcome and the AMO compute), while every
flop of a slot stays in ``lvl_sq_group``.

=================================================== ============================================
job                                                 module
=================================================== ============================================
39-bit halves and 45-bit tag words in the arrays    lvl_dcache_data, lvl_dcache_tags
tag parity of the load copies beside the compare    lvl_dcache
tag parity of the third copy                        lvl_dcache
three-copy read of a repair                         lvl_dcache (port), lvl_ras (majority)
fill encode and RAS_INJECT flip                     lvl_miss_fill
decode of a load pass (LS2)                         lvl_ld_decode (new, in lvl_ld_pipe)
replay, fault and wait of a load, LR reservation    lvl_ld_pipe_ls3, lvl_ld_pipe_ls3_status
decode, merge and encode of the drain (D3)          lvl_sq_merge (in lvl_sq_read), lvl_sq_write
maintenance group in the drain pipe                 lvl_sq_pick (D0), lvl_sq_group, lvl_sq_lookup (D1 to D3)
AMO encode and access fault                         lvl_sq_read
scrub, clean and dirty recovery decision            lvl_sq_read
state write and snoop of a recovery or retirement   lvl_miss (probe pipe, snoop slot 0)
victim and probe read decode, beat poison           lvl_miss_wb, lvl_miss_probe, lvl_miss_chan
third-copy check of the probe and miss pipes        lvl_miss_probe, lvl_miss_pipe
victim choice that skips kept and disabled ways     lvl_miss_victim, lvl_miss_mshr
tag-write slot of a repair                          lvl_miss_fill
maintenance and repair queues                       lvl_ras
error history, retirement, disable flops            lvl_ras
event collection, priority and counts               lvl_ras
RAS_STATUS, RAS_CTRL, RAS_INJECT, counters, irq     lvl_csr
maintenance and repair waits of the LQ              lvl_lq_entry
issue slot of a repair read                         lvl_core_if, lvl_lq (replay picker)
=================================================== ============================================

We route every state write to I through the miss unit, because it already
owns the probe state writes, the victim path and snoop slot 0. A clean
recovery, a lost tag and a retirement are all one request to the miss unit
(the eviction port below), so the miss unit alone can tell the repair unit
that a way went invalid between the repair's read and its write. The bank
arbiter and ``lvl_amo`` do not change. A maintenance group uses the drain's
bank requests, and a recovery clears reservations through the existing
snoop slot.

No new wake kind is needed. The end of a maintenance group and the end of a
tag repair are two broadcast bits (``ras_end``) with no ID, because every
waiter waits for the end of any group or repair. The wait reasons are
``LVL_WAIT_MAINT`` and ``LVL_WAIT_REPAIR``. The load pipes compare the bits
with the loads in LS1 to LS3 as they do the wake slots.

Interfaces
~~~~~~~~~~

The tables give every new signal between units. Widths use the names of
``lvl_defs.vh`` (``BH`` is ``LVL_BANK_HALVES``, ``H`` is ``LVL_HALVES``,
``BT`` is ``LVL_BEAT_HALVES``, ``C`` is ``LVL_CHECK_W``). Signals of both load
pipes are concatenated with pipe 0 in the low bits. The "valid" column
names the stage or cycle in which the value is good.

L1D arrays to their readers and writers:

=================== ========== ============== ================ ========== =================================================
signal              width      from           to               valid      meaning
=================== ========== ============== ================ ========== =================================================
ldt_bad             2 x WAYS   lvl_dcache     ld pipes, miss   LS1        valid ways of the set with bad parity in the pipe's copy
dcr_way             2 x 3      lvl_dcache     ld pipes         LS1        hit way
dcr_dirty           2          lvl_dcache     ld pipes         LS1        hit line is in M
dcr_check           2 x BH x C lvl_dcache     ld pipes         LS2        check bits of the bank word beside ``dcr_data``
t3r_bad             WAYS       lvl_dcache     sq, miss         with t3r   valid ways of the set with bad parity in the third copy
drr_check           H x C      lvl_dcache     sq               D3         check bits beside ``drr_data``
drb_check           H x C      sq             lvl_dcache       W          check bits beside ``drb_wdata``
fbw_check           BT x C     miss           lvl_dcache       fill beat  check bits beside ``fbw_data``, flip applied
mrr_check           BT x C     lvl_dcache     miss             mrd + 2    check bits beside ``mrr_data``
fil_repair          1          miss           lvl_dcache       fil        tag write of a repair, no state or PLRU write
fil_parity          1          miss           lvl_dcache       fil        parity bit of ``fil_tag``
fil_flip            45         miss           lvl_dcache       fil        injected flip of the tag word
fil_flip_copies     3          miss           lvl_dcache       fil        copies that take ``fil_flip``
=================== ========== ============== ================ ========== =================================================

Tag repair:

=================== ========== ============== ================ ========== =================================================
signal              width      from           to               valid      meaning
=================== ========== ============== ================ ========== =================================================
rtr_next            1          lvl_ras        core_if, lq      X - 1      no issue and no replay in cycle X, a flop
rtr_valid           1          lvl_ras        lvl_dcache       X          read the way from all three copies
rtr_set, rtr_way    6, 3       lvl_ras        lvl_dcache       X          way to read
rtr_gnt             1          lvl_dcache     lvl_ras          X          the third copy was free (no fill tag write or probe)
rtr_words           3 x 45     lvl_dcache     lvl_ras          X + 1      words of load copy 0, load copy 1, third copy
rtr_state           2          lvl_dcache     lvl_ras          X + 1      state of the way
rtw_valid           1          lvl_ras        miss             any        write ``rtw_tag`` into all three copies
rtw_set, rtw_way    6, 3       lvl_ras        miss             any        way to write
rtw_tag             44         lvl_ras        miss             any        repaired tag, parity made by the fill
rtw_ready           1          miss           lvl_ras          any        the request is done, written or dropped
rtw_dropped         1          miss           lvl_ras          rtw_ready  the way went invalid, nothing was written
=================== ========== ============== ================ ========== =================================================

Maintenance groups and line actions:

=================== ========== ============== ================ ========== =================================================
signal              width      from           to               valid      meaning
=================== ========== ============== ================ ========== =================================================
mnt_valid           1          lvl_ras        sq               any        head of the maintenance queue
mnt_set, way, half  6, 3, 4    lvl_ras        sq, miss         any        half to check (set and way to both)
mnt_urgent          1          lvl_ras        sq               any        the head has waited 64 cycles, goes ahead of the drains
mnt_reserved        1          miss           sq               any        an MSHR or fill took the head's way as a victim
mnd_valid           1          sq             lvl_ras          group end  the group has decided and written
mnd_action          2          sq             lvl_ras          mnd_valid  ``LVL_MAINT_*``
mnd_syndrome        7          sq             lvl_ras          mnd_valid  syndrome read under the lock
mnd_line            50         sq             lvl_ras          mnd_valid  line address from the third copy
mnd_ready           1          lvl_ras        sq               any        group ends, lock released, head popped
evq_valid           1          lvl_ras        miss             any        evict the way (PUTM if M, else silent)
evq_drop            1          lvl_ras        miss             evq_valid  lost tag, drop without a message even if M
evq_set, way, line  6, 3, 50   lvl_ras        miss             evq_valid  way and the address it holds
evq_ready           1          miss           lvl_ras          any        the way is I, snoop sent, writeback entry taken, or a refilled way left alone
keep_valid          3          lvl_ras        miss             any        repair entries and the retirement
keep_set, keep_way  3 x 6, 3x3 lvl_ras        miss             any        ways never chosen as a victim
way_disable         512        lvl_ras        miss             any        disabled ways, index ``{set, way}``
own_tag_bad         1          miss           sq               own reply  the ownership lookup met bad parity, wait for a repair
mr_tag_bad          2          miss           ld pipes         LS2        the load's miss lookup met bad parity
ras_end             2          lvl_ras        lq, ld pipes,    any        bit 0 a maintenance group ended, bit 1 a repair ended
                                              sq, miss
=================== ========== ============== ================ ========== =================================================

A clean recovery holds ``mnd_valid`` and its line lock until ``mnd_ready``,
which ``lvl_ras`` gives only after ``evq_ready`` for that way. No other
thread can therefore write the line between the decision and the
invalidation. The miss unit also sees ``mnd_valid`` and ``mnd_line``. A
clean recovery whose way is reserved for a fill, or whose line was installed
again after the decision, gets ``evq_ready`` with no state write and no
snoop. An upgrade reserves nothing, so a recovery of a line in S with an
outstanding upgrade invalidates the line at once, and the GRANT installs it
again. Every other eviction waits while another group holds the lock of its
line. A group that sees ``mnt_reserved``, a flop of the miss
unit, in any cycle from D2 to D3 ends without action, because the fill of
that MSHR may land between its read and its write. In D1 a group waits only
for a group of its set that holds its way past D2. A group that was in D2
beside it is compared in its own D2, and a match sends it back to the queue
head. ``ras_end[0]`` is asserted in the cycle after ``mnd_valid &&
mnd_ready``, and ``ras_end[1]`` in the cycle after a repair entry leaves.

Evictions run through the probe pipe and go ahead of the probes, so that a
stream of probes cannot keep them out. An eviction that waits for a drain's
lock, for an MSHR or fill to release its way, or for a free writeback entry
stays out of P0 until the wait ends, and the probes pass it. The drain and
the MSHR can wait for a GRANT that the L2 sends only after a probe has been
answered, and a writeback entry is freed by a PUT_ACK. A probe also passes
the lock of a maintenance group that has decided (``mnd_valid``), because
the group has made its writes. A clean recovery keeps that lock until its
eviction, which can wait for an upgrade of its line or behind a held
retirement on the eviction port. The probe acts on the clean line as on any
other, and the eviction then finds the state that the probe left.

A lost tag has no trusted address. The ``evq_line`` of a drop carries the
bitwise majority of the three words, so its snoop event can miss a load of
the line when the majority is wrong. The specification does not yet say how
the LQ must match that event, and a match by set would need a new field in
the snoop slots.

Reports into ``lvl_ras``. A report that names halves gives one bit per half,
and a half with ``valid`` read as corrected or uncorrectable. Poisoned
halves are not reported.

=================== ========== ============== ================ ========== =================================================
signal              width      from           to               valid      meaning
=================== ========== ============== ================ ========== =================================================
lde_valid           2 x BH     ld pipes       lvl_ras          LS3        half read corrected or uncorrectable
lde_uncorrectable   2 x BH     ld pipes       lvl_ras          LS3        the half is uncorrectable
lde_syndrome        2 x BH x 7 ld pipes       lvl_ras          LS3        syndrome per half
lde_set, way, bank  6, 3, 3    ld pipes       lvl_ras          LS3        half is ``{bank, index}`` within the line
ltr_valid           2          ld pipes       lvl_ras          LS3        tag repair request
ltr_set, ltr_ways   6, 8       ld pipes       lvl_ras          LS3        ways with bad parity
dde_valid           H          sq             lvl_ras          D3         as ``lde_valid`` for a store group, SC or AMO
dde_uncorrectable   H          sq             lvl_ras          D3
dde_poison          H          sq             lvl_ras          D3         uncorrectable half of an M line written poisoned
dde_syndrome        H x 7      sq             lvl_ras          D3
dde_set, way, line  6, 3, 50   sq             lvl_ras          D3         line from the third copy, for a retirement
dde_reader          3          sq             lvl_ras          D3         DRAIN or AMO
dtr_valid           1          sq             lvl_ras          D1 + 1     tag repair request of the drain pipe
dtr_set, ways       6, 8       sq             lvl_ras          D1 + 1
dtr_reader          3          sq             lvl_ras          D1 + 1     DRAIN, AMO or MAINT
mde_valid           BT         miss           lvl_ras          beat       victim or probe read of one beat
mde_uncorrectable   BT         miss           lvl_ras          beat
mde_syndrome        BT x 7     miss           lvl_ras          beat
mde_set, way, part  6, 3, 1    miss           lvl_ras          beat       part is the beat, half is ``8 x part + i``
mde_reader          3          miss           lvl_ras          beat       VICTIM or PROBE
mde_request         1          miss           lvl_ras          beat       PROBE_TO_S, so the halves are queued as well
mtr_valid           1          miss           lvl_ras          lookup + 1 tag repair request of the probe or miss pipe
mtr_set, ways       6, 8       miss           lvl_ras          lookup + 1
mtr_reader          3          miss           lvl_ras          lookup + 1 PROBE or MISS
=================== ========== ============== ================ ========== =================================================

Registers:

=================== ========== ============== ================ ========== =================================================
signal              width      from           to               valid      meaning
=================== ========== ============== ================ ========== =================================================
rev_valid           1          lvl_ras        lvl_csr          t+5        at least one event this cycle, a flop
rev_kind ... copies 3,3,6,3,   lvl_ras        lvl_csr          t+5        fields of the event to record, in RAS_STATUS order
                    4,7,3
rev_kinds           6          lvl_ras        lvl_csr          t+5        kinds that came, sets PENDING
rev_overflow        1          lvl_ras        lvl_csr          t+5        more than one event came
rev_ce_count        5          lvl_ras        lvl_csr          t+5        events that count in RAS_CE_COUNT
rev_ue_count        5          lvl_ras        lvl_csr          t+5        events that count in RAS_UE_COUNT
inj_armed           1          lvl_csr        miss             any        RAS_INJECT.ARM
inj_tag, half, copy 1, 4, 2    lvl_csr        miss             any        RAS_INJECT fields
inj_mask            45         lvl_csr        miss             any        flip mask built from BIT0, BIT1 and TWO
inj_taken           1          miss           lvl_csr          1st beat   the GRANT's first beat took the flip, ARM clears
m_ras_irq           2          lvl_csr        top port         any        error interrupt and fatal error
m_l2req_poison      1          miss           top port         beat       the beat holds a lost half
=================== ========== ============== ================ ========== =================================================

Here ``t`` is the issue cycle of a load. Its reports leave LS3 in ``t+3``,
``lvl_ras`` registers them in ``t+4`` and selects the recorded event into
the ``rev`` flops in ``t+5``, and ``lvl_csr`` applies them at the end of
``t+5``, so a register read taken in ``t+6`` sees them. The drain, miss and
queue events take the same two cycles through ``lvl_ras``. At most 30
events come in one cycle (4 of the loads, 16 of the drain, 8 of a beat and
one of each queue), which ``LVL_EVENTS_W`` covers. The load and AMO access
faults on lost halves need no new port. They use the result ports and the
existing causes.

Stage timing
~~~~~~~~~~~~

Three stages gain logic at 2.5 ns:

- LS1 parity. The 45-bit parity tree of each way (six XOR levels) reads the
  same macro output as the 44-bit compare and runs beside it. Its AND with
  the way's valid state and the OR over the ways take as long as the hit OR,
  so ``ldt_bad`` reaches the MSHR file with the hit vector and joins its
  no-allocation term. The load pipe only registers it. Disabled ways are
  invalid, so the check needs no disable mask.
- LS2 decode. After the macro's 0.22 ns and the bank select, each half
  computes its syndrome (seven XOR trees of at most 15 inputs), matches it
  against the 35 data columns and flips the matched bit before the LS3
  register. Class flags come from the syndrome alone (zero, a column,
  weight one, 0x7F) and are registered beside the data. The flip is the last
  gate, so the byte select and sign extension of LS3 do not move.
- D3 decode, merge and encode. The check bits of the merged half are not
  computed from the merged data. We encode the store bytes from their flops
  in D2, encode the unmasked old bytes straight from the macro output beside
  the syndrome tree, and XOR the two. A corrected data bit in an unmasked
  byte changes the code by its column, which is the syndrome itself, so one
  more XOR with the syndrome (gated by the match) gives the code of the
  corrected merge, and a final XOR with 0x7F poisons it. The path is then
  about one XOR level longer than the decode and ends in the write register
  of ``lvl_sq_write``. It is the new path most at risk, and synthesis will
  confirm it.

The victim and probe reads decode in the cycle after ``mrr_data``, before
the writeback buffer register, and are not on a tight path. The third-copy
users (D1, P0, miss pipe) add the same parity tree beside their compares.

Budgets
-------

============= ============================= ===================================================
budget        figure                        basis
============= ============================= ===================================================
clock         2.5 ns, slow corner           LS0 holds the DTLB match, its encoder and the payload macro's address setup; LS1 holds the payload macro's 0.22 ns read, the page merge, the 44-bit tag compare, way select and data macro setup
load-to-use   4 cycles                      stage table, with or without forwarding
loads         1.7 per cycle                 two pipes, pipe 1 loses about one bank conflict in eight
stores        0.8 per cycle                 aligned words need no read, up to two bank writes a cycle
fills         0.35 per cycle, 40-cycle L2   an MSHR lives about 44 cycles and is reused through the miss pipe; the third tag copy sees at most two accesses per fill
dirty victims no target                     GetS, two PutM beats and GrantAck per fill limit such fills to 0.25 per cycle
LQ wait       2,048 cycles                  guarantees reserved every cycle, bound of twice the longest LQ entry lifetime plus 8 cycles (interface specification)
============= ============================= ===================================================
