Interface specification
=======================

This note specifies what is seen at the ports and registers of ``lvl_top``.
A reference model and the top-level tests are written from it alone.
Widths and encodings are named as in the shared definitions
(``lvl_defs.vh``), without the ``LVL_`` prefix, and their values are given
under Encodings. ``T`` is the THREADS parameter.

The block has one clock ``clk`` (400 MHz) and one synchronous active-high
reset ``rst``. Every output is driven from a flop unless a table says
"comb". The readies and ``m_walk_valid`` are also forced to 0 by ``rst`` in
the same cycle. Packed per-slot, per-pipe or per-thread vectors hold element
``i`` at bits ``[i*W +: W]``.

Parameters
----------

============= ======= ==========================================
parameter     default range
============= ======= ==========================================
THREADS       4       1, 2, 4
LQ_ENTRIES    72      32 to 96
SQ_ENTRIES    48      16 to 64, divisible by THREADS
MSHR_ENTRIES  16      4 to 16
============= ======= ==========================================

The formal proofs build the units at THREADS = 2, SQ_ENTRIES = 8,
LQ_ENTRIES = 8 and MSHR_ENTRIES = 4. These sizes lie below the ranges above
and are for proofs only. The RTL builds at them, and the LQ guarantee then
shrinks as given in LQ shares and the allocation bound.

Memory model
------------

Every thread sees total store order (RVTSO). A store becomes visible to
every thread at once, in the cycle in which the L1D is written with the line
held unique. That cycle is reported on the store-visibility trace port. The
stores of one thread become visible in program order, each exactly once.

A load takes each of its bytes either from memory or from the youngest older
store of its own thread that writes that byte and has not yet become visible,
so one load can combine bytes of a store with bytes of memory. It never takes
a value from another thread's store before that store is visible, even after
that store has committed. Loads of one thread appear to be performed in
program order. The LSU executes them out of order and speculatively, and
requests a squash when an executed load could break that appearance (see
Squash requests).

A misaligned access is split at the 8-byte boundary into two parts. A load's
two parts are performed together. A store's two parts become visible in
order, part 0 (the lower address) first, and they can be visible in
different cycles when they lie in different lines.

Micro-ops
---------

========= ======== ========= ========== =============================================
op        LQ entry SQ entry  issue      result
========= ======== ========= ========== =============================================
LOAD      yes      no        load port  load result port
STORE     no       yes       sta, std   store completion port
LR        yes      no        load port  load result port
SC        yes      yes       sta, std   load result port (0 success, 1 failure)
AMO       yes      yes       sta, std   load result port (old memory value)
FENCE     no       yes       none       none (the core commits it when it is oldest)
========= ======== ========= ========== =============================================

Sizes are B, H, W and D. A W result is sign-extended unless ``unsigned`` is
set (for loads) and always sign-extended for AMO, LR and SC results. AMO
functions are SWAP, ADD, XOR, AND, OR, MIN, MAX, MINU and MAXU on W or D.

Encodings
---------

=================== =============== ===================================================
field               width           values
=================== =============== ===================================================
micro-op class      OP_W = 3        LOAD 0, STORE 1, LR 2, SC 3, AMO 4, FENCE 5
size                SIZE_W = 2      B 0, H 1, W 2, D 3
AMO function        AMO_W = 4       SWAP 0, ADD 1, XOR 2, AND 3, OR 4, MIN 5, MAX 6, MINU 7, MAXU 8
SATP mode           SATP_MODE_W = 4 BARE 0, SV39 8, SV48 9 (as satp.MODE)
privilege           PRIV_W = 2      U 0, S 1, M 3
page size           PGSZ_W = 2      4K 0, 2M 1, 1G 2
L2 request          L2REQ_W = 3     GETS 0, GETM 1, PUTM 2, UC_RD 3, UC_WR 4, PROBE_ACK 5, PROBE_ACK_DATA 6, GRANT_ACK 7
L2 response         L2RSP_W = 2     GRANT 0, PUT_ACK 1, UC_RD 2, UC_WR 3
GRANT state         1               GRANT_SHARED 0, GRANT_UNIQUE 1
probe               1               PROBE_TO_I 0, PROBE_TO_S 1
``s_l2req_credit``  2               bit 0 REQ, bit 1 ACK
exception cause     EXC_W = 5       RISC-V mcause codes: load misaligned 4, load access fault 5, store/AMO misaligned 6, store/AMO access fault 7, load page fault 13, store/AMO page fault 15
=================== =============== ===================================================

Core ports
----------

Dispatch
~~~~~~~~

================== ============== ===== =================================================
port               width          dir   meaning
================== ============== ===== =================================================
s_disp_valid       4              in    slot valid, contiguous from slot 0
s_disp_tid         TID_W          in    thread of the group
s_disp_op          4*OP_W         in    micro-op class
s_disp_size        4*SIZE_W       in    access size
s_disp_unsigned    4              in    zero-extend the load result
s_disp_amo         4*AMO_W        in    AMO function
s_disp_rob         4*ROB_W        in    ROB ID
s_disp_pch         4*PCH_W        in    PC hash for the dependence predictor
m_disp_ready       T              out   thread may dispatch this cycle
m_disp_lq_id       4*LQ_ID_W      out   comb, LQ ID of each slot that takes one
m_disp_sq_id       4*SQ_ID_W      out   comb, SQ ID of each slot that takes one
================== ============== ===== =================================================

A group holds up to four micro-ops of one thread in program order. When
``m_disp_ready[t]`` is 1 in a cycle, thread ``t`` may dispatch a group of any
mix in that cycle. Dispatch while ready is 0 is a protocol error. The IDs are
valid in the dispatch cycle only. A micro-op may be issued from the cycle
after its dispatch. Ready falls for a thread that is not in ``s_active``,
for a thread whose store partition is being changed, and while the thread's
LQ share or SQ partition cannot take four more micro-ops.

The ROB IDs of the micro-ops of one thread that are in flight at once span
less than half the ROB ID space, so the LSU orders them by modular
difference.

LQ shares and the allocation bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every active thread is guaranteed ``G`` LQ entries, where ``G`` is 8, or
``LQ_ENTRIES / THREADS`` rounded down when that is smaller (4 at
``THREADS`` = 2 and ``LQ_ENTRIES`` = 8). ``G`` must be at least 4, the size
of a group. Every 1,024 cycles the interval controller sets each active
thread's cap (the LQ_CAP register) to ``G`` plus a share of the entries above
the guarantees. The caps sum to at most LQ_ENTRIES, and an inactive thread's
cap is 0. A change of ``s_active`` reaches the caps in the fourth cycle after
the change. A thread is ready for a group as far as the LQ goes when all
of these hold:

- its count plus 4 is at most its cap,
- the free entries, less the entries that other active threads still lack to
  reach ``G``, are at least 4,
- each of the four allocation banks (IDs equal modulo 4) has a free entry.

Caps never take entries back. A thread above a lowered cap keeps its entries
and allocates again once its own entries have drained below the cap.

Over each interval the controller counts, for every active thread, the sum of
its LQ entry count over the cycles (occupancy), the cycles in which one of its
loads waits for a fill or for an MSHR (miss wait), and the cycles in which its
``m_disp_ready`` is low (refused). The counts restart at every change of
``s_active``. At the end of the interval each active thread is classified as
one of:

- miss-bound, when its miss wait exceeds SHARE_THRESH,
- pressed, when it is not miss-bound, was refused in more than 128 cycles,
  and its occupancy is at least 512 times its cap less 4 (as much as sitting
  four entries below the cap for half the interval),
- plain, otherwise.

With ``A`` active threads, ``B`` of them miss-bound and ``P`` pressed, the
spare entries are ``S = LQ_ENTRIES - A*G``. When every active thread is
miss-bound each gets ``G + S/A``. Otherwise a miss-bound thread gets
``G + E`` with ``E = min(S/A, 4)``, and with ``U = (S - B*E) / (A - B + P)``
a pressed thread gets ``G + 2U`` and a plain thread ``G + U``. Every division
rounds down. The new caps appear in the fourth cycle after the end of the
interval. After a change of ``s_active`` the threads that stay active keep
their classes of the last interval, a joining thread is plain, and the caps
are worked out again for the new set. After reset every active thread is
plain.

Let ``F`` be the longest time an LQ entry stays allocated, from the dispatch
cycle to the cycle in which its entry is freed by commit or flush. The LSU
assumes that ``F`` is finite, which means that the core commits or flushes
every load and the L2 answers every request. An active thread that is held
for lack of LQ entries is ready for them again within ``2F + 8`` cycles.
Counting starts at the later of the first held cycle and the last cycle in
which a thread joined ``s_active``. The bound holds for the following
reasons:

- The guarantees are reserved in every cycle. No thread takes an entry above
  its own ``G`` when that would leave fewer free entries than the other active
  threads lack. Once no thread has joined for ``F`` cycles, a thread with at
  most ``G - 4`` entries is held neither by the pool nor by its cap, which is
  at least ``G``.
- A thread with more than ``G - 4`` entries is held by its cap only until its
  own entries drain, and those are freed within ``F``.
