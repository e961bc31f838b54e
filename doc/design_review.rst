Design review
=============

The plan was reviewed before design work by working concrete cases through
it, with operations meeting on the same state, full queues, errors and resets
in mid-operation, and by recomputing its budgets. Each finding below comes
with the case that fails, and the plan was fixed before the RTL was written.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Column -1 was masked to NEG_INF. A local query CA against target AG
       with lo = -2 then scores 0 instead of 2 (1S1M), and no global
       alignment can start with an insertion.
     - high
     - Row -1 and column -1 are boundary cells with the mode's H and E = F =
       NEG_INF, whatever the band. Column -1 values are loaded with the query
       base at pass load.
     - ``ref_selftest``, ``lane_directed``, ``lane_core_boundary``,
       ``top_corner``
   * - 2
     - The first core could read a spill cell before the last core's write
       landed. In a 2-core group with W = 256 it computes pass 1 from the
       previous job's row. DMA fills of query slices and CIGAR staging read
       by the DMA had the same race.
     - high
     - The spill row has a per-slot commit count advanced by the bank write.
       Each write is acknowledged, and a client hands data on only after its
       writes are acknowledged.
     - ``sbuf_spill``, ``top_spill_stall``, ``top_query_latency``,
       ``walk_group4``
   * - 3
     - With T = 2N and one enable per core, a first PE waiting at the wrap
       also stops the last PE, and the loop gains only G steps per trip. The
       16-core job reaches about 13% with 8-cycle hops, a 1-core job with a
       128-column band about 8%.
     - high
     - T = max(W, 2N + R), with R per group size covering
       (G-1)(Lh-1) + (Ls-1) plus a margin, and Lh and Ls bounded by the
       design.
     - ``top_perf_score16`` (93.30%), ``lane_core_rate``,
       ``lane_core_rate16``
   * - 4
     - Go-back-N either requested a replay on each flit after a loss, and the
       sender rewound again and again, or requested once and hung when that
       request was corrupted.
     - high
     - One replay request per gap, a loss detected from the sequence gap in
       the next good flit, a replay timer at the sender, and
       acknowledgements and credits taken from each good flit.
     - ``make model``, ``ring_burst_error``, ``ring_nak_error``,
       ``ring_credit_error``, ``ring_ack_during_replay``,
       ``ring_rewind_under_load``
   * - 5
     - The CRC cost was budgeted per link, but each replay on any of the
       group's 15 links delays the whole loop, and corrupted idle flits also
       forced replays. The 16-core job lost about 4.5%.
     - high
     - Corrupted idle flits cost nothing, a replay costs at most 18 cycles
       and the acknowledgement round trip stays under 32 cycles.
     - ``top_crc_cost`` (0.17%), ``ring_idle_error``,
       ``ring_throughput_errors``
   * - 6
     - A walker at one step every two cycles, a decoder of one step per cycle
       and pass jumps without prefetch put the 16 one-core jobs at 60% to
       64%.
     - high
     - One move per cycle including diagonal moves, two decoded steps per
       cycle, prefetch of the next block including pass jumps, and local
       handoff in one-core groups.
     - ``walk_rate`` and ``walk_rate_16``, both failing and listed in Known
       issues, and ``top_perf_onecore16``
   * - 7
     - The 65% estimate left out the second wave of dispatch reads (32 reads
       against 16 IDs), one of two serial write-response waits, and bursts
       of 16 beats splitting windows.
     - medium
     - Bursts run up to the 4 KiB boundary, the query is fetched as far
       ahead as the slot allows, leading masked steps are skipped, and the
       budget carries all terms.
     - ``top_perf_onecore16``, which misses its target and is listed in
       Known issues
   * - 8
     - An error response on a completion write had no outcome. The host
       did not see the job and got no interrupt, or read a stale entry.
     - high
     - The completion writer holds the entry, sets the completion queue
       error with the ring index and raises the interrupt. The write is
       retried on the host's clear, not the job.
     - ``top_err_cpl``, ``dma_cpl``
   * - 9
     - Isolating a core on its first uncorrectable error leaves a 16-core job
       with no healthy run for its retry. One transient upset then loses the
       job and a core.
     - high
     - A core is isolated on its second uncorrectable error or when its
       corrected count passes the threshold. The retry may use the same
       cores.
     - ``top_store_double``, ``host_isolate``
   * - 10
     - A watchdog expiry or abort after the completion write was issued ran
       the job again, rewriting the CIGAR into a buffer the host may have
       reused and writing a second completion.
     - high
     - The job commits before its completion write, and the watchdog and
       aborts leave a committed job alone. Second-review case 2 moved the
       commit point.
     - ``top_commit_race``, ``top_cpl_wait``
   * - 11
     - The watchdog limit had no fixed term. A small job under 200-cycle
       memory latency expired with a scale set for large jobs, twice.
     - medium
     - The limit adds the job's serial memory round trips times
       ``WDOG_LATENCY``.
     - ``top_query_latency``, ``top_watchdog``, ``host_wdog``
   * - 12
     - The spill clamp rebuilt F numerically. With H at the saturation floor
       and F at NEG_INF, the rebuilt F tied with the open value and could
       flip the next pass's F extend bit.
     - medium
     - The top clamp code means that F cannot win, and the reader forces the
       open choice.
     - ``lane_directed``, ``ref_selftest``

