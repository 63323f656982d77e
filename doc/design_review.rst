Design review
=============

The plan was reviewed twice before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. Each row gives the failing case, its
severity, the fix now in the architecture, and the test or run that covers
it. The test names are those of ``dv/tests/tests.list``. Whether a test
passes today is recorded in the known-issues list, not here.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - ID
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A store and a younger load of the same address issue together. The load's PA reached the LQ only in LS3, after the store-address check, so the load kept stale memory.
     - high
     - The LQ entry takes its PA at the end of LS1, and every LQ check also compares the loads in LS1 to LS3.
     - dir_dr1
   * - DR-2
     - Two threads store to the two halves of one word. A sibling drain read the word before the first drain wrote it and wrote the stale half back.
     - high
     - The line is locked from D1 to the last write against probes, drains of any thread, AMOs, SCs and victim selection.
     - dir_dr2, dir_half_cover
   * - DR-3
     - The MSHR freed a cycle before the tag write. A load in between allocated a second MSHR for the line, which could end in two ways.
     - high
     - The fill pipeline answers the line CAM until its tag write is readable.
     - unit_miss_1, unit_miss_4
   * - DR-4
     - A load recorded "store data not ready" in the cycle the data arrived and slept for ever.
     - high
     - Wake events are compared with the loads in LS1 to LS3.
     - dir_dr4
   * - DR-5
     - A sibling's AMO write was no snoop event, so an early load kept an old value, and an SC succeeded after a sibling AMO.
     - high
     - Every L1D write by another thread is a snoop event and clears other threads' reservations on the line.
     - dir_dr5
   * - DR-6
     - A flush after an AMO had started repeated the AMO, or an MMIO read.
     - high
     - AMOs, SCs and MMIO reads start only at their non-speculative turn, and a started one is never flushed.
     - rnd_flush_mmio_1
   * - DR-7
     - A split load kept one address, so a store to its second page went unchecked.
     - high
     - Both parts' words and masks are kept and compared in every check.
     - dir_dr7, dir_dr7_sv39
   * - DR-8
     - LS1 and LS2 did not fit 2.5 ns.
     - high
     - The DTLB match moved into LS0 as a sum-addressed compare, the SQ offset CAM into LS0 and the forwarding mux into LS3.
     - dir_dr8 (4-cycle load-to-use), make synth
   * - DR-9
     - Drain read-modify-writes could not give 0.8 stores beside 1.7 loads.
     - high
     - Banks are two 32-bit halves, so aligned words need no read, and two drain writers write up to two banks a cycle.
     - dir_dr9, tgt_ld_st_bw
   * - DR-10
     - 16 MSHRs fell just short of 0.35 fills per cycle.
     - high
     - A freed MSHR goes straight to the oldest waiting load through the miss pipe, and loads read the tags beside a fill's tag write.
     - dir_dr10, tgt_fill_bw
   * - DR-11
     - Dirty victims held fills far below 0.35 per cycle.
     - medium
     - A writeback entry frees its data once its beats are sent. The remaining 0.25 limit with dirty victims is stated, with no target.
     - dir_dr11

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - ID
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - A miss on a line whose dirty copy still waits in the writeback buffer sent GetS before PutM and read stale data. A later probe meeting the leftover address lost a new store.
     - high
     - Every new miss, ownership request and prefetch is compared with the writeback buffer and waits for PutAck, which is a wake event.
     - dir_wb_refetch, miss unit test
   * - R2-2
     - A second squash of a thread waited behind a pending one, and the core committed the load that had to be squashed.
     - high
     - An older squash replaces the pending one, and the core may not commit at or past a pending squash.
     - dir_squash_replace, LQ unit test
   * - R2-3
     - A younger load forwarded an SC's data although the SC failed, or an AMO's operand instead of its result.
     - high
     - AMO and SC entries never forward. An overlapping load waits until the entry has drained.
     - dir_sc_amo_forward, SQ unit test
   * - R2-4
     - A committed store waiting for an MSHR starved while other threads kept every MSHR busy with load misses.
     - medium
     - A waiting ownership request takes one of the next three freed MSHRs.
     - dir_mshr_starve, miss unit test
   * - R2-5
     - A fill used the one-port third tag copy three times, which capped fills at one in three cycles.
     - medium
     - Each tag copy is one array per way, so a fill writes its way without reading the set.
     - tgt_fill_bw
   * - R2-6
     - A load in LS0 beside an older store in SA2 missed it in the SQ CAM and in the store-address check.
     - high
     - The SA2 address write is bypassed into the LS0 CAM.
     - dir_sta_ls0, SQ unit test