- Every entry allocated before the hold is freed within ``F``. A bank that
  entries allocated later have filled stops dispatch for every thread, so it
  drains within a second ``F``. The 8 cycles cover the two cycles in which a
  free reaches the counts, the registered ready and the four cycles in which
  a joining thread gets its first cap.
- The interval, ``THREADS`` and ``LQ_ENTRIES`` enter only through ``G``. A cap
  change at the end of an interval never moves a cap below ``G`` and never
  revokes an entry.
- A thread that joins ``s_active`` holds no entry, but its guarantee can be
  taken by other threads until their entries above ``G`` drain, so the count
  starts again at a join.

The wait for an LQ entry that the fairness tests report is counted at the
core. It runs from the first cycle in which a thread has a group to dispatch
and ``m_disp_ready`` is low to the cycle in which that thread's next group is
dispatched, so it includes the cycles lost to other threads at the shared
dispatch port. Those tests dispatch no store, so the LQ is the only reason
for a low ready.

Load issue
~~~~~~~~~~

============== ============== ===== ==============================================
port           width          dir   meaning
============== ============== ===== ==============================================
s_ld_valid     2              in    issue on pipe p
s_ld_lq_id     2*LQ_ID_W      in    the load's LQ ID
s_ld_base      2*XLEN         in    rs1, driven from a core flop
s_ld_offset    2*OFF_W        in    12-bit signed immediate
m_ld_ready     2              out   pipe p takes an issue this cycle
============== ============== ===== ==============================================

LOAD and LR use these ports. The core issues on pipe ``p`` in a cycle only
when ``m_ld_ready[p]`` is 1 in that cycle. The LSU needs no other field: the
thread, ROB ID, size and sign come from dispatch. Outside reset,
``m_ld_ready[p]`` is 0 only in a cycle in which one of the LSU's own replays
enters pipe ``p`` or a tag repair reads the load copies (see Error
protection). Either or both readies can be 0 in such a cycle, because two
replays can enter together, the replay of a misaligned load takes both
pipes, and a tag repair read closes both. Ready stays 1 while a fill or a
tag repair writes the data banks or the tags, and the loads that meet those
writes are given under Ordering where requests meet.

Store address and store data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ============== ===== ==============================================
port           width          dir   meaning
============== ============== ===== ==============================================
s_sta_valid    1              in    store-address issue
s_sta_sq_id    SQ_ID_W        in
s_sta_base     XLEN           in
s_sta_offset   OFF_W          in
m_sta_ready    1              out
s_std_valid    1              in    store-data issue
s_std_sq_id    SQ_ID_W        in
s_std_data     XLEN           in    rs2, right-aligned
m_std_ready    1              out
============== ============== ===== ==============================================

STORE, SC and AMO use both ports, in either order. The two ports are
independent. An issue is taken when valid and ready are both 1.

Load results, wakeup and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================ ============== ===== ===============================================
port             width          dir   meaning
================ ============== ===== ===============================================
m_ldres_valid    2              out   a result on port p
m_ldres_tid      2*TID_W        out
m_ldres_rob      2*ROB_W        out
m_ldres_data     2*XLEN         out   value written to rd
m_ldres_exc      2              out   the micro-op raised an exception
m_ldres_cause    2*EXC_W        out   mcause code
m_ldres_tval     2*XLEN         out   faulting virtual address
m_wake_valid     2              out   speculative wakeup
m_wake_tid       2*TID_W        out
m_wake_rob       2*ROB_W        out
m_replay_valid   2              out   the woken load returns no result
m_replay_tid     2*TID_W        out
m_replay_rob     2*ROB_W        out
================ ============== ===== ===============================================

A load issued on pipe ``p`` in cycle ``t`` that hits the L1D or takes all its
bytes from an older store of its thread, and need not wait for a store (see
Ordering where requests meet), returns its result on port ``p`` in cycle
``t+4``. Every load that enters a pipe, from the core or from the
LSU's own replay, gives a wakeup in cycle ``t+2`` on its pipe's port, and
either a result or a replay in cycle ``t+4``. A load that replays stays in
the LQ and is issued again by the LSU when its wait ends, on either pipe.
Every load returns
exactly one result or exception.

AMO, SC and MMIO-load results, which have no wakeup, appear on either port in
a cycle in which that port carries no pipe result. The core wakes their
dependents in the result cycle.

Store completion
~~~~~~~~~~~~~~~~

================ ============== ===== ===============================================
port             width          dir   meaning
================ ============== ===== ===============================================
m_stdone_valid   1              out   a STORE has completed
m_stdone_tid     TID_W          out
m_stdone_rob     ROB_W          out
m_stdone_exc     1              out   the STORE raised an exception
m_stdone_cause   EXC_W          out
m_stdone_tval    XLEN           out
================ ============== ===== ===============================================

A STORE completes when its address has been translated (both parts of a
misaligned store) and its data has been written, or as soon as its
translation raises an exception. Each STORE completes exactly once.

Commit and flush
~~~~~~~~~~~~~~~~

==================== ================ ===== ===========================================
port                 width            dir   meaning
==================== ================ ===== ===========================================
s_commit_valid       1                in    a commit group
s_commit_tid         TID_W            in
s_commit_lq_valid    4                in    retiring micro-ops that hold LQ entries
s_commit_lq_id       4*LQ_ID_W        in
s_commit_sq_count    DISP_CNT_W       in    retiring micro-ops that hold SQ entries
s_flush_valid        1                in    a flush
s_flush_tid          TID_W            in
s_flush_rob          ROB_W            in    first ROB ID killed
==================== ================ ===== ===========================================

A commit group retires up to four micro-ops of one thread in program order.
A LOAD or LR commits after its result, a STORE after its completion, an AMO
or SC after its result, and a FENCE when it is the thread's oldest micro-op.
Bit ``i`` of ``s_commit_lq_valid`` qualifies element ``i`` of
``s_commit_lq_id``, and which elements carry the group's LQ micro-ops is
free. The SQ entries of the group are the thread's oldest uncommitted ones.
An AMO or SC gives its SQ entry back once it has written the L1D or failed,
before its commit, and the core still counts it in ``s_commit_sq_count``.

A flush kills every micro-op of the thread whose ROB ID is younger than or
equal to ``s_flush_rob``: its loads in the pipes and the LQ, and its
uncommitted SQ entries. It never touches a committed store, which still
drains, nor an AMO, SC or MMIO read that has started. The core issues no
further micro-op for the flushed ROB IDs, and the LSU returns no result,
replay or completion for them from the cycle after the flush. A flush and a
dispatch of the same thread may not be in the same cycle.

Squash requests
~~~~~~~~~~~~~~~

================ ============== ===== ===============================================
port             width          dir   meaning
================ ============== ===== ===============================================
m_squash_valid   T              out   a squash request is pending for thread t
m_squash_rob     T*ROB_W        out   the oldest load to squash
================ ============== ===== ===============================================

The LSU raises a squash request when a load of the thread that has already
returned its result may have read a value that TSO forbids:

- Store-address check. A store's address is found to overlap a younger load
  of the same thread that took its data from the cache or from a store older
  than this one.
- Snoop check. A probe invalidation or downgrade, an eviction, or an L1D write
  by another thread (a drain, an AMO or an SC) hits a line that the load has
  read, and the thread has an older load that has not yet performed.

An AMO, an SC or an MMIO load counts as a load that has not performed until
its result is returned on a load result port.

The request is a level. An older squash replaces a pending one, a younger
one is absorbed by it. The request is raised no later than the cycle in which
the LSU returns the result of any load of the thread that is older than the
squashed load. While ``m_squash_valid[t]`` is 1, the core commits no micro-op
of thread ``t`` whose ROB ID is younger than or equal to ``m_squash_rob[t]``.
The core answers with a flush of the thread at or before that ROB ID, which
clears the request in the cycle after the flush. The squashed loads are then
dispatched again by the core.

Non-speculative turn
~~~~~~~~~~~~~~~~~~~~

================ ============== ===== ===============================================
port             width          dir   meaning
================ ============== ===== ===============================================
s_turn_valid     T              in    the thread's oldest micro-op will commit
s_turn_rob       T*ROB_W        in    its ROB ID
m_started_valid  1              out   an AMO, SC or MMIO read has started
m_started_tid    TID_W          out
m_started_rob    ROB_W          out
================ ============== ===== ===============================================

AMOs, SCs and MMIO loads are performed only at their non-speculative turn.
The core drives ``s_turn_valid[t]`` with the ROB ID of the thread's oldest
uncommitted micro-op whenever that micro-op has no older micro-op that can
still flush it. The LSU starts an AMO, SC or MMIO load when its ROB ID is the
turn and every older store of its thread has drained, and it reports
``m_started`` in that cycle or later. From the cycle of ``m_started`` on, the
core must commit the micro-op once its result arrives, and a flush of the
thread at that ROB ID is a protocol error. So no AMO, SC or MMIO read is ever
performed twice.