Second review
-------------

A second review of the fixed plan found the cases below. Their rules are part
of the interface specification and the architecture.

.. list-table::
   :header-rows: 1
   :widths: 4 27 8 27 22 12

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Outcome
   * - 1
     - A bank that is busy holds one spill write while the same client's next
       write to another bank lands. A count of performed writes then covers
       the unwritten cell, and the first core reads a stale value.
     - high
     - The writes of one client are performed and acknowledged in order, so
       the commit count advances only over an unbroken run of cells.
     - ``sbuf_spill``, ``top_spill_stall``
     - already handled
   * - 2
     - Jobs that had finished waited for the completion writer while their
       watchdogs ran on and expired, and good results were retried.
     - high
     - A job commits when its result is final, its CIGAR B responses are in
       and its completion entry is queued. The watchdog stops there.
     - ``top_cpl_wait``, ``top_commit_race``
     - already handled
   * - 3
     - A legal CIGAR longer than the staging area filled it, and the walk
       deadlocked because the DMA drained only at the end.
     - high
     - Staging is a ring with staged and drained counts, drained during the
       walk, and the walker waits for space. Handoffs carry the write
       position. Words past the host buffer's capacity are discarded and the
       job completes with CIGAR_OVERFLOW.
     - ``dma_cigar`` (2,500 words through a 1,792-word ring), the walk
       bench's staging-ring wait
     - already handled
   * - 4
     - A job that failed during a drain was not retried, because drain
       blocked all dispatches, and the drain did not finish.
     - high
     - Drain blocks first-time dispatches only. A pending retry still
       dispatches, and the drain is done only when no job is running,
       waiting for its retry or waiting for its completion write.
     - ``host_drain``
     - already handled
   * - 5
     - Serial completion writes cost throughput, and overlapped writes left
       no rule for a failed entry among good ones.
     - medium
     - Completion writes overlap and each entry is kept until its B
       response. ``CQ_TAIL`` advances only over OKAY entries in ring order
       and stops at the first failed one. Clearing ``CQ_ERROR`` rewrites only
       the failed entries.
     - ``dma_cpl``, ``top_err_cpl``
     - already handled

Review of the walker revision
-----------------------------

