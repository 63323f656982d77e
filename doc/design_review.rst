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
