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

===== ================================================================ ======== ================================================================ ==========================
ID    failing case                                                     severity fix                                                              covered by
===== ================================================================ ======== ================================================================ ==========================
DR-1  A store and a younger load of the same address issue together.   high     The LQ entry takes its PA at the end of LS1, and every LQ check  dir_dr1
      The load's PA reached the LQ only in LS3, after the store-address          also compares the loads in LS1 to LS3.
      check, so the load kept stale memory.
DR-2  Two threads store to the two halves of one word. A sibling drain  high    The line is locked from D1 to the last write against probes,     dir_dr9, rnd_atomic
      read the word before the first drain wrote it and wrote the stale          drains of any thread, AMOs, SCs and victim selection.
      half back.
DR-3  The MSHR freed a cycle before the tag write. A load in between    high    The fill pipeline answers the line CAM until its tag write is    dir_dr10, tgt_fill_bw
      allocated a second MSHR for the line, which could end in two ways.         readable.
DR-4  A load recorded "store data not ready" in the cycle the data      high    Wake events are compared with the loads in LS1 to LS3.           dir_dr4
      arrived and slept for ever.
DR-5  A sibling's AMO write was no snoop event, so an early load kept   high    Every L1D write by another thread is a snoop event and clears    rnd_atomic
      an old value, and an SC succeeded after a sibling AMO.                     other threads' reservations on the line.
DR-6  A flush after an AMO had started repeated the AMO, or an MMIO     high    AMOs, SCs and MMIO reads start only at their non-speculative      rnd_atomic, rnd_mmio
      read.                                                                      turn, and a started one is never flushed.
DR-7  A split load kept one address, so a store to its second page      high    Both parts' words and masks are kept and compared in every check. dir_dr7, dir_dr7_sv39
      went unchecked.
DR-8  LS1 and LS2 did not fit 2.5 ns.                                   high    The DTLB match moved into LS0 as a sum-addressed compare, the SQ  dir_dr8 (4-cycle load-to-use),
                                                                                 offset CAM into LS0 and the forwarding mux into LS3.             make synth
DR-9  Drain read-modify-writes could not give 0.8 stores beside 1.7     high    Banks are two 32-bit halves, so aligned words need no read, and  dir_dr9, tgt_ld_st_bw
      loads.                                                                     the write stage writes up to two banks a cycle.
DR-10 16 MSHRs fell just short of 0.35 fills per cycle.                 high    A freed MSHR goes straight to the oldest waiting load through    dir_dr10, tgt_fill_bw
                                                                                 the miss pipe, and issue ready falls in tag-write cycles.
DR-11 Dirty victims held fills far below 0.35 per cycle.                medium  A writeback entry frees its data once its beats are sent. The    dir_dr11
                                                                                 remaining 0.25 limit with dirty victims is stated, with no
                                                                                 target.
===== ================================================================ ======== ================================================================ ==========================

Second review
-------------

===== ================================================================ ======== ================================================================ ==========================
ID    failing case                                                     severity fix                                                              covered by
===== ================================================================ ======== ================================================================ ==========================
R2-1  A miss on a line whose dirty copy still waits in the writeback    high    Every new miss, ownership request and prefetch is compared with  dir_wb_refetch
      buffer sent GetS before PutM and read stale data. A later probe           the writeback buffer and waits for PutAck, which is a wake
      meeting the leftover address lost a new store.                             event.
R2-2  A second squash of a thread waited behind a pending one, and the  high    An older squash replaces the pending one, and the core may not   dir_squash_replace, LQ unit
      core committed the load that had to be squashed.                          commit at or past a pending squash.                              test
R2-3  A younger load forwarded an SC's data although the SC failed, or  high    AMO and SC entries never forward. An overlapping load waits      dir_sc_amo_forward
      an AMO's operand instead of its result.                                   until the entry has drained.
R2-4  A committed store waiting for an MSHR starved while other threads medium  A waiting ownership request takes one of the next five freed     dir_mshr_starve
      kept every MSHR busy with load misses.                                     MSHRs.
R2-5  A fill used the one-port third tag copy three times, which capped medium  Each tag copy is one array per way, so a fill writes its way     tgt_fill_bw
      fills at one in three cycles.                                              without reading the set.
R2-6  A load in LS0 beside an older store in SA2 missed it in the SQ    high    The SA2 address write is bypassed into the LS0 CAM.              dir_sta_ls0
      CAM and in the store-address check.
===== ================================================================ ======== ================================================================ ==========================