The first build kept the walker's decoded blocks in registers, so the full
build could not be synthesized and the record parse missed the clock. The
plan was revised so that decoded rows sit in register-file macros, and the
revised plan was reviewed again by working cases through it.

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - With a store word narrower than 512 bits the walker's one read a
       cycle cannot supply two steps a move. At 64 PEs with a 32 KiB store
       (128-bit word) and a 256-column band a block is about 28 words per 16
       diagonal moves, at most 0.57 moves a cycle, and a raw record can span
       four words.
     - medium
     - One move a cycle is required with a 512-bit word only. Narrower stores
       are limited to about the word bits over twice the coded bits per step.
       Each segment decoder's window holds at least four store words.
     - ``walk_rate``, ``walk_rate_32``, ``walk_rate_16``, ``walk_rate_64k``
       and ``walk_rate_32k`` (printed, no threshold), ``walk_raw_32k``,
       ``segdec_span4_64_32``
   * - 14
     - Decoding whole blocks cannot keep up at 16-PE pass jumps. A pass uses
       31 steps over about two blocks, and decoder 0 alone parses 21 records
       per 16 moves, at most 0.75 moves a cycle.
     - high
     - A pool of three decoders takes any segment of any block, and only the
       segments the walk can reach are decoded.
     - ``walk_rate_16``, ``walk_wrap_gaps``
   * - 15
     - Fetch ahead filled a four-slot ring with blocks the walker never
       entered, so an F move across the pass wrap into an unfetched block
       hung, the decoder waiting for a slot and the walker for the row.
     - high
     - Segments fetched ahead are speculative and a demand miss may take the
       oldest. Only the walker's current segment and the segments being
       written are pinned.
     - ``walk_wrap_gaps`` (F gap and left moves from PE 0 across a pass wrap
       at 16 PEs with the fetch ahead full), ``top_gap_wrap``
   * - 16
     - The record paid a full miss mask each step, 41% of raw before any
       literal at 64 PEs with a 128-column band (56.8% to 59.0% measured) and
       44% at 16 PEs, so 50% could not be met there.
     - high
     - Records cover only the PEs active at the step, which encoder and
       decoder derive from the step and the band geometry, and short records
       keep the previous header.
     - ``make tbcode``: the 27 cases with 1,000-base queries at or under
       50%, and one-core 1,024-column cases with 500-base queries above it
       (Known issues)
   * - 17
     - A word-wide error flag poisoned a block for an uncorrectable lane of
       its neighbour in the same store word, so a local walk that never
       needed the neighbour failed, and so did its retry on a stuck cell.
     - high
     - The store returns SECDED status per lane, and a segment is poisoned
       only by an error in its own lanes.
     - ``walk_lane_error``, ``walk_lane_next_64``, ``segdec_errors_64_32``,
       ``segdec_errors_16_128``, ``top_store_neighbour``

Review of the link failure revision
-----------------------------------

