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