Translation context and control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================== ================ ===== ===========================================
port                 width            dir   meaning
==================== ================ ===== ===========================================
s_satp_mode          T*SATP_MODE_W    in    BARE, SV39 or SV48
s_satp_asid          T*ASID_W         in
s_satp_ppn           T*PPN_W          in    root table, passed to the walker
s_priv               T*PRIV_W         in    U, S or M
s_sum                T                in    mstatus.SUM
s_mxr                T                in    mstatus.MXR
s_sfence_valid       1                in    SFENCE.VMA
s_sfence_tid         TID_W            in
s_sfence_asid        ASID_W           in
s_sfence_vaddr       XLEN             in
s_sfence_all_asid    1                in    rs2 = x0
s_sfence_all_addr    1                in    rs1 = x0
s_active             T                in    thread is active
m_st_error           T                out   sticky store error
==================== ================ ===== ===========================================

The context of a thread changes only when the thread has no micro-op in
flight. The core gives SFENCE.VMA at its commit, once the thread's older
memory micro-ops have completed and its older stores have drained, and
flushes the thread's younger micro-ops with it, because an access that
translated before the fence keeps its translation. An SFENCE.VMA removes the
matching translations in the cycle after it is given. A walk of that thread
that is in flight then, or whose response arrives in that cycle, fills no
entry, and the loads that wait for it are woken and translate again. A walk
must observe every store written to the L1D before its request.

A thread leaves ``s_active`` only after the core has flushed all its
micro-ops. Its committed stores still drain. It joins ``s_active`` with no
micro-op in flight.

The SQ is split into one partition per active thread. One active thread has
the whole queue, two have a half each (the lower thread takes the lower half),
and three or four have a quarter each, where thread ``t`` takes quarter ``t``.
An inactive thread has no partition. When the active set changes, the
partitions move only once every thread whose partition moves, active or not,
holds no SQ entry and no LQ entry. Until then those threads see
``m_disp_ready`` low, and the other threads keep dispatching. The LQ entries
count because a load keeps the SQ position that it was given at dispatch.

We take ``E`` as the latest of these cycles:

- the cycle in which ``s_active`` changes,
- the cycle in which the last entry of a moving partition leaves the SQ (a
  cached store in the cycle in which it is reported on the store-visibility
  trace port, an uncached store in the cycle of its write response),
- the cycle in which the last LQ entry of a thread whose partition moves is
  freed by commit or flush.

Every active thread that the change holds has ``m_disp_ready`` at 1 again by
cycle ``E + 7``, so ready stays low for at most 6 cycles after ``E``, for
every value of the parameters. The LQ path sets this figure. A freed entry
reaches the allocation counts in the fourth cycle after its commit, the new
ranges are registered in that cycle, the SQ pointers restart at the new bases
in the next, and ready is worked out in the cycle after that and registered.
An entry that leaves the SQ reaches the pointers in the next cycle, three
cycles earlier. A joining thread also waits for its first LQ cap, which
arrives in the fourth cycle after the change, so it is ready by cycle
``E + 5`` on that account. The bound does not cover a thread that is held for
LQ entries or SQ room of its own, as given in LQ shares and the allocation
bound.

Before the partitions are empty, ready can stay low for much longer, and that
wait has no fixed bound. It lasts as long as any of these remain:

- committed stores of a moving partition that still drain to lines that miss,
  including those of a thread that has just left ``s_active``,
- a store that waits behind an AMO holding its line locked,
- loads of a moving thread that wait on misses, because their LQ entries are
  freed only at commit or flush.

These depend on the L2 latency and on when the core commits.

Translation
~~~~~~~~~~~

In M mode, and in BARE mode, the physical address is the virtual address. An
address with a bit set above ``PA_W - 1`` then raises an access fault. In
SV39 and SV48 an address that is not sign-extended from bit 38 or bit 47
raises a page fault. A translation grants a load when R is set, or X with
MXR. It grants a store, AMO or SC when W is set. A U page is refused to S
mode unless SUM is set, and an S page is refused to U mode. A clear A bit,
or a clear D bit for a store, AMO or SC, raises a page fault. A walker
response with ``fault`` raises a page fault and one with ``error`` an access
fault. Such a response leaves a faulting entry for the page in the DTLB, and
every access of the thread to that page takes the same exception, without a
new walk, until an SFENCE.VMA removes the entry or the entry is replaced. The
LSU never sets A or D.

When the page tables change without an SFENCE.VMA, an access may use the old
or the new translation of its page. A fill removes every translation of its
thread whose page overlaps the filled page and whose ASID is the fill's, or
where either page is global. After a walk has filled a page, no access of the
thread to that page uses such an older translation.

Walker port
-----------

=================== ================ ===== ===========================================
port                width            dir   meaning
=================== ================ ===== ===========================================
m_walk_valid        1                out   walk request
m_walk_id           WALK_ID_W        out
m_walk_tid          TID_W            out
m_walk_vpn          VPN_W            out   VA[47:12]
m_walk_mode         SATP_MODE_W      out
m_walk_asid         ASID_W           out
m_walk_root         PPN_W            out   root table PPN
s_walk_ready        1                in
s_walkres_valid     1                in    walk response
s_walkres_id        WALK_ID_W        in
s_walkres_ppn       PPN_W            in    leaf PPN
s_walkres_size      PGSZ_W           in    4K, 2M or 1G
s_walkres_perm      PERM_W           in    {D, A, G, U, X, W, R}
s_walkres_fault     1                in    page fault
s_walkres_error     1                in    access fault
=================== ================ ===== ===========================================

A request is taken when valid and ready are both 1. At most four walks are
outstanding, with distinct IDs. Responses come in any order, at most one per
cycle, and are always taken. A 512 GiB Sv48 leaf is returned as the 1 GiB
page that holds the address. The LSU merges misses to the same page of one
thread into one walk.

L2 channels
-----------

Request channel
~~~~~~~~~~~~~~~

=================== ================ ===== ===========================================
port                width            dir   meaning
=================== ================ ===== ===========================================
m_l2req_valid       1                out   a beat
m_l2req_op          L2REQ_W          out   message
m_l2req_id          L2_ID_W          out
m_l2req_addr        PA_W             out   line address, or byte address (uncached)
m_l2req_size        SIZE_W           out   uncached access size
m_l2req_mask        MASK_W           out   uncached write byte lanes
m_l2req_data        BEAT_W           out
m_l2req_beat        1                out   beat number
m_l2req_last        1                out   last beat of the message
m_l2req_poison      1                out   the beat holds a lost half (PUTM, PROBE_ACK_DATA)
s_l2req_credit      2                in    one credit of class c returned
=================== ================ ===== ===========================================

============== ====== ===== ==================================================
message        class  beats ID
============== ====== ===== ==================================================
GETS           REQ    1     MSHR
GETM           REQ    1     MSHR
PUTM           REQ    2     writeback entry
UC_RD          REQ    1     zero
UC_WR          REQ    1     one
PROBE_ACK      ACK    1     zero
PROBE_ACK_DATA ACK    2     zero
GRANT_ACK      ACK    1     MSHR
============== ====== ===== ==================================================

A message uses one credit of its class when its first beat is sent. The LSU
holds no credit after reset, and the L2 returns its initial credits by
pulses. At most one uncached read and one uncached write are outstanding.
The beats of a two-beat message are sent in consecutive cycles,
beat 0 (bytes 0 to 31 of the line) first. An uncached write carries its data
in the byte lanes of bits [63:0] named by ``m_l2req_mask``, at the 8-byte word
of ``m_l2req_addr``. GETM is always answered with data, also for a line that
the L1D holds shared.

``m_l2req_poison`` is 1 on a beat of a PUTM or PROBE_ACK_DATA when a half of
that beat (halves 0 to 7 in beat 0, 8 to 15 in beat 1) is uncorrectable or
poisoned, and 0 on every other beat and message. The data of such a half is
not defined. The L2 keeps the flag with the line, and while it is kept it
answers a GETS or GETM of the line with a GRANT with error. When the L2
drops the flag is its own matter.

Response channel
~~~~~~~~~~~~~~~~

=================== ================ ===== ===========================================
port                width            dir   meaning
=================== ================ ===== ===========================================
s_l2rsp_valid       1                in    a beat
s_l2rsp_op          L2RSP_W          in    GRANT, PUT_ACK, UC_RD or UC_WR
s_l2rsp_id          L2_ID_W          in
s_l2rsp_state       1                in    GRANT_SHARED or GRANT_UNIQUE
s_l2rsp_data        BEAT_W           in
s_l2rsp_beat        1                in
s_l2rsp_error       1                in
=================== ================ ===== ===========================================

Responses need no credit and are always taken. A GRANT has two beats in
order, and they come in consecutive cycles, so no other response and no
idle cycle falls between them.

The LSU sends exactly one GRANT_ACK for every GRANT, an erroneous one
included. When the last GRANT beat is taken in cycle L, the fill writes the
tag in cycle L+2 and GRANT_ACK is sent in cycle L+3, so the line is installed
before the L2 may probe it. GRANT_ACK goes ahead of every message that has
not started, and the L2 has reserved an ACK credit for it. When cycle L+3
carries the second beat of a PROBE_ACK_DATA or PUTM, GRANT_ACK is sent in
cycle L+4 instead. It is never sent before L+3 or after L+4.