DTLB payload review
-------------------

The move of the DTLB payload into register-file macros read by an encoded
match was reviewed in the same way. The rows below are its findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - ID
     - failing case
     - severity
     - fix
     - covered by
   * - T-1
     - A fill picked as victim the entry that a lookup in LS0 matched, and the lookup read that payload row on the edge that wrote it, which the macro leaves undefined.
     - high
     - A lookup that hits only the old content of the victim row has its registered hit turned off and misses, and one that hits the new entry takes the fill payload from a register in LS1. No port uses a row read on its write edge, and the macro model returns X for such a read. A two-cycle fill was not needed.
     - rnd_err_1 (it fails without the register or with the evicted hit left on), a_no_collision
   * - T-2
     - A global 2 MiB page filled over a non-global 4 KiB entry of another ASID of the thread left both valid, and both matched when the thread returned to that ASID.
     - high
     - A fill removes every overlapping entry of its thread whose ASID is the fill's, or where either entry is global. The checker asserts that no lookup matches two entries, so no second encoder path was added.
     - dir_tlb_overlap, a_one_match
   * - T-3
     - Overlap removal across threads made threads that share an address space evict each other's entries on every fill.
     - medium
     - Overlap removal is limited to the filling thread, whose entries are the only ones a lookup of that thread can match.
     - dir_tlb_overlap (a second thread shares the address space), a_overlap_own_thread
   * - T-4
     - A walk cancelled by SFENCE.VMA could free its ID early and fill a later miss, or leave its loads asleep, and a response in the fence cycle escaped the cancel.
     - high
     - A cancelled miss entry keeps its ID until the response, which fills nothing and still wakes its loads. A response in the fence cycle is cancelled too. The walker is reset with the LSU.
     - dir_sfence_walk
   * - T-5
     - A load after SFENCE.VMA walked before the thread's store to the PTE had drained, or had executed before the fence with the old page.
     - high
     - The specification now has the core give SFENCE.VMA after the thread's older stores have drained and flush the younger micro-ops with it, and has walks observe stores written to the L1D. The LSU needs no change.
     - dir_sfence_pte
   * - T-6
     - A sum-addressed compare that derived the carry into VA[21] or VA[30] from the entry's own bits matched the wrong superpage, or missed for ever.
     - medium
     - The compare already takes the true carries into VA[21] and VA[30] from the base bits and the offset sign, selected by the entry's page size.
     - dir_tlb_overlap (it fails with either carry taken from VA[12])
   * - T-7
     - The stage table still named a registered match vector, and a payload row never written after reset could reach the outputs.
     - low
     - The LS0 and LS1 rows name the encoder and the payload read. LS1 zeroes the payload without a registered hit.
     - rnd_rinit_1

Prefetcher review
-----------------