The first release logged a replay failure and kept replaying, so a failed
link never produced LINK_ERROR and held each job until its watchdog. The plan
gained the Link failure subsection of the Ring section, and the revised plan
was reviewed again by working cases through it.

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - The wrap handoff from a group's first core to its last core went
       counter-clockwise through every core outside a group smaller than the
       ring. With 8-core groups on cores 0 to 7 and 8 to 15 and the pair of
       cores 3 and 4 dead, the second group's wrap handoffs crossed it and
       failed twice. Isolating a core never took a link out of a route,
       because an isolated stop keeps forwarding.
     - high
     - No flit leaves its group. The wrap handoff crosses the dateline only
       when the group is the whole ring, and otherwise goes clockwise through
       the group to its last core.
     - ``top_link_outside``, ``top_c4p16s32_link_outside`` (a half-ring
       group walks over three passes while a pair on the old handoff route
       is held in both directions)
   * - 19
     - Flits of a stopped run waited at a link in its handshake for an
       unbounded time. The retry's rows queued behind them and hung until
       the watchdog, and after a long transient the slot's 2-bit epoch could
       come round, so old rows were taken as the live run's and the job
       completed good with a wrong score.
     - high
     - Going down discards everything held for the pair (replay buffers, VC
       buffers and flits waiting to enter), and a down end discards every
       flit that reaches it. A flit of a reported run that still waits in
       the stop after the handshake is discarded at the entry to the pair
       until a run of the same slot and epoch starts at the stop's core.
     - ``ring_fail_full`` (a full replay window on both VCs, full entry
       queues and a full receiver), ``ring_fail_dead``, ``top_link_fail``,
       ``ring_fail_queued`` (the failed run's flits queued behind a flit for
       the stop's own core while the pair restarts and the retry starts),
       ``top_link_queued`` (the retry of the same slot runs while flits of
       the failed run wait in a stop)
   * - 20
     - Reset flits of the new generation that trailed the peer's restart
       carried its counts from before the reset. The restarted end took them,
       so credits jumped and replay entries were freed unacknowledged.
     - high
     - Counts are taken only from non-reset flits of the current generation,
       and they restart at zero at both ends.
     - ``make model`` (reset model, trailing reset flits),
       ``ring_fail_handshake``, ``ring_fail_full``
   * - 21
     - An end could leave the handshake on the peer's first reset while its
       own single reset was lost, which stranded the peer, or toggle the
       one-bit generation on a late reset so that neither end knew which was
       older.
     - high
     - Reset flits carry a peer-seen bit. An end restarts only on a reset of
       its generation with peer-seen or on a good non-reset flit of that
       generation, answers a reset without the bit, and never starts a
       handshake from one.
     - ``make model`` (reset model, lost and duplicated reset flits),
       ``ring_fail_handshake``, ``ring_stale_reset``. The model also found
       that a down end may follow a reset of the other generation only when
       that reset lacks peer-seen, which the ring link protocol now states
   * - 22
     - The retry was dispatched at once to the same two cores while the
       handshake still ran, so one transient fault lost the job and isolated
       a core, and a permanent fault lost the first job that met it with 14
       healthy cores free.
     - high
     - A down pair is a break between runs for allocation. A pair down past
       a bound is dead until the host clears it, a job that no run can hold
       completes with NO_CORES, and no core is isolated for a link failure.
     - ``top_link_fail``, ``top_link_dead``, their 4-core twins,
       ``host_link_alloc``, ``host_link_retry``, ``host_link_ras``

Review of the adaptive band revision
------------------------------------

The adaptive band, which follows the best cell from pass to pass, was added to
the plan as its Adaptive band section. A reviewer outside the work read the
requirements and the revised plan, and a second reviewer read the plan again
with findings 23 and 24 fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - After a left shift the first core read the spill row later than in a
       static band, but the last core still wrote all of its row. A one-core
       job at 16 PEs with W = 2,048 and a shift of -64 needs 2,082 spill
       cells where 2,048 exist. The spill write blocks, the core's single
       enable stops the reader as well, and the job hangs through its retry.
       The unread cells at the end would also be taken as the start of the
       next row.
     - high
     - The last core writes only the band steps that the next pass reads,
       0 to min(W-1, W+Δ).
     - ``top_c4p16s32_band_spill`` (16 PEs), ``top_c4p32s64_band_spill``
       (32 PEs), ``top_band_spill`` (64 PEs)
   * - 24
     - A shift of up to S with S ≥ W could move a band clear of the band
       above. A semi-global one-core job with W = 32 and S = 64 moved past
       the previous pass's band, every cell of the new pass was NEG_INF and
       the job ended without a score.
     - high
     - The step is D = min(S, ⌊W/2⌋), so consecutive bands overlap by at
       least half their width.
     - ``top_band_detach``, ``top_c4p16s32_band_detach``, ``ref_selftest``
   * - 25
     - The global reach limit counted S columns a pass, while the cap moved
       the band by at most D. A global job on one core of 64 PEs with
       Nq = Nt = 1,024, W = 32 and S = 64 reached lo = 160 at pass 12, within
       64 × 3 of the end, and the last pass's band then missed diagonal 0, so
       the end cell was masked.
     - high
     - Reach limits count D columns a pass, and the descriptor's offset is
       checked against them at dispatch. The same D enters T.
     - ``top_band_reach``, ``top_c4p16s32_band_reach``,
       ``top_band_invalid``, ``ref_selftest``
   * - 26
     - The offset table held 256 passes, but a one-core job at 16 PEs can
       run Nq/16 = 1,024 passes, so the walker had no offset past pass 255.
       A 4,800-base query with W = 16 already needs 300. 256 full offsets
       in flops were also over the 4,096-bit limit.
     - high
     - A table of ⌈16,384 / PES_PER_CORE⌉ entries behind the RAM wrapper.
     - ``top_c4p16s32_band_passes`` (300 passes), ``top_band_passes``
   * - 27
     - After a left shift the diagonal source of column 0 in the new pass is
       the column -1 boundary cell of the row above, which lies below the
       previous band's step 0, and the plan read it as NEG_INF. Local, 16
       PEs, W = 64, S = 8, lo = -31: H(32, 0) was 0 instead of 2.
     - medium
     - The first core generates that boundary cell's H as it generates row
       -1.
     - ``top_band_column0``, ``top_c4p16s32_band_column0`` (local and
       global), ``ref_selftest`` (H(32, 0) = 2)
   * - 28
     - A per-pass window limit could ask for a move far beyond the cap (16
       cores, W = 256, Nt = 4,000 and Nq = 8,192 needs 992 columns at pass
       4), and the plan did not say which rule wins, so the RTL and the
       model could differ.
     - low
     - The cap always wins. Limits clip only within it, local mode has none,
       and a pass outside the window is masked as in a static band.
       Semi-global keeps its last row reachable as global does.
     - ``top_band_window``, ``top_c4p16s32_band_window``, ``ref_selftest``

Review of the Z-drop revision
-----------------------------

Z-drop, which ends a job at the first row that falls too far below the best
row before it, was added to the plan as its Z-drop sections. A review of the
revised plan found the faults below, and the plan was fixed before any RTL of
the feature was written. The tests named beside each fault were written with
the RTL and pass on this release.

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - A dropped job ended with its slot's traffic in flight. One core,
       W = 128, Nq = 1,024, a drop in pass 2: the core runs to pass 3 while
       the DMA has already issued the reads of slices 5 and 6, and the job
       commits about 200 to 400 cycles later with them open. The next job of
       the slot, at the same epoch, takes the late beats as its query words
       or loses a burst count and hangs. An unread spill write still waiting
       on a bank advances the new job's spill count, and a SLVERR or a
       poisoned word in a slice that the job never uses fails it or not
       depending on when the drop became known.
     - high
     - The DMA learns the last pass from the scheduler and requests no slice
       past it, and open reads are received and discarded. A core holds its
       load of pass p+2 until the summary of pass p has arrived. The commit
       waits until the slot's reads have returned and every write of the
       group's cores has been acknowledged, and an error on a read for a
       pass that does not run is discarded.
     - ``top_zdrop_latency``, ``top_zdrop_slice_err``,
       ``top_c4p16s32_zdrop_wait``, ``top_c4p16s32_zdrop_wait2``, each
       Z-drop test also at 4 cores of 16 PEs, ``dma_zdrop_last``,
       ``dma_zdrop_error``
   * - 30
     - Every end cell of a job with Z above 0 came from the drop unit, whose
       summary held only B and the semi-global row best, so a global job that
       never drops lost cell (Nq-1, Nt-1). Global, query ACGT, target ACGTA,
       match 2, mismatch -4, o = 4, e = 1, lo = -1, W = 4: with Z = 0 the
       result is 3 at (3, 4) with 4M1D, with Z above 0 it would be 8 at
       (3, 3). The UNREACHED check lost the same cell.
     - high
     - The PE that computes (Nq-1, Nt-1) latches its H in global mode, the
       summary carries it, and a job that does not drop takes its score, end
       cell and UNREACHED status from the summary's entry for its mode.
     - ``top_zdrop_high``, ``top_c4p16s32_zdrop_high``, ``ref_selftest``
   * - 31
     - The overflow rule for a dropped job was stated in steps, but the store
       overflows a block at a time, and no message brought a core's overflow
       point and i\ :sub:`B` together. One core, B at band step W-5 of PE 63,
       the store full from block b on, which holds both B's step and the end
       of its row: by the rule the status was OK, and the walk decoded a
       block that was never stored.
     - high
     - Each core keeps the smallest row with a computed cell in a block it
       could not store, the group's reduction carries the minimum over the
       cores, and a dropped job reports TB_OVERFLOW exactly when that row is
       at or before i\ :sub:`B`.
     - ``top_zdrop_store``, ``top_c4p16s32_zdrop_store``,
       ``walk_zdrop_lost``, ``walk_band_lost``, ``lane_pass_result``

Review of the commit wait revision
----------------------------------

The commit wait, which Z-drop had given to jobs with Z above 0, was extended
to every job, and with it completion writes were let past a failed entry.
This review was made of the revised specification after the RTL had been
changed, by working the cases below through the documents. Findings 32 to 34
changed the documents, and 35 to 40 hold as written or are listed in Known
issues.

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32
     - A job with Z = 0 committed with reads of its target window open. Two
       jobs on slot 0 alone, the first with its band at the start of a
       16 KiB window under a memory of 50 to 100 cycles: the first commits
       with two reads of its window open, and the second job, at the same
       epoch, takes their beats into its own window and completes OK with a
       wrong score.
     - high
     - Every job waits at commit. Once its result is final and its CIGAR
       writes are answered, the DMA requests no further burst of its
       sequences and discards its late beats, and the job commits when the
       slot's reads have returned and its cores are idle.
     - ``top_late_beats``, ``top_c2p16s32_late_beats``,
       ``dma_settle_open``, ``dma_settle_unrequested``
   * - 33
     - The completion entries held for a rewrite after a failed write had no
       bound. A ring of 2\ :sup:`15` entries on memory that fails every
       completion write would have to keep 32,768 entries.
     - medium
     - At most 16 entries are held between ``CQ_TAIL`` and the newest entry,
       and the completion writer waits while 16 are held, as a full ring
       makes it wait.
     - ``dma_cpl_past_two``, ``top_c2p16s32_cpl_continue2``
   * - 34
     - A host that polls the ring memory and advances ``CQ_HEAD`` past
       ``CQ_TAIL`` lets a newer entry take the position of a failed one,
       whose rewrite then overwrites it. Ring of two entries, entry 0 fails
       with its data stored, entry 1 is OK, the host sets ``CQ_HEAD`` to 2,
       and entry 2 goes to position 0 before the clear.
     - low
     - The host must not advance ``CQ_HEAD`` past ``CQ_TAIL`` (Completion
       ring).
     - none, a host rule
   * - 35
     - A read that the memory never answers, issued for a part of the window
       that the job no longer needs, keeps the job in its commit wait until
       the watchdog stops the group, and the group's cores then stay held.
       A later job that needs those cores waits at the head of dispatch.
     - high
     - None in this release. The cores of a stopped group were already held
       while its reads were open, and the wait now also covers reads that
       the job no longer needs. Listed in Known issues.
     - ``top_watchdog_hold`` holds the cores of a stopped group
   * - 36
     - An error response on a read that returns during the commit wait
       could fail the job or not depending on its timing.
     - low
     - It is logged and does not fail the job (Jobs, Commit). A read error
       before the result is final fails the run, as before.
     - none, no test answers an error during the wait
   * - 37
     - The drain rule read as if a first-time job could not complete while
       the drain is set, which would keep the drain from ever being done.
     - low
     - The rule now names descriptors that complete at the head of dispatch.
     - ``top_drain``
   * - 38
     - A loader that starts once per job would leave a retry on the same
       core without a load.
     - low
     - The load starts once per run: its flag is cleared at the start of each
       run as well as by a clear.
     - ``top_err_seq``, ``lane_core_load_once``
   * - 39
     - ``CQ_ERROR`` with two failed entries could name either.
     - low
     - None needed. It is raised when ``CQ_TAIL`` reaches a failed entry, so
       it names the earliest failed entry in ring order, as specified.
     - ``top_c2p16s32_cpl_continue2``, ``dma_cpl_past_two``
   * - 40
     - The 16 one-core jobs' lane utilization had about 27 cycles of margin
       when only jobs with Z above 0 waited at commit.
     - low
     - Measured again with the wait for every job (Measured results).
     - ``top_perf_onecore16``, ``top_perf_onecore16_zdrop``