The MSHR is free from cycle L+1 and can send its next GETS or GETM from cycle
L+2, before this GRANT_ACK. The last beat of the next GRANT to that MSHR is
then taken in cycle L+3 at the earliest, and its GRANT_ACK is queued in L+4
at the earliest, after the earlier one has left the queue.

A GRANT with ``error`` installs
nothing. For a load miss the waiting loads return an access fault. For an
ownership request of a committed store, the store's write is dropped and the
thread's sticky store error is set. An uncached read response with error
gives the MMIO load an access fault, and an uncached write response with
error sets the sticky store error. UC_RD returns the read data in bits
[63:0] of beat 0, aligned as in memory.

Probe channel
~~~~~~~~~~~~~

=================== ================ ===== ===========================================
port                width            dir   meaning
=================== ================ ===== ===========================================
s_l2prb_valid       1                in    a probe
s_l2prb_addr        PA_W             in    line address
s_l2prb_op          1                in    PROBE_TO_I or PROBE_TO_S
m_l2prb_credit      1                out   one probe credit returned
=================== ================ ===== ===========================================

The L2 starts with PROBE_CREDITS (2) probe credits and sends a probe only
with a credit. The L2 sends no probe for a line from a GRANT of that line
through the cycle of the LSU's GRANT_ACK. A probe of the line can come from
the cycle after the GRANT_ACK. The LSU answers every probe with
PROBE_ACK_DATA when its copy is modified and with PROBE_ACK otherwise, in
the order the probes arrived. The rules of the races between probes, misses
and writebacks are in the protocol note, and they are part of this
specification.

The L2 is inclusive of the L1D. Before another core writes a line, the L2
probes it to I. The LSU's PUTM carries the line's final data, and the L2
acknowledges it with PUT_ACK.

Registers
---------

=================== ================ ===== ===========================================
port                width            dir   meaning
=================== ================ ===== ===========================================
s_csr_valid         1                in    register access
s_csr_write         1                in
s_csr_addr          CSR_ADDR_W       in    byte address of a 64-bit register
s_csr_wdata         64               in
m_csr_ready         1                out   the access is taken this cycle
m_csr_rvalid        1                out   read data valid
m_csr_rdata         64               out
m_ras_irq           2                out   error interrupt and fatal error, given under Error protection
=================== ================ ===== ===========================================

An access is taken when valid and ready are both 1. Read data follows in the
next cycle with ``m_csr_rvalid``. A write takes effect in the cycle after it
is taken. Unused addresses read as zero and ignore writes. In a W1C field a
written 1 clears the bit, and a WC register is cleared by any write. A
store error that sets a thread's ST_ERROR bit in the cycle in which a write
clearing that bit takes effect is applied after the clear, so the bit stays
set.

=========== ================ ====== ================================================
offset      name             access meaning
=========== ================ ====== ================================================
0x00        ID               RO     block identifier 0x4C56_4C53 ("LVLS") in bits [31:0], THREADS in [35:32]
0x08        STATUS           RO     active threads [3:0], parts the SQ is split into [6:4] (1, 2 or 4)
0x10        MMIO0_BASE       RW     physical base of MMIO region 0
0x18        MMIO0_MASK       RW     compare mask of region 0, 0 disables it
0x20        MMIO1_BASE       RW     region 1
0x28        MMIO1_MASK       RW
0x30        SHARE_THRESH     RW     miss-wait cycles per interval above which a thread is miss-bound (reset 256)
0x38        MDP_INTERVAL     RW     cycles between predictor clears (reset 65,536)
0x40        ST_ERROR         W1C    sticky store error, bit per thread
0x48        LQ_CAP           RO     LQ cap per thread, 8 bits each
0x50        LQ_COUNT         RO     LQ occupancy per thread, 8 bits each
0x58        PF_CTRL          RW     prefetch control, given under Prefetch
0x60        RAS_STATUS       W1C    first L1D error since cleared, given under Error protection
0x68        RAS_CTRL         RW     error interrupt enable per kind (reset 0x3C)
0x70        RAS_INJECT       RW     one-shot bit flip in the next fill
0x80        PERF_LOADS       RO     results of the two load pipes (LOAD and LR, exceptions included), not those of AMOs, SCs or uncached reads
0x88        PERF_STORES      RO     stores made visible
0x90        PERF_REPLAYS     RO     load replays
0x98        PERF_SQUASHES    RO     squash requests raised
0xA0        PERF_FILLS       RO     lines filled, prefetched lines included
0xA8        PERF_PROBES      RO     probes taken
0xB0        PERF_PF_GETS     RO     prefetch GETS requests sent
0xB8        PERF_PF_USEFUL   RO     useful prefetches, given under Prefetch
0xC0        RAS_CE_COUNT     WC     corrected L1D errors, 16 bits, saturating
0xC8        RAS_UE_COUNT     WC     uncorrectable L1D errors, 16 bits, saturating
=========== ================ ====== ================================================

A physical address is MMIO in region ``r`` when ``MMIOr_MASK`` is nonzero and
``(PA & MASK) == (BASE & MASK)``. An MMIO load is performed at its turn as one
uncached read of its size. An MMIO store is performed after commit, in
program order, as one uncached write, and the thread's next store waits for
its response. MMIO accesses are never cached, forwarded from or to, or
merged. An AMO, LR or SC to MMIO space raises an access fault, and so does a
misaligned load or store that crosses an 8-byte boundary in MMIO space,
because it cannot be one uncached access. A misaligned MMIO access inside one
8-byte word is one uncached access of its size at its byte address.

Prefetch
--------

Each thread has a prefetcher that brings lines into the L1D ahead of its
loads, by stride and by next line. A prefetch sends one GETS through an MSHR
like a load miss. It never returns data to the core, never enters the LQ or
SQ, never sets a reservation, never raises an exception and never sets
ST_ERROR, so no load value and no ordering rule depends on it. Like any
miss, it can evict a clean line, and that eviction is a snoop event. After
reset every thread's prefetcher is off, and the block behaves as without
one.

PF_CTRL holds one byte per thread and the MSHR reserve:

============== ====== ======================= ============================================
bits           name   reset                   meaning
============== ====== ======================= ============================================
8t             STRIDE 0                       stride prefetch of thread t on
8t+1           NEXT   0                       next-line prefetch of thread t on
8t+7 to 8t+4   DIST   8                       distance D, 1 to 15; a write of 0 is taken as 1
35 to 32       RSV    MSHR_ENTRIES / 4        MSHRs kept for demand misses
============== ====== ======================= ============================================

Bits 8t+3 and 8t+2 read as zero. The bytes of threads at or above THREADS
read as zero and ignore writes. A write of RSV above ``MSHR_ENTRIES - 1`` is
taken as ``MSHR_ENTRIES - 1``. A write to PF_CTRL that changes the byte of
thread t clears thread t's stride table and request queue, and so does a fall
of ``s_active[t]``. A write to any MMIOr_BASE or MMIOr_MASK register clears
every thread's request queue and cancels a prefetch that the miss pipe has
taken and not yet given an MSHR. For a write taken in cycle ``w``, it removes
the targets of every training pass that ended (the load's result or replay
on its port) in cycle ``w-3`` or earlier. A target of a later pass is queued
after the write and checked against the new registers. A stride table is
not cleared by such a write.

Training
~~~~~~~~

A load trains its thread's prefetcher on the first of its passes through a
load pipe that either returns its result without an exception (from the
L1D, the SQ or both) or leaves it waiting for a line fill (a miss that took
or joined an MSHR, or that found every MSHR busy). No later pass of the load
trains. An LR, SC, AMO, MMIO load or faulting load never trains, and a load
that is flushed in the pipe does not train in that pass. A misaligned load
trains once, in its paired pass, with the address and translation of its
first part. Each pipe gives at most one training record per cycle, with the
load's PC hash (``s_disp_pch`` at dispatch), its virtual address ``va``, the
physical page of its first part, the page size of its translation (4 KiB for
Bare) and whether the pass allocated a new MSHR. When both pipes' records in
one cycle address the same table entry of one thread, pipe 0's is applied
and pipe 1's is dropped whole.

Each thread has a stride table of 8 entries, indexed by PC hash bits [2:0]
and tagged with bits [7:3]. An entry holds the last address ``last``, a
signed stride ``s`` (0 after allocation), a confidence ``c`` from 0 to 3 and
the last line it requested (none after allocation). A record whose entry is
invalid or has another tag allocates it with ``last = va``, ``s = 0`` and
``c = 0``, and makes no stride request. Otherwise, with
``d = va - last`` over all 64 bits:

============================================ ============================================
case                                         update
============================================ ============================================
d = 0                                        nothing changes
abs(d) >= 4096                               c = 0, last = va
s != 0 and d = k * s for k = 1, 2, 3 or 4    c = min(c + 1, 3), last = va; a match
any other d                                  c = c - 1 if c > 0, else s = d; last = va
============================================ ============================================

Requests
~~~~~~~~