The stride and next-line prefetcher was reviewed as a plan, before its RTL,
by a reviewer who had only the requirements and the plan. Each finding below
is fixed in the architecture's prefetcher section and stated in the
specification's Prefetch section.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - ID
     - failing case
     - severity
     - fix
     - covered by
   * - PF-1
     - A PC loads an array with an 8-byte stride and misses. About 45 cycles later the fill wakes the loads of the line and they replay while younger loads of the PC have trained, so the replays see deltas of minus 480 and plus 8 and reset the stride. Two loads of the PC in one cycle made the delta flip between 8 and 16 when pipe 1's record was dropped. Stride prefetch stopped exactly when the stream missed.
     - medium
     - A load trains once, on its first pass that returns a result or waits for a fill, and its LQ entry keeps a trained bit. A delta of one to four strides counts as a match, and a mismatch lowers the confidence and replaces the stride only at zero.
     - dir_pf_replay_train
   * - PF-2
     - With 13 address bits kept, buffers 9,216 bytes apart looked like a 1,024-byte stride and every load prefetched a line 4 KiB ahead that was never read. A 6 KiB stride looked like minus 2 KiB.
     - medium
     - Deltas are taken over the whole 64-bit address. A delta of 4 KiB or more clears the confidence and requests nothing.
     - dir_pf_large_stride
   * - PF-3
     - Prefetches with dirty victims filled the four writeback entries, a sibling's drain then missed with MSHRs free and waited for a PutAck, and a fifth prefetch waited in the miss pipe ahead of demand grants.
     - medium
     - A prefetch is dropped when its victim is dirty, when fewer than two writeback entries are free or when no REQ credit is free beyond the one a demand miss needs. A prefetch never waits in the miss pipe.
     - dir_pf_dirty_victim
   * - PF-4
     - The build with four MSHRs reset PF_RESERVE to 4, above the largest legal value, and the prefetcher never issued.
     - medium
     - RSV resets to MSHR_ENTRIES / 4, and a write above MSHR_ENTRIES - 1 is taken as MSHR_ENTRIES - 1.
     - dir_pf_ctrl_m4 (the four-MSHR build), dir_pf_ctrl
   * - PF-5
     - A prefetch queued for a line outside both MMIO regions sent GETS after firmware moved a region over that line, and installed a device line.
     - high
     - A write to an MMIO base or mask register clears every request queue and cancels a prefetch in the miss pipe, and the miss pipe checks the current regions again just before it allocates.
     - dir_pf_mmio_move, dir_pf_mmio

Error protection review
-----------------------

The SECDED code on the L1D data and the parity on its tags were reviewed as
a plan, before their RTL, by a reviewer who had only the requirements and
the plan. The five faults below are fixed in the architecture's error
protection section and stated in the specification's Error protection
section. The tests are planned and are written from the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - ID
     - failing case
     - severity
     - fix
     - covered by
   * - EC-1
     - Lines 0x8000_2040 (way 2) and 0x8000_3040 (way 5) share set 1 and their tags differ only in bit 0. Bit 0 of way 2 flips in load copy 0. A load of 0x8000_3048 on pipe 0 hits ways 2 and 5, the data bank is addressed from the two-hot vector, and the good-parity hit in way 5 was trusted, so the load returned another way's bytes at t+4 with no replay and no record.
     - high
     - A load whose set has any valid way with bad parity in its copy replays, whatever it hit, allocates no MSHR and waits for the end of a tag repair.
     - dir_tag_ec1
   * - EC-2
     - Line 0x2000_0080 is E. Thread 0's load finds a double error in half 9 and asks for the silent invalidation, which waits behind thread 1's drain of the line. The drain writes half 0, the line becomes M and the store is visible, and the invalidation then dropped the line with no message. The refetch returned the L2's copy without the store.
     - high
     - Recovery runs through the drain pipe and decides from the state and the half that it reads under its own line lock. A line found in M has the half poisoned and stays.
     - dir_ecc_ec2
   * - EC-3
     - A poisoned half held a fixed check pattern. A byte store merged into it wrote the merged data with that pattern, whose syndrome then depended on the data and read as a single-bit error for about a third of data values, so the decoder "corrected" it and a scrub removed the poison. An amoadd.w over a poisoned half also wrote a value computed from lost data.
     - high
     - A poisoned half stores the code of its data with all seven check bits inverted, so its syndrome is 0x7F for any data and one more flip reads as uncorrectable. A partial store writes the merged data poisoned again. An LR or AMO that meets the half faults and writes nothing. Only a store or SC that covers the whole half clears the poison.
     - dir_ecc_ec3
   * - EC-4
     - Bit 20 of the third copy's tag of set 9, way 4 is stuck. Every probe, drain and miss of set 9 sees bad parity, waits for the repair, sees bad parity again after it and never proceeds, so the L2's probe is never answered. A double data error that recurs in a clean line refetches into the same faulty way for ever.
     - high
     - An error history of the last four {set, way} pairs with a recovery, a new poison, a tag repair or a lost tag. A second such error on a pair retires the way: its line is evicted with the repaired tag (PUTM if dirty) and a disable flop keeps the way out of use. A fault that would retire the eighth way of a set is fatal.
     - dir_ecc_ec4
   * - EC-5
     - A dirty line's tag flips bit 3 in load copy 0 and bit 30 in the third copy, and load copy 1 is good. The repair of the copy-0 error read only the third copy, found bad parity and dropped the line. The L2's later probe was answered as for an absent line, and the L2 granted its stale copy with no error.
     - high
     - A repair reads all three copies in one cycle and takes their bitwise majority when its parity is good, else a copy with good parity. When neither exists, the loss of a dirty line is fatal and raises the unmaskable bit of the error interrupt. Victim selection skips a way under repair.
     - dir_tag_ec5

The reviewer also noted that the 512 x 7 check array lies under the RAM
wrapper's flop limit, so the wrapper must be told to use a macro for it.

Review of partial forwarding and the store-queue changes
--------------------------------------------------------

Partial store-to-load forwarding and the later store-queue changes were
reviewed against the specification and TSO after they were written. We
worked concrete cases through the RTL: every size and offset of the lane
merge, split stores and loads across 8-byte, line and page boundaries, stores
of other threads, stores waiting for their address or data, flushes and
squashes during the merge, the youngest older store per byte, drains and
probes beside the load, reset values, indexes past the end of a vector, and
the shared bank-half include. Each fault below has a directed test that runs
at the top level and is checked by the reference model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - ID
     - failing case
     - severity
     - fix
     - covered by
   * - RV-1
     - An AMO to a cold line whose Grant carries an error takes its access fault, but the drain also sets the thread's sticky store error, which the Errors table leaves unchanged for an AMO.
     - medium
     - Fixed. The drain no longer sets the store error when it drops an AMO or SC, and the access fault carries the AMO's virtual address.
     - rv_amo_grant_err
   * - RV-2
     - A misaligned load whose part 0 is written by a younger store and part 1 by an older one returns at once, because each pipe picks the youngest store over its own part. The specification names one forwarding store per load, which here does not write the older store's bytes, so the load must wait. The values returned are correct.
     - low
     - Fixed. When both parts of a misaligned load select an older store, pipe 0 makes the load wait until the younger of the two drains, and part 0 reports done to part 1 only when the whole load is. One split store never forwards, and two different stores cannot both write every byte of the load.
     - rv_fwd_split_parts
   * - RV-3
     - An SC whose ownership request gets a Grant error returns the failure value with no exception. The Errors table gives it a store/AMO access fault.
     - medium
     - Fixed. The write stage reports a dropped SC as an access fault, as it does a dropped AMO. In the test's case the SC's ownership request joins the MSHR of its own store-address prefetch, whose Grant fails. An AMO or SC now takes the Grant error of a miss it joins as its own and is dropped, and the specification says so. It also says that such an SC neither succeeds nor fails but raises the access fault.
     - rv_sc_grant_err