A match that leaves ``c >= 2`` gives a stride target when the thread's
STRIDE is on. For ``abs(s) >= 64`` the target line is the line of
``va + D * s``. For a smaller stride it is the line of ``va`` plus ``D`` lines
in the direction of ``s``. A target line equal to the entry's last requested
line is dropped. Otherwise it becomes the entry's last requested line,
whether or not a later check drops it.

With NEXT on, a record whose pass allocated a new MSHR gives the next-line
target, the line of ``va`` plus one. It does not use the table. A record
gives at most one target. A stride target wins over a next-line target, also
when it is dropped because it equals the last requested line.

A target is dropped unless its virtual address lies in the page of ``va``,
with the page size of the record (4 KiB, 2 MiB or 1 GiB). Its physical line
is then the record's physical page with the target's page offset, so no
translation is needed. A target line of which any byte is MMIO under the
current registers is dropped.

Each thread has a request queue of four lines. It takes at most one target
per cycle, pipe 0's first, and drops pipe 1's target of the same thread in
that cycle. It drops a target when it is full or already holds the line. An
arbiter takes the threads' queue heads in round-robin order, one per cycle,
and offers it to the miss pipe. A thread's requests leave its queue in order.

Issue and drops
~~~~~~~~~~~~~~~

The miss pipe takes a prefetch only in a cycle in which none of its other
requesters uses it, and serves it in the third tag copy after every other
reader. A prefetch never waits there, and it never delays a load miss in LS1
or a drain in D1: it takes the cycle's MSHR allocation only when neither of
them allocates. It is dropped when any of these holds:

- the line is present in the L1D, has an MSHR, is in the fill pipeline or is
  in the writeback buffer;
- the victim way is dirty (M), locked, reserved for a fill or holds an LR
  reservation of any thread, or the set has no victim way;
- at most RSV MSHRs are free;
- a load, a committed store, an AMO or an SC waits for an MSHR;
- fewer than two writeback entries are free;
- fewer than two REQ credits are left once every request that has an MSHR
  and waits to be sent has taken one;
- the request channel cannot send its GETS in the cycle in which it would
  take the MSHR;
- any byte of the line is MMIO under the current registers;
- the cancel of an MMIO register write reaches it.

Otherwise the prefetch takes an MSHR, evicts its clean victim like any miss,
and sends GETS in the same cycle. The MSHR is marked as a prefetch.

A load miss of any thread to the line of a marked MSHR joins it as a
secondary miss and clears the mark. A load that finds the line in the fill
pipeline after the last GRANT beat has not joined: it waits for the install
like any load there, and the mark stays. A load that joins in the cycle of
the last GRANT beat has also joined after the GRANT ended. A store, AMO or
SC that needs ownership of the line meets it as it meets any MSHR whose GETS
is outstanding, and the mark stays. A probe meets it as any MSHR with no
waiter. When the GRANT of a marked MSHR arrives, the line is installed with
its prefetched bit set, or without it when a load joined in the cycle of the
last beat, and its fill wakes whatever waits on the line, as every fill does
(a store, AMO or SC that met the MSHR). A GRANT with error on a marked MSHR
installs nothing and reports nothing, and a waiting store, AMO or SC asks
for the line again. Once a load has joined, the MSHR is an ordinary load
miss, and a GRANT error gives the joined loads an access fault. A load that
met the marked MSHR after the GRANT ended is woken without a fault when that
GRANT has an error, replays and takes the outcome of its own miss.

The prefetched bit of a line is cleared by the first load pass (a load or an
LR) that finds the line present in the L1D, by the eviction of the line and
by a probe to I.

PERF_PF_GETS counts each prefetch GETS sent on the request channel.
PERF_PF_USEFUL counts each clear of a prefetched bit by a load pass and each
clear of an MSHR's prefetch mark by a joining load. Two load passes that
find one prefetched line in one cycle count once.

Error protection
----------------

Every 32-bit half of the L1D data array carries seven check bits of a
(39,32) SECDED code, and every tag word carries one parity bit. A single-bit
data error is corrected wherever the half is read and never reaches a load
value. An uncorrectable data error is never returned silently. A tag error
never makes a line hit the wrong way or leave with a wrong address. The
checks cannot be turned off. Line state, PLRU bits, queues and the writeback
buffer are flops and are not protected. Since no data or tag word is read
before a fill or a store has written it, reset behaves as without the
protection.

A half is numbered by address bits [5:2] of its bytes, so half ``h`` holds
bytes ``4h`` to ``4h+3`` of the line and belongs to bank ``h/2``. Beat 0 of
a line carries halves 0 to 7 and beat 1 halves 8 to 15. The copies of the
tag are load copy 0 (read by load pipe 0), load copy 1 (load pipe 1) and the
third copy (drain, probe and miss pipes).

Data code
~~~~~~~~~

A half is stored as a 39-bit word. Bits [31:0] hold the data ``d`` and bits
[38:32] the check bits ``c[6:0]``. The code is a Hsiao code: check bit ``j``
is the XOR of the data bits selected by mask ``M[j]`` below, so
``c[j] = ^(d & M[j])``.

===== ============ ==========
bit   mask M[j]    data bits
===== ============ ==========
c[0]  0x0894965B   13
c[1]  0x11292AAD   13
c[2]  0x224E4D36   14
c[3]  0x447071C7   14
c[4]  0x878381F8   14
c[5]  0xF803FE00   14
c[6]  0xFFFC0000   14
===== ============ ==========

Read by column, data bit ``i`` has the 7-bit column ``H[i]`` whose bit ``j``
is bit ``i`` of ``M[j]``. The columns are the 35 values of weight three
less 0x07, 0x38 and 0x43, in increasing order:

======= ==================================================
bits    columns H[i], hexadecimal
======= ==================================================
0-7     0B 0D 0E 13 15 16 19 1A
8-15    1C 23 25 26 29 2A 2C 31
16-23   32 34 45 46 49 4A 4C 51
24-31   52 54 58 61 62 64 68 70
======= ==================================================

Check bit ``j`` has the column ``1 << j``. The syndrome of a stored word is
``s = c XOR encode(d)``, and it classifies the half:

=================================== ================= =====================================
syndrome                            class             data used
=================================== ================= =====================================
0                                   clean             ``d``
``H[i]`` for some data bit i        corrected         ``d`` with bit i inverted
``1 << j`` for some check bit j     corrected         ``d``
0x7F                                poisoned          none
any other value                     uncorrectable     none
=================================== ================= =====================================

A poisoned half stores ``encode(d) XOR 0x7F``, so its syndrome is 0x7F
whatever the data. No single or double error of a clean word gives 0x7F,
and one more flipped bit in a poisoned half gives a syndrome of weight 4 or
6, which reads as uncorrectable. In this section "uncorrectable" never
includes poisoned. A half is lost when it is poisoned, or uncorrectable in a
line in M, because its data then exists nowhere else.

Every write of a half writes all 39 bits. A fill, a store write that covers
the whole half, an SC, an AMO and a scrub write ``encode(d)``. A store write
that covers part of a poisoned half, or of an uncorrectable half of a line in
M, writes the merged data poisoned. A whole-half store or SC therefore
clears the poison and a partial store keeps it. Aligned 4-byte and 8-byte
stores still write without a read.

Tag parity
~~~~~~~~~~

The tag word of a way is 45 bits. Bits [43:0] hold the tag (PA[55:12]) and
bit 44 holds ``P = ^tag[43:0]``, so that the 45 bits have even parity. The
fill and the tag repair write ``P`` with the tag in all three copies. A
copy of a way has bad parity when its 45 bits have odd parity. Parity is
checked only in ways whose state is not I, because the tag words of invalid
ways are not written after reset.

Readers of a half
~~~~~~~~~~~~~~~~~

Every read of a half is decoded. A load pass reads the halves that hold a
byte of its access, of both parts for a misaligned pair, whether or not it
takes those bytes from a store. The drain reads the halves that its group
covers in part, an AMO reads the halves of its word, and the victim and
probe reads read the whole line. An SC and a whole-half store read nothing.
The line state in the table is the one the reader uses: the state read in
LS1 for a load or LR, and the state read under the line lock for the drain
pipe.

.. list-table::
   :header-rows: 1
   :widths: 16 20 24 20 20

   * - reader
     - corrected
     - uncorrectable, line in S or E
     - uncorrectable, line in M
     - poisoned
   * - load or LR that takes a byte of the half from the L1D
     - corrected data, result at t+4 with no replay, scrub requested
     - replay, recovery requested, waits for the end of a maintenance group
     - access fault, recovery requested
     - access fault
   * - load or LR that takes no byte of the half from the L1D
     - as above
     - completes normally, recovery requested
     - completes normally, recovery requested
     - completes normally
   * - drain merge (store group)
     - corrected data merged and written
     - group writes nothing, recovery requested, thread's drain waits for the end of a maintenance group and starts again at D0
     - merged data written poisoned
     - merged data written poisoned
   * - AMO
     - corrected data used and written
     - as the drain merge
     - access fault, nothing written, recovery requested
     - access fault, nothing written
   * - victim read
     - corrected data in the writeback buffer
     - (a victim read happens only for M)
     - beat sent with poison
     - beat sent with poison
   * - probe read (PROBE_TO_I)
     - corrected data sent
     - (a probe reads data only for M)
     - beat sent with poison
     - beat sent with poison
   * - probe read (PROBE_TO_S)
     - corrected data sent, scrub requested
     - (a probe reads data only for M)
     - beat sent with poison, recovery requested
     - beat sent with poison