Three further tests pass. rv_fwd_drain_window covers the union of candidate
bytes at LS2. It sweeps a load that is partly covered by a younger store
over the cycles in which an older store of the other half drains. On copies
of the RTL it fails when the union is formed in LS1 as before (loads wait that
may forward) and when the older candidates are left out of the union (the
reference model rejects the stale half). rv_fwd_flush flushes a partly
forwarding load zero to five cycles after its issue while a sibling thread
stores to the other half of the word and loads it. rv_fwd_probe has another
core write the other half while the load reads the L1D or has just returned.

The following points are weaknesses found by reasoning. They are not faults:

- A store that covers the whole load forwards without a check of the MMIO
  flag, which only the partial cover tests. No cacheable load can match an
  MMIO store, because MMIO regions change only while no access to them is in
  flight.
- A load that takes part of its bytes from a store is recorded as a cache
  read, so a later store-address check squashes it even for an older store
  that overlaps only the forwarded bytes. The architecture accepts this.
- The union counts candidates whose upper address bits differ, so an alias
  4 KiB away makes a partial cover wait. The specification allows this.
- The forwarding CAM's stage registers other than the valid bits are not
  reset. The mask and the outcome flags are gated by the valid bits, and the
  selected data and position are read only with them.
- The predicted store position indexed the entry vectors without a range
  check. The forwarding CAM now reads fields padded with zeros to the whole
  index range, so a position past the queue reads a defined value.
- The bank-half include has no guard and relies on the including module's
  HALVES and on an 8-byte mask. It is included once in each of the two drain
  stages, and its functions are the ones they held before.
- After a Grant error the drain drops the whole group that it forms again at
  the head, which could take in a store committed after the error. The
  reference model allows only stores dispatched before the error. The group
  is formed again within two cycles of the failed fill, which is too early
  for such a store to commit, so we found no case that reaches it.
- Removing the bank arbiter's tag-busy input changes no logic, because the
  input was tied low.
- A store whose ownership request joins an outstanding miss of its line,
  such as the MSHR of its own store-address prefetch, requests the line again
  after that miss's Grant error instead of dropping its write. The
  specification now states this.

What was read, and what was not:

- Read in full: ``lvl_sq_fwd.v``, ``lvl_ld_pipe_ls3.v``, ``lvl_sq_halves.vh``,
  ``lvl_sq_write.v`` and ``lvl_bank_arb.v``, and the changes of the reviewed
  work to ``lvl_sq_group.v``, ``lvl_sq_drain.v``, ``lvl_sq.v`` and
  ``lvl_ld_pipe.v``.
- Read in full as changes: the fixes of RV-1 to RV-3, the padding of every
  field read to the whole index range in the store-queue files, the shared
  input of an entry's part 1 word, the writer choice of the
  write stage rebuilt on per-slot decodes, the one-hot selection of the fresh
  drain slot, and the virtual address kept for the AMO and SC fault. Apart
  from the fixes, we found each to select the same values as the code it
  replaced. The rv tests, the forwarding and error tests named above, four
  random four-thread tests, one random two-thread test and the store-queue
  unit tests pass on them.
- Read in part: ``lvl_sq.v`` (entry state and update, flush, commit and the
  forwarding instance), ``lvl_sq_drain.v`` (thread state, frees, drops and
  the uncached sequence), ``lvl_sq_pick.v`` (eligibility and group
  formation), ``lvl_sq_group.v`` (slot fill and merge masks, read request),
  ``lvl_dcache.v`` (stage registers and the data access), ``lvl_alloc.v``
  (repartition), ``lvl_lq_entry.v`` (forwarding sources) and the forwarding
  signals of ``lvl_ld_pipe.v``.
- Specification read in full: Ordering where requests meet, Errors, Reset,
  the SQ partitions and the misaligned-access paragraph of the interface
  specification, and the load pipe, store pipe and drain, load queue, and
  store queue and forwarding sections of the architecture.
- Not reviewed: the drain's slot state machine and line locks beyond the
  lines named above, the AMO ALU, the miss unit, the timing of the LS2 union
  and of the pair wait that fixes RV-2 (no synthesis was run for this
  review), and the formal proofs.