A load's access fault is the load access fault (cause 5), precise, with the
faulting part's virtual address as tval, and the load writes nothing. A load
that takes no byte from the half in question returns its bytes normally,
whether they come from stores, from the other half of the bank word or from
another bank. An LR that faults or replays sets no reservation. An AMO's
access fault is the store/AMO access fault (cause 7) on the load result
port with the AMO's virtual address as tval, as for a GRANT error. A load
pass that finds a tag parity error in its copy (below) uses none of the data
it read and reports nothing about it.

A corrected half costs a load nothing, and the result still comes in cycle
``t+4``. The drain merge and the AMO write the half back with its corrected
data, so they request no scrub. A store group or AMO that stops for a
recovery has written nothing and is not visible. Its line is then
invalidated by the recovery, so it misses and fetches the line again, and a
GRANT error of that fetch is handled as given under Errors.

The beat of a PUTM or PROBE_ACK_DATA carries ``m_l2req_poison`` = 1 when
any of its eight halves read uncorrectable or poisoned. The data bits of
such a half in the beat are not defined, and the other halves carry their
corrected data. A writeback entry keeps the poison bit of each beat, so a
PROBE_ACK_DATA answered from the entry carries the same bits as its PUTM
would.

Line maintenance
~~~~~~~~~~~~~~~~

Scrubs and recoveries share one maintenance queue of two entries. An entry
holds ``{set, way, half, reader}``. The queue takes at most one request a
cycle, from load pipe 0, load pipe 1, the drain pipe and the probe pipe in
that order, and of several halves of one reader the lowest. A request is
dropped when the queue is full or already holds the same ``{set, way,
half}``, and so are the other requests of that cycle. A dropped request is
not lost, because the next reader of the half finds the error again.

The head entry runs through the drain pipe as a group with no stores. It
competes with the threads' drains and goes ahead of them once it has waited
64 cycles at the head of the queue. In D1 it looks up the third tag copy,
takes the line lock and reads the line state under the lock. It then reads
the half and acts on what it read, never on what the requesting reader saw,
because another thread's drain can turn an E line into M in between:

========================= ============================== ===========================
half read under the lock  line in S or E                 line in M
========================= ============================== ===========================
clean                     nothing                        nothing
corrected                 scrub                          scrub
uncorrectable             clean recovery                 dirty recovery
poisoned                  nothing                        nothing
========================= ============================== ===========================

- A scrub writes the corrected data back. It needs no ownership, changes no
  state, is no snoop event and is not reported on the store-visibility trace.
- A clean recovery invalidates the line as a probe to I would, with no
  message to the L2. It is a snoop event for the LQ and clears every LR
  reservation on the line. The next miss fetches the L2's copy.
- A dirty recovery writes the half poisoned with its data as read. The line
  stays M. This is not a snoop event.

An entry whose way is in state I, or reserved for a fill, ends without
action. A way is reserved for a fill from the cycle in which an MSHR
chooses it as its victim until that fill's last write. The upgrade of a
line in S keeps the line in its way and reserves nothing. A group waits in
D1 only while a lock on its own line is held. The entry holds no tag, so a group whose way has been refilled acts
on the new line, which is correct because it decides from its own read. An
entry that meets a locked line or a tag parity error in D1 stays at the head
and tries again, after the unlock or after the end of a tag repair. An entry
leaves the queue when its group ends, and that end is a wake event for every
load, store group and AMO that waits for the end of a maintenance group.

Tag checks and repair
~~~~~~~~~~~~~~~~~~~~~

Load pipe ``p`` checks in LS1 the parity of every valid way of the load's
set in load copy ``p``. When any such way has bad parity, the pass replays
whatever it hit, allocates no MSHR, requests the repair of that way and
waits for the end of a tag repair. A flipped tag can equal the tag of
another line of the set, so no hit in that set can be trusted. The check is
beside the tag compare, and the result of the pass at ``t+4`` is a replay.

The drain pipe (D1, store groups, SCs, AMOs and maintenance groups), the
probe pipe and the miss pipe check the third copy in the same way. A lookup
that finds bad parity in a valid way of its set does not act on that set:

- the drain pipe requests the repair and its group goes back to D0 and waits
  for the end of a tag repair;
- a probe requests the repair and waits for the end of a tag repair, and
  later probes wait behind it in order;
- the miss pipe requests the repair and neither allocates an MSHR nor
  chooses a victim in that set. A load or ownership request waits for the
  end of a tag repair, and a prefetch or a store-address ownership prefetch
  is dropped.

An ownership request of a store group or SC that finds every MSHR busy is
not queued in the miss pipe: the group waits for a freed MSHR and starts
again at D0, so its own D1 lookup reads the third copy first, and a tag
error found there is recorded with READER 2.

A load miss that finds a free MSHR in its own pass allocates it there, with
the victim chosen from its own load copy, and does not pass through the miss
pipe. The third copy is therefore read by the miss pipe only for loads that
wait for an MSHR, for ownership requests and for prefetches, and a flipped
third copy stays until one of these readers, a probe or a drain finds it.

The repair queue has two entries of ``{set, way, reader}``. It takes at most
one request a cycle, from load pipe 0, load pipe 1, the probe pipe, the drain
pipe and the miss pipe in that order, and of several ways of one reader the
lowest. It drops a request when it is full or already holds the same
``{set, way}``. A way in the repair queue is never chosen as a victim.

The head entry reads its way from all three copies in one cycle. It uses the
third copy's port after fill tag writes and probes, and both load copies,
whose pipes' ``m_ld_ready`` is 0 for that cycle. From the three words it
takes:

#. the bitwise majority of the three, when its parity is good;
#. otherwise the first copy with good parity, in the order load copy 0,
   load copy 1, third copy;
#. otherwise nothing, and the tag is lost.

A repaired tag is written with its parity into all three copies in a cycle
in which no fill writes a tag. Loads meet that cycle as they meet a fill's
tag write (see Ordering where requests meet), with the repaired way in place
of the fill's way and one difference: the repaired way of its own set holds
a valid line, so a load of that set replays when no other way holds its
line. ``m_ld_ready`` stays 1. The repair writes only while
its way is still valid. An entry whose way is in state I at the read or the
write ends without a write and reports nothing, and so does an entry whose
three copies all have good parity. A way that a probe invalidates in the
cycle of the repair's tag write counts as I at the write, so the repair
reports nothing, and the tag it writes lands in an invalid way, where
nothing reads it. A lost tag drops the line to I. On a line
in S or E this is a silent eviction, a snoop event that clears every LR
reservation on the line. On a line in M it is fatal: the data cannot leave
without its address and the L2 will serve its stale copy. The line is
dropped and the block raises the fatal error, after which software must
reset the block. The end of a repair, with or without a write, is a wake
event for everything that waits for the end of a tag repair.

Way retirement
~~~~~~~~~~~~~~

A stuck bit would make a repair or a recovery repeat on the same way for
ever. An error history therefore keeps the last four ``{set, way}`` pairs
that had an error of these kinds: a clean or dirty recovery, a partial store
that wrote an uncorrectable half of an M line poisoned, a tag repair with a
write, and a lost tag. The victim and probe reads do not use the history,
because their line leaves the way, and neither do corrected data errors,
because every read corrects a single stuck bit.

When such an error occurs, its own action (recovery, poison, repair or drop)
is taken first. Then:

- when its pair is not in the history, the pair is added as the newest entry
  and the oldest of four is removed;
- when its pair is in the history and no retirement is in progress, the
  entry is removed and the way is retired, unless seven ways of the set are
  already retired, in which case the error is fatal and nothing is retired;
- when its pair is in the history and a retirement is in progress, nothing
  changes, so the next error on the pair retires the way.

A retired way is evicted with the tag that the repair wrote, after a tag
error, or with the tag that the maintenance group or drain found in the third
copy, after a data error. A stuck bit in the third copy therefore never
gives the eviction its address. A line in M takes
a writeback entry and leaves with a PUTM, whose beats carry the poison of
its halves. A line in S or E is invalidated silently, and a line already in
I needs nothing. The eviction waits while a drain, an SC or an AMO holds
the lock of its line, as a probe does. The eviction of a clean recovery
runs under its own group's lock and does not wait, and neither does the drop
of a lost tag. Every eviction of a retirement also waits while an MSHR or a
fill holds the way, as the upgrade of a line in S does without choosing a
victim, so a GRANT is never installed in a disabled way. The eviction is a snoop event and clears every LR
reservation on the line, as every eviction does. The way's disable flop is
then set. A disabled way stays invalid, is never chosen as a victim and is
never checked for parity. One retirement is in progress at a time, from
the error to the disable flop. A set with seven retired ways still holds one
line.

Error registers
~~~~~~~~~~~~~~~

Each error below is one event. An event has a kind, a counter and a record.
An error that retires a way is recorded with kind WAY_RETIRED instead of its
own kind, and an error that is fatal with kind FATAL. Both count in the
counter of the error itself.

.. list-table::
   :header-rows: 1
   :widths: 5 15 64 16

   * - k
     - kind
     - event
     - counter
   * - 0
     - CORRECTED
     - a load pass, drain merge, AMO, victim read or probe read uses a corrected half
     - CE
   * - 1
     - REFETCHED
     - a clean recovery, or a lost tag on a line in S or E
     - UE
   * - 2
     - POISONED
     - a dirty recovery, a partial store into an uncorrectable half of an M line, or a victim or probe read of an uncorrectable half
     - UE
   * - 3
     - TAG_REPAIRED
     - a tag repair that writes
     - CE
   * - 4
     - WAY_RETIRED
     - an error of kind 1, 2 or 3 whose pair the history retires
     - that of the error
   * - 5
     - FATAL
     - a lost tag on a line in M, or an error that would retire an eighth way of its set
     - UE for a lost tag, else that of the error

Events are counted per half and per reader pass. Two loads that read the
same corrected half before its scrub give two CORRECTED events, one load
that reads two corrected halves gives two, and so do two loads on both pipes
that share one bank read. A poisoned half gives no event when it is read,
because it was counted when it was poisoned. A victim or probe read gives
one event per uncorrectable half.

RAS_STATUS holds the first event since its VALID bit was cleared:

============== ========== ======= ======================================================
bits           name       access  meaning
============== ========== ======= ======================================================
0              VALID      W1C     an event is recorded
1              OVERFLOW   W1C     an event came that was not recorded
13 to 8        PENDING    W1C     bit ``8+k``: an event of kind ``k`` came
18 to 16       KIND       RO      kind of the recorded event
23 to 20       READER     RO      reader that found the error
29 to 24       SET        RO      set
34 to 32       WAY        RO      way
39 to 36       HALF       RO      half, 0 for tag events
46 to 40       SYNDROME   RO      syndrome, 0 for tag events
50 to 48       COPIES     RO      tag copies with bad parity (bit 0 load copy 0, bit 1 load copy 1, bit 2 third copy), 0 for data events
============== ========== ======= ======================================================

Every other bit reads as zero. The reset value is zero. READER is 0 for load
pipe 0, 1 for load pipe 1, 2 for a store group or SC, 3 for an AMO, 4 for a
victim read, 5 for a probe, 6 for the miss pipe and 7 for a maintenance
group's own lookup. For an event of a maintenance group or a repair it is
the reader of the queue entry. SYNDROME is the one the reader decoded, and
for a recovery the one read under the lock. COPIES holds the copies whose
parity was bad when the repair read them.

An event sets PENDING bit ``8+k`` of its recorded kind. When VALID is 0 the
event is recorded in KIND to COPIES and VALID is set. When VALID is 1 the
record is kept and OVERFLOW is set. When several events come in one cycle,
the one recorded is the first by kind in the order FATAL, WAY_RETIRED,
POISONED, REFETCHED, TAG_REPAIRED, CORRECTED, then by lower READER, then by
lower half, and OVERFLOW is set for the others. An event in a cycle in
which a write clears a bit is applied after the clear. Clearing VALID
leaves KIND to COPIES unchanged until the next record.

RAS_CTRL enables the interrupt per kind:

============== ========== ======= ======================================================
bits           name       reset   meaning
============== ========== ======= ======================================================
5 to 0         ENABLE     0x3C    bit ``k``: PENDING of kind ``k`` raises ``m_ras_irq[0]``
============== ========== ======= ======================================================

CORRECTED and REFETCHED are off after reset and the other kinds on. Bit 5
(FATAL) always reads as 1 and ignores writes. The other bits read as zero.

========== ===== ===== ====================================================================
port       width dir   meaning
========== ===== ===== ====================================================================
m_ras_irq  2     out   bit 0 is 1 when ``PENDING & ENABLE`` is not zero, bit 1 is PENDING bit 13 (FATAL)
========== ===== ===== ====================================================================

Both bits are levels from flops and stay 1 until software clears the
PENDING bits. Bit 1 cannot be masked, and when it is 1 the block must be
reset.

RAS_CE_COUNT and RAS_UE_COUNT count the events of their column in bits
[15:0]. Each event adds one, several events in one cycle add together, and
a count stops at 0xFFFF. A write of any value clears the counter, and events
of the write's effect cycle are added after the clear. The upper bits read
as zero.

RAS_INJECT arms one flip of one or two bits in the next fill:

============== ========== ======= ======================================================
bits           name       reset   meaning
============== ========== ======= ======================================================
0              ARM        0       armed, cleared by the fill that takes the flip
1              TAG        0       0: data half, 1: tag word
5 to 2         HALF       0       half of the line (TAG = 0)
7 to 6         COPY       0       tag copy (TAG = 1): 0 load copy 0, 1 load copy 1, 2 third copy, 3 all three
13 to 8        BIT0       0       bit of the 39-bit data word or 45-bit tag word
21 to 16       BIT1       0       second bit
24             TWO        0       flip BIT1 as well
============== ========== ======= ======================================================

Every other bit reads as zero. A write sets every field, and a write with
ARM = 0 disarms. The flip mask has bit BIT0 set, and bit BIT1 when TWO is
1, so equal bits flip once. A bit number at or above the word width (39 or
45) flips nothing. The flip is taken by the first GRANT whose first beat is
taken in or after the cycle in which the arming write takes effect,
prefetches included, and ARM reads as 0 from the cycle after that beat. The
fill writes the chosen half, or the tag word of the chosen copy or copies,
with the mask XORed into the encoded word. Nothing checks the word at the
fill, and the next reader finds the error. A GRANT with error that takes the
flip installs nothing, so the flip is lost.

Event timing
~~~~~~~~~~~~

The events of a load pass issued in cycle ``t`` reach RAS_STATUS, the
counters and ``m_ras_irq`` in cycle ``t+6``, so a register read taken in
cycle ``t+6`` returns them. Events of loads issued in one cycle arrive
together, and those of an earlier load never arrive later than those of a
later one. The events of the drain, AMO, victim and probe reads and of
maintenance groups and repairs have no fixed cycle at the ports. When no
load, drain, probe or miss is in progress, a queued maintenance group or
repair ends within 16 cycles, and its events arrive within 4 cycles after
that.

Where errors meet other requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Error and a drain, AMO or SC holding the line lock: a maintenance group
  waits for the unlock and then decides from the state it reads under its
  own lock. A recovery requested on an E line that a drain then makes M is a
  dirty recovery.
- Error and a probe: a probe waits for a maintenance group's lock like any
  lock until the group has decided. The lock that a clean recovery keeps
  after its decision, until its eviction, does not hold probes, and the
  eviction then finds the state that the probe left. A probe that finds bad parity in the third copy waits for the end of
  a tag repair. A probe that invalidates a line before its maintenance group
  or repair runs makes that entry end without action.
- Error and a fill that chooses the way as its victim: a way in the repair
  queue or being retired is never chosen. A way in the maintenance queue can
  be chosen. A dirty victim then leaves with the poison of its halves, and
  the entry ends without action or acts on the new line.
- A second error on the same pair before the first is handled: the
  maintenance and repair queues drop it as a duplicate. After the first is
  handled, a new error on the pair follows Way retirement.
- Full maintenance or repair queue: the request is dropped. Every reader
  that waits does so for the end of any maintenance group or tag repair, so
  a dropped request never leaves it waiting for ever.
- Two readers of one half or way in one cycle: each reports its own events,
  and the queue takes the first request in its order.
- Thread flush: a flush removes no maintenance or repair request and no
  retirement. A load killed by the flush while it waits leaves its request
  to run. Whether a pass flushed in LS1 to LS3 reports its events is free.
- Register writes: a write to RAS_CTRL changes ``m_ras_irq`` from the cycle
  after it takes effect. A write to RAS_INJECT does not affect a fill whose
  first beat came before it took effect.

Reset clears both queues, the error history, the retirement in progress, all
512 disable flops and the armed injection. RAS_STATUS and both counters read
zero, RAS_CTRL reads 0x3C, RAS_INJECT reads zero and ``m_ras_irq`` is 0 in
the first cycle after reset. The arrays are not cleared, and nothing written
before reset is read after it.

Store-visibility trace
----------------------

=================== ================ ===== ===========================================
port                width            dir   meaning
=================== ================ ===== ===========================================
m_vis_valid         2                out   a store write became visible
m_vis_tid           2*TID_W          out
m_vis_addr          2*PA_W           out   8-byte aligned physical address
m_vis_mask          2*MASK_W         out   bytes written
m_vis_data          2*XLEN           out   data in memory lanes
=================== ================ ===== ===========================================

Every write of the L1D by a store, an AMO or a successful SC appears once, in
the cycle in which it becomes visible. Slot 0 is older than slot 1, and slot 1
carries a record only in a cycle in which slot 0 carries one. A store
of up to 8 aligned bytes is one record. A misaligned store is two records,
part 0 first. Several stores coalesced into one group still give one record
each, in program order. MMIO stores do not appear.

Ways and victims
----------------

The L1D has 64 sets of 8 ways, and a line lives in set ``PA[11:6]``. After
reset every way is invalid and every set's seven PLRU bits are 0. The bits
form a tree: bit 0 chooses between ways 0 to 3 (0) and ways 4 to 7 (1), bits
1 and 2 choose between the lower (0) and the upper (1) pair of ways 0 to 3
and of ways 4 to 7, and bits 3 to 6 choose the even (0) or the odd (1) way of
pairs 0 to 3 (ways 0 and 1 to ways 6 and 7). A load that reads a line from
the L1D, a store write and the install of a fill each set the three bits on
their way's path to point away from that way.

A miss chooses its victim when its MSHR is allocated, among the ways of the
set that it may take (not locked, not reserved for a fill, not held by a
writeback, a probe or another rule of this note). When some of those ways
are invalid, the choice is made among the invalid ones only. It walks the
tree from bit 0 and at each node follows the bit when that side holds a way
it may take, and the other side when it does not. A line keeps its way until
it is invalidated or evicted, and an upgrade of a line in S installs it in
its own way.

Ordering where requests meet
----------------------------

- Load and older stores of the same thread that are not yet visible, on some
  of its bytes: the value follows the memory model. For a load that enters a
  pipe in cycle ``t``, a store counts as visible when its visibility record
  came before cycle ``t+2``, in which the load reads the L1D. Of the stores
  not yet visible whose address has executed, the youngest one that overlaps
  the load is the forwarding store. The load takes the forwarding store's
  bytes from the SQ without waiting when that store has its data, is not
  split, is not an AMO, SC or MMIO store, and either writes every byte of the
  load or writes every byte of the load that any other such store writes. For
  this second case a store counts when its address agrees with the load's in
  bits 11 to 3, even if the upper bits differ. The other bytes then come from
  the L1D in the same pass, so the load must hit, and one that misses is
  handled like any miss and tries again after the fill. A load whose
  forwarding store lacks only its data waits for the store-data write. Any
  other load waits until the forwarding store has become visible and then
  reads the L1D.
- Load and store of another thread, same bytes: the load returns the value
  before or after the store, and which one follows from the cycle of the
  store's visibility record relative to the load's perform point. The order
  among threads is free within TSO.
- Load and probe or external write to its line: the load returns the value
  before or after, and a load that returned the old value after an older load
  of its thread saw the new one is squashed.
- Two stores of one thread to one address: visible in program order. Stores
  of different threads to one address: visible in the order of their records.
- AMO or SC and any access of another thread to the line: the AMO's read and
  write are atomic. No other write to the line is visible between them.
- LR reservation: the reservation set is the 64-byte line of the LR. It is
  cleared by a probe to I or S of the line, an eviction of the line, an L1D
  write of the line by another thread, an SC of the thread, and a flush that
  kills the LR that set it (a flush ROB at or older than the LR's ROB). A flush
  of younger micro-ops only leaves the reservation in place. An SC succeeds only while the reservation is valid and its address
  lies in the reserved line, whatever its offset or size in that line.
- An SC fails only when no reservation is valid at the SC or its address lies
  outside the reserved line. An SC of the thread clears the reservation, and
  one that raises an exception may clear it. A line is evicted only for a miss
  of another line of its set, and that miss's GETS or GETM can leave after the
  SC's result. An SC therefore succeeds when an older LR of its thread, with
  no SC between them, set the reservation on the SC's line and, from that LR's
  dispatch to the SC's result, the line saw no probe, no write by another
  thread or agent, no PUTM, no failed GRANT, no clean recovery, no lost tag
  and no retirement of its way (see Error protection), no flush killed an issued LR
  of the thread, and no miss of another line of the set was outstanding then
  or later. An SC whose ownership request gets a GRANT error neither succeeds
  nor fails. It raises the access fault given under Errors.
- A committed store, an AMO or an SC that needs an MSHR while loads keep every
  MSHR busy takes one of the next five MSHRs that are freed.
- Store-address port and load port in the same cycle, overlapping bytes of
  one thread: the load forwards from the store, waits for it, or is replayed.
  It never returns memory older than the store.
- Two loads in one cycle to one bank: both are served when they read the
  same word, otherwise the load on pipe 1 replays. The L1D has eight banks of
  8-byte words, and a load reads bank ``PA[5:3]`` of each part. A word is the
  same when its set, way and bank are.
- Fill data and loads on its banks: a GRANT beat without error that arrives
  in cycle ``g`` is written in the cycle in which loads issued in ``g+1``
  read the data banks. The first beat takes banks 0 to 3 (line bytes 0 to
  31) and the second banks 4 to 7, both halves of each. A load issued in
  ``g+1`` that reads one of those banks and hits replays. One that misses
  requests its line on that pass as usual.
- Fill tag write and loads: the tag and state of the fill's way are written
  in cycle ``W = L+2``, where ``L`` is the cycle of the GRANT's second beat.
  A load issued in ``W`` cannot read that way of its own set, so the L1D
  keeps a 4-bit hash of every tag, whose bit ``i`` is the XOR of
  ``PA[12+i+4k]`` for ``k`` = 0 to 10. The load replays when its set differs
  from the fill's, no other way of its set holds its line, and the fill's
  way in its set holds a valid line whose hash equals that of the load's
  tag. Every other load issued in ``W`` is served as in any other cycle, so
  a hit of a line in another way, or in the fill's own set, returns its
  result in ``t+4``. A load issued in ``W`` that misses and is not replayed
  by this rule requests its line and never takes the fill's way of its set
  as its victim.
- Dispatch and commit of one thread in one cycle are both taken. Dispatch and
  flush of one thread in one cycle are not allowed.
- Register write and the traffic it controls: a changed MMIO region applies
  to accesses translated from the cycle after the write. The core changes
  MMIO regions only while no access to the old or new region is in flight.

Errors
------

========================================== ===================================================
case                                       outcome
========================================== ===================================================
load page fault, load access fault         exception on the load result port, tval the faulting part's VA
store page fault, store access fault       exception on the store completion port
misaligned AMO, LR, SC                     address-misaligned exception, no memory access
GRANT error for a load miss                access fault on every waiting load, nothing installed
GRANT error for a store ownership request  write dropped, ST_ERROR bit and m_st_error set
GRANT error for an AMO or SC               store/AMO access fault on the load result port, tval the VA, nothing written, ST_ERROR unchanged
UC_RD error                                access fault on the MMIO load
UC_WR error                                ST_ERROR bit and m_st_error set
walker fault, walker error                 page fault, access fault
load or LR byte in a lost L1D half         load access fault, tval the faulting part's VA (see Error protection)
AMO word in a lost L1D half                store/AMO access fault on the load result port, tval the VA, nothing written
lost tag of a line in M                    line dropped, ``m_ras_irq[1]`` set
========================================== ===================================================

A store is dropped by a GRANT error when its own ownership request sent
the failed GETM. A store that found an outstanding GETS or GETM of its line
asks for the line again after the error, and so can a store whose request
had to wait for a freed MSHR or for a tag repair of its set before its GETM
was sent. An AMO or SC takes a GRANT error as its own, both on the GETM
that its ownership request sent and on an outstanding GETS or GETM of its
line that the request found, whatever load, store, AMO or SC of any thread
it was sent for. An AMO or SC whose request finds the MSHR in or after the
cycle of the last GRANT beat can take the error or ask again. An MSHR that
still has its prefetch mark reports no error (see Prefetch).

A misaligned load takes the access fault when the GRANT of either part's
miss fails, with part 0's VA as tval when both have failed.

When a GRANT error drops part 0 of a misaligned store, part 1 is dropped as
well, also when its line is held unique. When the error drops part 1, part
0 is written as usual.

A write dropped by a GRANT error (a store, or one part of a misaligned
store) counts as visible, with nothing written, from the cycle in which the
drain drops it. That cycle stands for its visibility record in the rule for
loads under Ordering where requests meet. The drop sets the thread's
ST_ERROR bit two cycles later, so when the bit was clear, the drop comes two
cycles before ``m_st_error`` rises. When the bit is already set, the ports
do not show the cycle of the drop, which comes at least two cycles after
the last GRANT beat. A load that took its bytes before then keeps them.

Reset
-----

``rst`` resets the whole block, and the core, the L2 and the walker are reset
with it. During reset, and in the cycle in which ``rst`` is sampled high, no
port takes a transfer: every ready is 0, no valid is driven, and no credit is
returned. In the first cycle after reset every ready that the empty state
allows is 1, and a transfer in that cycle is taken. Reset clears every queue,
MSHR, lock, reservation, line state and translation. The L1D is empty after
reset and the content of its arrays is not used. Reset also clears the
maintenance and repair queues, the error history and every disabled way. The
register values after reset are those in the register table. The L2 must not send a response for
a request made before the reset.
