Test plan
=========

Maribor-SWA is verified against one integer reference model, a SystemVerilog
package of automatic functions written from the Interface specification. The
model fills the banded Gotoh matrices with the specification's saturation,
masking, boundary and tie-break rules, finds the best cell, walks the pointers
and emits the CIGAR. Every expected result in the top-level testbench comes
from this model, never from the design. The hardest units also have their own
benches, and the top-level testbench drives the whole subsystem through its
ports.

Every test runs on a fixed seed with assertions on and prints one line,
``TEST <name> PASS`` or ``TEST <name> FAIL <reason>``. The make target
``test`` runs them all.

Reference model
---------------

The model's API is a fixed set of functions that the unit benches share.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Result
   * - ``ref_fill``
     - H, E, F and the 4-bit pointer of every cell of the band, indexed by
       row and band step, with each row's offset (``lo``) and each pass's
       offset (``pass_lo``)
   * - ``ref_best``
     - Score and end cell with the mode's tie-break, or the empty local result
   * - ``ref_walk``
     - Start coordinates and the CIGAR in forward order, with soft clips in
       local mode
   * - ``ref_align``
     - The three steps above
   * - ``ref_score``
     - Score and end cell from two rows at a time, for long score-only jobs
   * - ``ref_rescore``
     - Walks a CIGAR over the sequences with the same saturating arithmetic
       and checks the score, the four coordinates, the soft clips, the band
       and the run encoding
   * - ``ref_random_pair``
     - A target and a query copied from it with the given permille of
       substitutions and indels
   * - ``ref_boundary_h``, ``ref_job_invalid``, ``ref_valid``,
       ``ref_computed_cells``
     - Boundary H, descriptor validity, whether a job runs on a build, and the
       computed-cell count that ``PERF_CELLS`` must show
   * - ``ref_set_band``
     - Sets a job's ``band_shift`` (S) and ``pass_rows`` (N = G ·
       PES_PER_CORE) from S, the group's ``group_log2`` and the PEs per core
   * - ``ref_step``, ``ref_passes``, ``ref_reach``
     - The step D, the pass count P and the reach interval [L\ :sub:`q`,
       U\ :sub:`q`] of pass q
   * - ``ref_pass_offsets``, ``ref_score_band``
     - The offset of every pass, alone or with the score and end cell
   * - ``ref_computed_at``, ``ref_in_band``
     - Whether a cell is computed at a given offset, or at the offset of the
       pass that holds its row
   * - ``ref_drifting_pair``
     - A target and a query copied from it whose path drifts by the given
       permille a base, to the right for a positive drift (target bases
       skipped) and to the left for a negative one (query bases inserted)

Every function that fills, scores, walks or rescores a job applies the
adaptive band when the job's ``band_shift`` is above 0. It then needs
``pass_rows``, and stops the simulation without it. A job with S = 0 is
computed exactly as before the adaptive band. In the model of the traceback
code, ``code_set_offsets`` gives the geometry the offset of each pass, and
``code_cell`` takes every PE's column from the offset of that PE's own pass,
because the PEs of one step belong to two passes at the wrap.

``ref_valid`` treats a well-formed descriptor whose group is larger than the
build as not valid, because it completes with NO_CORES. For an empty local
result ``ref_best`` still reports the tie-broken best cell in ``end_row`` and
``end_col``, while the four coordinates are 0.

The self-test ``ref_selftest`` checks the model in three ways:

* Hand-worked cases, each checked against the rules by hand. Local CA against
  AG with lo = -2 scores 2 with 1S1M. Global ACGT against CGT starts with an
  insertion (1I3M) and CGT against ACGT with a deletion (1D3M). Semi-global
  ACG against TTACGTT leaves the target ends free (3M from target position
  2). An all-N local query gives the empty result. A 2,099-base leading
  deletion with o = e = 255 saturates at the floor and a final match lifts
  the score to -524285.
* The rescoring invariant on 1,000 random jobs in all modes with random bands,
  penalties and matrices, and 200 results with a changed score, end or
  operation that rescoring must refuse.
* A cross-check against an independent unbanded Gotoh, traced back from the
  stored values rather than from pointers, on 1,000 random jobs whose band
  covers the whole matrix, and on six long global jobs at the saturation
  floor.

The adaptive band has its own checks in ``ref_selftest``. The hand-worked
cases use passes of two rows, a query and target of N bases with one A in
the target, so that the decision row's best cell is known. Each case checks
every pass offset:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Offsets
   * - Right shift, W = 8, S = 3, best cell at column 6
     - 0, 0, 1, 1 (the second decision row holds with a best H of 0)
   * - Right shift capped, W = 16, S = 2, column 15
     - 0, 0, 2, 2
   * - Left shift, and capped at D = 3 and at D = W/2 = 4 with S = 64
     - 0, 0, -2, -2 and 0, 0, -3, -3 and 0, 0, -4, -4
   * - Two best cells of equal H at columns 2 and 7
     - 0, 0, -3, -3 (the smaller column wins)
   * - Local rows of zeros
     - 0, 0, 0, 0
   * - Semi-global rows with no computed cell
     - -8, -8, -8, -8
   * - Reach limits of an 8 by 8 job, W = 4, D = 2
     - Global from lo = 4 and -7: 4, 4, 2, 0 and -7, -7, -5, -3.
       Semi-global from lo = 4 and -14: 4, 4, 2, 0 and -14, -14, -12, -10
   * - Local, 16 PEs, W = 64, S = 8, lo = -31 (design review finding 27)
     - -31, -31, -39, and H(32, 0) = 2
   * - Global band of pass 2 moving left to start at column 0
     - Against the full matrix below

Validity is checked at the reach limits of both modes and one past them, for
S = 64 and 65, and for a two-pass job, whose interval is the static one.
Every hand-worked case, 600 random adaptive jobs (passes of 1 to 6 rows, S
from 1 to 12, W from 2 to 24, drifting pairs in half of them) and 16 drifting
pairs are also compared with an independent full-matrix model, which masks
each row to its pass's band and takes each decision from the full matrix
rows. Offsets, score, end cell and CIGAR must agree, the score-only model
must give the same offsets and score, and the CIGAR must rescore. The 16
drifting pairs (200 bases, W = 16, S = 4, passes of 8 rows, a drift of 15%
either way) must also score higher than the static band at the same offset.
A global or semi-global job whose band leaves the window can end at
NEG_INF, for which the specification gives no walk. The random jobs that do
(about one in eleven) are counted and not compared.

``ref_code_selftest`` repeats its round trip and its walks from the stored
pointers on a job of each mode with S = 16, whose band moves with a drifting
pair, at 16, 32 and 64 PEs, and fails if the band never moves.

Top-level testbench
-------------------

The testbench instantiates ``msw_top`` with three bus-functional models:

* an AXI4-Lite host that writes and reads registers, with random idle cycles
  on every channel,
* an AXI4 memory with random latency or a fixed latency of 200 cycles,
  random back-pressure on every channel, interleaved read data, error
  responses by address range and transfer type, and transfers held until
  released,
* bit flips in the shared buffer's and traceback stores' macros through the
  macro model's ``flip_bit`` task, and forced single-bit errors on the ring
  links ``ring_cw`` and ``ring_ccw``, alone or in bursts of consecutive
  flits, and a ring link held at one idle flit that it carried.

The memory model can also stall its write address and data channels, and
report the address of a read burst that it answered with an error. The
testbench records the cycles in which a walker handoff flit is on a
counter-clockwise link, and can wait for the bank write of one shared-buffer
word at its macro. None of these reach into the RTL beyond the ring nets and
the macro models, except the walker's move and stall signals that the walk
rate test counts. Under the ``MSW_GATE_LEVEL`` define the testbench leaves
them out, so that it also runs on a synthesized netlist, and the tests that
flip bits then fail.

A driver places sequences and CIGAR buffers at random byte offsets, writes
descriptors into the descriptor ring and advances ``DQ_TAIL``. Sequence bases
of N are stored as random codes from 4 to 15. A completion monitor follows
the interrupt, reads entries below ``CQ_TAIL`` and returns them through
``CQ_HEAD``. The scoreboard checks every completion field bit for bit against
the reference model (tag, status, flags, phase, ring index, score, the four
coordinates, the CIGAR length and address), reads the CIGAR back from host
memory, compares it word by word and rescores it.

The memory model also checks the manager port: INCR bursts of 32-byte beats,
aligned start addresses, no burst across 4 KiB, at most 16 reads outstanding
with distinct IDs, WLAST on the last beat, and no written byte outside the
completion ring and the jobs' CIGAR buffers. Assertions check that no port is
active during reset, that control outputs are never unknown after reset, and
that AR, AW and W hold their payload until accepted.

A traceback job must complete OK unless its steps per core exceed half of the
raw store capacity, or a raw record is wider than a store word (64 PEs with a
32 KiB store), where TB_OVERFLOW is also accepted. In the second case a run of
raw records can overflow the store's backlog on a short job. In error tests the
allowed statuses and the ``retried`` bit are set per job.

A test that injects no fault ends by reading ``RAS_CORR``, ``RAS_UNCORR`` and
``RAS_LOG_COUNT``, which must all be 0, and fails if the ras bit of
``IRQ_STATUS`` was ever seen set. Because every test starts ``msw_top`` from a
random state, this checks that a healthy run raises no RAS event whatever the
memories held at reset.

.. list-table:: Top-level tests (bench ``dv/top``)
   :header-rows: 1
   :widths: 24 76

   * - Make test
     - Checks
   * - ``top_regs``
     - Reset values, read-only, write-only and unmapped addresses, field
       widths, W1C, and a read and a write in the first cycle after reset
   * - ``top_smoke``
     - One local traceback job on a two-core group, end to end
   * - ``top_two_core``
     - Eight two-core jobs over several passes in all modes, some score-only
   * - ``top_one_core``
     - Twelve one-core jobs submitted with one tail write
   * - ``top_groups``
     - Groups of 1, 2, 4, 8 and 16 cores
   * - ``top_modes``
     - Every mode with and without traceback on one and two cores, three
       passes and more
   * - ``top_random``
     - 24 random jobs with substitutions and indels, random groups up to four
       cores, random matrices and penalties, random memory latency and
       back-pressure, and host idle cycles
   * - ``top_random_seed2``
     - ``top_random`` on seed 2
   * - ``top_corner``
     - Leading insertion and deletion, column -1 start in local mode, free
       target ends, an all-N local query with and without traceback, optima
       on both band edges and in the spill row, a global job at the
       saturation floor across pass wraps, CIGAR_OVERFLOW, every INVALID rule
       and NO_CORES with a core isolated
   * - ``top_spill_stall``
     - Two-core jobs with a 256-column band over five passes while one-core
       jobs with long targets load the shared buffer and the memory is slow
   * - ``top_query_latency``
     - Twelve-pass jobs whose query slices are fetched under latencies up to
       300 cycles and heavy back-pressure
   * - ``top_err_desc``
     - SLVERR and DECERR on a descriptor fetch: ``DQ_ERROR``, ``DQ_HEAD``
       stopping at the entry, the interrupt, and the restart on clear
   * - ``top_err_desc_beat``
     - Only the second beat of entry 5, 0 or 7 fails inside one burst of
       eight descriptors: ``DQ_ERROR`` names that entry, ``DQ_HEAD`` stops
       there and the entries before it complete
   * - ``top_err_seq``
     - SLVERR on a sequence fetch once (retried to OK) and always
       (DMA_SLVERR, retried), and DECERR (DMA_DECERR, no retry)
   * - ``top_err_cigar``
     - The same three cases on CIGAR writes
   * - ``top_err_cpl``
     - SLVERR and DECERR on a completion write: ``CQ_ERROR``, ``CQ_TAIL``
       held before the entry, the rewrite on clear, and one completion per job
   * - ``top_cpl_wait``
     - Finished jobs wait behind a completion writer stopped by SLVERR for
       several times their watchdog limit, then complete OK once, without a
       retry, after the host clears ``CQ_ERROR``
   * - ``top_watchdog``
     - Sequence reads held past the watchdog limit of both runs give WATCHDOG
       with ``retried``, and the cores run the next job. A stopped group waits
       for its outstanding reads, so held reads are answered late, one run at
       a time.
   * - ``top_watchdog_hold``
     - The memory holds every target read of a two-core job whose watchdog
       limit is short, or of a one-core job at builds of fewer than eight
       cores, where the two runs of a two-core job would hold every core. The
       job completes WATCHDOG with ``retried`` while the reads are held, the
       RAS log holds a WATCHDOG entry for each run, and a job on every core
       does not start until the reads are released. A second job's reads are
       never released: a one-core job still runs on a free core, the job on
       every core waits, and a reset ends the test.
   * - ``top_commit_race``
     - The completion write's B response is held after the commit, past the
       watchdog limit and across an abort of the job's tag: the job completes
       OK exactly once and ``CQ_TAIL`` waits for the B response
   * - ``top_late_beats``, ``top_c2p16s32_late_beats``
     - Four pairs of jobs on slot 0 alone (every other core isolated) under a
       memory of 50 to 100 cycles that gives about one read beat in four
       cycles. The first job of a pair has its band at the start of a
       16 KiB window (semi-global, score-only semi-global, local with a
       traceback), the second aligns at the end of its own window, once as a
       two-pass job. Both match the model, the first job's completion is
       written only after every read of its run has returned, no read of its
       window follows that write, and ``STATUS.idle`` returns afterwards
   * - ``top_abort_settle``, ``top_c2p16s32_abort_settle``
     - Dropped jobs on one core and on a two-core group, with and without a
       traceback, whose query reads from slice p\ :sub:`Z` + 2 on are held
       by the memory, each with the next job of its slot queued behind it.
       A job is aborted by tag once ``PERF_CELLS`` holds its cells and its
       CIGAR is written and answered, or two periods later for a score-only
       job, while the held read is open and no completion of the job has been
       written. It completes once, ABORTED with ``retried`` clear and every
       result field 0. When the reads are released inside the stop's wait of
       2 * ``WDOG_LATENCY`` + 64 cycles, the completion follows the release
       and the RAS log stays empty. When they are held past it, the
       completion is written after the wait with the read still open, the
       RAS log holds one WATCHDOG entry of the DMA and the next job waits. In
       both, the next job reads nothing before the release and completes with
       the model's result, and ``STATUS.idle`` returns
   * - ``top_load_once``, ``top_c2p16s32_load_once``
     - One-core jobs of two and three passes with W = 1,024, Nt = 100 and the
       band 300 to 1,000 diagonals left of the window, in the three modes,
       the first submitted while the shared buffer initializes. Each
       completes with the model's result within 2 * (P * 1,024 + Nq + Nt) +
       2,000 cycles, under a watchdog that cannot expire
   * - ``top_c2p16s32_exokay_desc``, ``top_c2p16s32_exokay_seq``,
       ``top_c2p16s32_exokay_cigar``, ``top_c2p16s32_exokay_cpl``
     - EXOKAY on every beat of the descriptor read, on every beat of the
       sequence reads, on the B responses of the CIGAR writes or on the B
       response of the completion write. The job completes OK with the
       model's result and ``retried`` clear, ``DQ_ERROR``, ``CQ_ERROR`` and
       the error bits of ``STATUS`` and ``IRQ_STATUS`` stay 0, ``CQ_TAIL``
       passes the entry, and the RAS counters and log stay empty
   * - ``top_c2p16s32_cpl_continue``
     - A ring of four entries whose entry 0 is answered SLVERR once. Entries
       1 and 2 are written at once with their contents and phase, while
       ``CQ_TAIL`` stays 0 and ``CQ_ERROR`` reads 0x5. After the clear only
       entry 0 is written again and ``CQ_TAIL`` moves to 3
   * - ``top_c2p16s32_cpl_continue2``
     - The same with entries 0 and 1 failed and entries 2 and 3 written
       behind them, then a fifth completion held while the ring is full and
       written once ``CQ_HEAD`` advances
   * - ``top_abort``
     - Abort by tag of a running job, an abort that matches no job, and
       ``ABORT_ALL`` of three jobs
   * - ``top_abort_restart``
     - A one-core job starts on core 0 and long score-only jobs then occupy
       every other core and load the shared buffer, so three more one-core
       jobs queue for core 0. The first is aborted while it computes and the
       next two as soon as their target fetch starts, 0 to 25 cycles later,
       under a memory of 3 or 40 cycles with gaps in the read data. The
       fourth job completes bit-exact, in each of six trials.
   * - ``top_drain``
     - Drain with descriptors waiting: ``STATUS.draining``, the drain_done
       interrupt, no dispatch while drained, and resumption
   * - ``top_reset``
     - Reset in mid-traffic, a register read in the first cycle after it, and
       new jobs afterwards
   * - ``top_crc``
     - Ring-link bit errors at one per 300 flits on every link with results
       still bit-exact and the errors logged
   * - ``top_crc_seed3``
     - ``top_crc`` on seed 3
   * - ``top_link_fail``
     - The clockwise wire of a pair inside a two-core and then a four-core
       run is held at one idle flit past the replay failure limit and
       released 400 cycles after ``RAS_LINK_DOWN`` shows the pair. Each run
       fails with LINK_ERROR, the RAS log holds one LINK_FAIL entry with the
       pair and the slot, ``RAS_LINK_DEAD`` stays 0, and the retry completes
       bit-exact with ``retried``. A third job's retry, which avoids the
       first held pair, meets a second one and completes LINK_ERROR with
       ``retried``. Later random jobs are bit-exact.
   * - ``top_link_fail_crc``
     - The two transient faults of ``top_link_fail``, each with the wire held
       at a flit whose CRC is bad, which the receiving stop sees on every
       cycle of the hold. Each run fails with LINK_ERROR and its retry is
       bit-exact, and the RAS log holds one LINK_CRC and one LINK_FAIL entry
       for each pair and run. Later random jobs are bit-exact.
   * - ``top_link_dead``
     - A wire of pair 0 is held for good under a whole-ring job. The run
       fails, the retry waits, and ``RAS_LINK_DEAD`` shows the pair 16,384
       cycles (within 100 before and 200 after) after ``RAS_LINK_DOWN`` did,
       when the job completes LINK_ERROR. Jobs of up to half the ring then
       avoid the pair and are bit-exact, and a whole-ring job completes
       NO_CORES before and after the wire is released, until the host writes
       ``RAS_LINK_CLEAR``. The next whole-ring job is bit-exact.
   * - ``top_link_outside``
     - Two global jobs of half the ring walk back over three passes while
       both wires of a pair on the other half, on the route that a
       counter-clockwise wrap handoff would take, are held. Both jobs are
       bit-exact without ``retried``, ``RAS_LINK_DOWN`` stays 0 and the RAS
       log stays empty.
   * - ``top_link_crc_burst``
     - Batches of six random jobs, up to six batches, while every wire has
       bursts of two to five consecutive corrupted flits, until at least 20
       bursts have started on a credit return and 20 have a credit return
       later in the burst. Every
       result is bit-exact, no pair goes down and no LINK_FAIL is logged.
   * - ``top_link_queued``
     - The clockwise wire of pair 1 inside a whole-ring run is held until
       stop 1 reports the run, then released at once. Once the run's cores
       have stopped and stop 1 has handed core 1 every flit that the run
       left on its clockwise receiver, stop 1's clockwise deliveries are
       held and stop 0 injects five flits of the failed run in place of its
       idle core, two for core 1 and three for core 2. The retry starts on
       the same slot under another epoch and runs for 300 cycles with the
       old flits queued in stop 1 before the deliveries resume. The retry
       completes bit-exact, no flit of the failed run is written into
       stop 1's clockwise end or handed to core 2, and the RAS log holds one
       LINK_FAIL entry.
   * - ``top_c4p16s32_link_*``
     - The six tests above at 4 cores of 16 PEs with 32 KiB stores, where
       the four-core run and the whole ring are one group and half the ring
       is two cores
   * - ``top_sram_single``
     - Single-bit flips in target words of running jobs: results unchanged
       and ``RAS_CORR`` counting. The words are ones that only the passes
       after the first read, flipped once the target has landed, so that the
       jobs read them at every PE count.
   * - ``top_sram_double``
     - One double-bit flip in a running job, placed as in
       ``top_sram_single``: the job completes OK with exact results or with
       MEM_ERROR, never as good with wrong data, and ``RAS_UNCORR`` counts
   * - ``top_corr_once``
     - Four global one-core jobs whose walk ends at the first step. Each
       flips one bit of store word 0 to 3 of lane 5 as soon as it is
       written, and the first also flips one bit of target word 2 between
       its bank write and its first read. ``RAS_CORR`` and the log's
       CORRECTED entries count each location once per run.
   * - ``top_cigar_poison``
     - The memory stalls writes while a one-core job walks, so its 108 CIGAR
       words wait in the staging area, where two bits of each are flipped.
       The same is done on the retry, which must complete MEM_ERROR with
       ``retried``.
   * - ``top_store_double``
     - Double-bit flips in one core's traceback store during a 16-core
       traceback job: the run fails on the walk's read, is retried on the same
       cores and completes OK with exact results
   * - ``top_store_neighbour``
     - One-core local jobs whose alignment starts near row 40 or ends 50 rows
       before the query's end. The walk's blocks are counted from the
       store's first written step, which can come before the first step
       with a cell, and the lane layout is read from the block index entries
       as they are written. A double-bit error goes into the last lane of
       the block before the walk's first block, or into the first lane of
       the block after its last when the walk ends on that block's last
       step, as soon as the shared word is written. Three jobs on each side
       complete OK, bit-exact and without ``retried``, each with
       ``RAS_UNCORR`` at 1 and one UNCORRECTED entry of core 0's store.
   * - ``top_gap_wrap``
     - One- and two-core jobs, global and semi-global, whose path crosses the
       wrap into pass 1 or 2 inside an F gap of six rows, or right before or
       after a D run in the last row of the previous pass or the first row of
       the pass. The job is drawn again until the model's CIGAR places the gap
       so.
   * - ``top_wdog_handoff2``, ``top_wdog_handoff16``
     - A global walk over two passes and a half of a two-core and a 16-core
       group. A calibration run records when each counter-clockwise
       handoff is on the ring (the two-core group's wrap handoffs go
       clockwise and are not recorded), and a second one, whose held query
       read is released 7 cycles later, must show each of them exactly 7
       cycles later. Trial 0 measures the expiry's offset from the limit,
       read from the RAS log's cycle stamp. Four trials then each take the limit
       nearest another handoff and move the release of the held query read
       so that the handoff's first cycle on the ring comes 0 to 3 cycles
       before the expiry. Each must land within 4 cycles, and each retry
       completes bit-exact with ``retried``.
   * - ``top_step_count``
     - One-core jobs with a 128-column band and two-core jobs with a
       256-column band over six passes, in every mode, on a memory of 2
       cycles. ``PERF_ACTIVE`` must equal the sum over the group's PEs of
       the steps from their first to their last cell by the wavefront
       schedule (s = p·T + 2r + m), which the reference model gives, and
       ``PERF_CELLS`` the model's computed-cell count.
   * - ``top_c2p16s32_*``, ``top_c4p32s64_*``, ``top_c8p64s32_*``
     - ``smoke``, ``groups``, ``modes``, ``random``, ``corner``, ``err_seq``
       and ``reset`` at 2 cores of 16 PEs with 32 KiB stores, 4 cores of 32
       PEs with 64 KiB and 8 cores of 64 PEs with 32 KiB. ``groups`` asks for
       every group size up to 16, and a group larger than the build
       completes NO_CORES.
   * - ``top_c8p64s32_store_behind``
     - Six jobs of unrelated sequences in the three modes on one- and
       two-core groups at 8 cores of 64 PEs with 32 KiB stores, where a
       raw record spans store words. The bench counts the cycles in which
       each store holds the lane array back. At least one job must be held
       back, and every job completes OK and bit-exact.
   * - ``top_perf_score16``
     - Target: 16-core score-only job, 8,192-base query, 2,048-column band.
       Prints the active-PE ratio (``PERF_CELLS`` / ``PERF_ACTIVE``), which
       must reach 90%, and the whole-job ratio (``PERF_CELLS`` /
       (``PERF_CYCLES`` x 1024)). ``PERF_CELLS`` must equal the model's
       computed-cell count, and ``PERF_ACTIVE`` the PE spans of the
       schedule as in ``top_step_count``.
   * - ``top_perf_onecore16``
     - Target: 16 one-core local traceback jobs, 300-base queries,
       1,024-column windows with a 1,024-column band (lo = -150), memory
       latency 200 cycles. Lane utilization is the computed cells over
       1024 times the cycles from the first descriptor read to the last
       completion's B response, and must reach 65%. ``PERF_ACTIVE``, read
       after the last completion, must reach the sum of the 16 jobs' PE
       spans of the schedule. It is not checked for equality, because the
       cores stall on the memory and a stalled PE counts in every cycle.
       The excess is printed as PE cycles of stalls.
   * - ``top_perf_score16_band``
     - Target: the job of ``top_perf_score16`` with S = 32, measured and
       checked in the same way, the schedule taken at the model's offsets.
       The period grows to 2,248 steps by D = 32. The path stays near the
       band's centre, so the model moves the band by at most 8 columns over
       the eight passes.
   * - ``top_perf_onecore16_band``
     - Target: the jobs of ``top_perf_onecore16`` with S = 32, measured and
       checked in the same way, the schedule taken at the model's offsets.
       Each path lies near diagonal 0, so the model moves the band left by
       the full step of 32 from pass 2 on (offsets -150, -150, -182, -214,
       -246), and every result is checked against the model. The lane
       utilization comes from the model's cell count and the memory's cycle
       stamps, not from ``PERF_ACTIVE``.
   * - ``top_crc_cost``
     - Target: the 16-core score-only job with and without one ring-link
       error per 10,000 flits on every link, after a small first job that
       takes the start-up delay after reset. The extra cycles must stay
       within 3%, with the result bit-exact.
   * - ``top_walk_rate_gap``, ``top_c4p32s128_walk_rate_gap``,
       ``top_c4p16s128_walk_rate_gap``
     - Target: one local job of 768 query bases in a 240-column band whose
       match runs of 60 to 100 bases alternate with gap runs of 25 to 45
       (the fixed walk of ``walk_rate_gap``), alone on the cores after the
       shared buffer's fill, at the default build and at 4 cores of 32 and
       of 16 PEs, all with 128 KiB stores. The result must match the model
       and the walk must make its 860 moves at one a cycle, counted from its
       first move to its last on the core that runs it. The stalls are
       printed by cause. A known issue at every build.

Adaptive band tests
~~~~~~~~~~~~~~~~~~~

The adaptive band tests run at the default build and at 4 cores of 16 PEs
with 32 KiB stores (``top_c4p16s32_band_*``). Every job's expected offsets,
score, end cell and CIGAR come from the reference model with the job's S and
rows per pass, and the bench writes S into ``band_shift``. Each job is
printed before it is submitted, as ``band case`` with its descriptor fields,
the model's pass offsets and its expected result, so a failing completion
can be replayed from the log. Outside ``top_band_unreached``, a job whose
expected global or semi-global score is NEG_INF fails the test.
The cases are built so that the model shows the rule under test (a move of
exactly D, a hold, a clip at the reach limit, a path placed across a wrap),
and the test fails if it does not.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Make test
     - Checks
   * - ``top_band_drift``
     - Drifting pairs on one and four cores (one and two at 16 PEs) with
       W = 128, S = 16 and 64, in every mode. The path drifts about 110
       columns from its first diagonal, and the pair is drawn again until
       the model's static band at the same width, at the job's offset or
       centred on the end diagonal, scores lower.
   * - ``top_band_drift16``
     - The same on a 16-core group with a 3,584-base query, at the default
       build only.
   * - ``top_band_spill``
     - One core, W = 2,048, S = 64, the path 124 steps off the band's
       centre, so the first decision moves by 64: to the left in local and
       semi-global mode and to the right in local mode (finding 23). Also
       run at 4 cores of 32 PEs (``top_c4p32s64_band_spill``).
   * - ``top_band_detach``
     - Semi-global, W = 32, S = 64, pairs drifting either way (finding 24).
   * - ``top_band_reach``
     - Global, Nq = Nt = 16 passes of one core, W = 32, S = 64, a path
       drifting right by 8% while the end cell is on diagonal 0. The model's
       offsets must meet the upper reach limit (finding 25). One traceback
       and one score-only job.
   * - ``top_band_passes``
     - One core, a 4,800-base semi-global query, 300 passes at 16 PEs and 75
       at 64 (finding 26). W = 16 is used where the model of the traceback
       code fits the pointers in 95% of the store, else W = 8, and the job
       must complete OK.
   * - ``top_band_column0``
     - Local and global, W = 4N, S = 8, lo = 1 - 2N (N = PES_PER_CORE), with
       an 8-base match at the end of pass 0 that moves pass 2 left by 8 to
       start below column 0, and a 40-base match from (2N, 0). At 16 PEs
       this is finding 27's case, and the local path must start at row 2N.
   * - ``top_band_window``
     - A query three times longer than the target window. Semi-global at the
       upper reach limit, where every pass from 2 on must sit at its limit,
       and local, where the band leaves the window (finding 28).
   * - ``top_band_rules``
     - A semi-global decision row without a computed cell and a local one
       of zeros, both placed so that a move would lose the path, and the
       first decision capped at +16 and at -16 on a 128-column band, with
       the path then jumping 30 diagonals out of the static band.
   * - ``top_band_invalid``
     - Global and semi-global descriptors at both reach limits of pass 1 and
       one past each, which complete INVALID, and S = 64 and 65.
   * - ``top_band_walk``
     - Walks that cross the wrap into pass 3 with a moved offset, along a
       diagonal and inside an insertion, on one core and on two, in every
       mode. The pair is drawn again until the model's CIGAR crosses so.
   * - ``top_band_retry``
     - A two-core job that loses pair 0 in its first run and a one-core job
       whose CIGAR writes are held until the watchdog stops its first run.
       Both complete bit-exact with ``retried``.
   * - ``top_band_abort``
     - A host abort in the middle of a one-core adaptive job, then the same
       job again on the idle cores.
   * - ``top_band_overflow``
     - Unrelated sequences, W = 1,024, S = 64 on one core, which the model of
       the traceback code overflows, complete TB_OVERFLOW with the exact
       score and end cell.
   * - ``top_band_unreached``
     - Global and semi-global jobs of three to five passes against windows
       of up to 2N bases, drawn until the model's end cell holds NEG_INF:
       one of each mode on one core, a semi-global one on two cores and a
       global score-only one. Each completes UNREACHED with score NEG_INF
       and the other result fields 0, and its CIGAR buffer, filled with a
       pattern, is left unchanged. An adaptive and a static job on the same
       two cores then complete bit-exact.
   * - ``top_band_step_count``
     - ``PERF_ACTIVE`` of adaptive jobs, as ``top_step_count`` checks it for
       static ones, with the schedule at the model's offsets. Drifting
       pairs of four and a half passes with S = 16 and W = 64 (32 at 16
       PEs) on one and two cores, one job at a time on a memory of 2
       cycles. In local mode the band moves right and the window ends at
       Nq + lo, so some PE's last row has a cell at the descriptor's offset
       and none at its pass's. In global mode, and in semi-global mode on
       two cores, lo lies a quarter band right of the end diagonal, so the
       reverse holds. Semi-global on one core follows a path to the right
       with the window cut a quarter band past its end. Each pair is drawn
       again until the schedule at the model's offsets differs from the one
       at lo.

The jobs of ``top_band_retry``, ``top_band_abort``, the capped decisions of
``top_band_rules`` and the drifting pairs need the adaptive band, because
the static band at the same width scores lower. The static band gives the
expected result for ``top_band_spill``, ``top_band_overflow``, the held
decisions of ``top_band_rules`` and, at 16 PEs, the walks of
``top_band_walk``. These also passed on the RTL before the adaptive band was
built, which ignored ``band_shift``, so alone they would not show that the
spill range, the overflow, the holds and the walker's offsets work; they do
so together with the tests that need the band. Every adaptive band test
passes in ``make test`` on this release.

Measured two at a time on the shared 8-core machine, each test at 4 cores
of 16 PEs takes 10 s to 80 s, and each at the default build 15 s to 2 minutes,
except ``top_band_drift`` (about 4 minutes for 14,000 simulated cycles) and
``top_band_drift16`` (about 2.5 minutes alone for 114,000 cycles).

Z-drop tests
~~~~~~~~~~~~

The Z-drop tests run at the default build and at 4 cores of 16 PEs with
32 KiB stores (``top_c4p16s32_zdrop_*``). Each job's expected completion,
``dropped`` and ``drop_row`` included, comes from the reference model with
the job's threshold, and the bench writes the threshold into bits 31:16 of
the descriptor's word 0x04. The cases are placed with the model: a test
fails when the model does not put the drop row, the end cell or the lost
block where the case needs it, so a change of the model cannot move a case
silently. With ``+zdrop_off`` every job runs at Z = 0, which checks the
cases on a design that ignores the field.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_zdrop_pairs``
     - Pairs with a good prefix followed by unrelated sequence on 1, 2, 4
       and 16 cores (4 at the small build), in three modes, with traceback
       and score-only, static and adaptive, and drops on a one-word CIGAR
       buffer that the trailing soft clip overflows. Also on seed 2 with
       drawn memory latency and host stalls, at the small build only
       (``top_c4p16s32_zdrop_pairs_traffic``)
   * - ``top_zdrop_rows``
     - Drop rows at a core's first row, at a pass's first row, in pass 0,
       in the last pass, at the last row and at row 1 against B at row 0
   * - ``top_zdrop_high``
     - A threshold that never drops gives exactly the completion of Z = 0
       on the same pair, each job beside its twin: the examples of the
       interface specification (Z-drop), the ACGT / ACGTA global case at
       Z = 0, 1 and 65535, random pairs on one and two cores and an
       adaptive global job that ends UNREACHED
   * - ``top_zdrop_ties``
     - A row best equal to H\ :sub:`B` (no replacement, the test applies),
       rows with no computed cell before and after the band's path, and a
       large e times a far diagonal, with the product above 65535
   * - ``top_zdrop_cells``
     - ``PERF_CELLS`` of a dropped job, one job at a time, equal to the
       model's cells of passes 0 to min(p\ :sub:`Z` + 1, P - 1), and
       ``PERF_ACTIVE`` between the schedule of those passes and that of one
       more pass, with the example of Passes and transfers. Also on seed 2
       with drawn memory latency and host stalls, ``PERF_ACTIVE`` unchecked,
       at the small build only (``top_c4p16s32_zdrop_cells_traffic``)
   * - ``top_zdrop_latency``
     - Dropping jobs at 200 to 320 cycles of memory latency with random
       gaps, each followed at once by a job in the same slot, both exact,
       with ``PERF_CELLS``
   * - ``top_zdrop_slice_err``
     - A SLVERR, a DECERR and a double-bit error in query slices past the
       last pass: the dropped job completes good and not retried, the RAS
       log holds the responses, and a clean job follows in the slot
   * - ``top_zdrop_band``
     - Z with the adaptive band at S = 16 and 64, dropping and not, on one
       and two cores
   * - ``top_zdrop_retry``
     - A retry after a link failure with summary flits in flight, two
       watchdog retries (one held at the slice of the drop pass, one after
       the drop was relayed), a host abort and the same job again, and
       score-only drops
   * - ``top_zdrop_store``
     - Dropped jobs whose store loses a block before B's, B's own block, a
       block after B's step with a row at or before i\ :sub:`B`, and only
       blocks after row i\ :sub:`B`, on one core and on a two-core group,
       with the store's fill from the traceback code model
   * - ``top_c4p16s32_zdrop_wait``, ``top_c4p16s32_zdrop_wait2``
     - The read of a query slice after a dropped job's last pass held open
       well past the job's end, with and without a SLVERR, on one core and
       on a two-core group: the job commits only after the read returns,
       and the next job of its slot follows it. Small build only
   * - ``top_perf_score16_zdrop``, ``top_perf_onecore16_zdrop``
     - Targets: the throughput jobs with a threshold that never drops,
       measured as their Z = 0 versions, with the same completions

The unit benches check the pieces: the drop unit and the selection
(``zdrop_*``), the PE's row bests, the relay rule and the passes of a dropped
job in multi-core pass controllers (``lane_core_zdrop*``), the summary flits,
band events, end cell and lost row of the pass result (``lane_pass_result``),
the DMA's last pass and its held and dropped errors (``dma_zdrop_last``,
``dma_zdrop_error``), the store's lost row and the dropped walks
(``walk_zdrop*``, ``walk_band_lost*``), and the compression of jobs with
Z = 20 (``tbcode_zdrop_*``).

Run times
~~~~~~~~~

Several run lengths of the longest top-level tests follow from their
checks. The busy jobs of ``top_abort_restart`` have 16 passes of a core's
rows, which keeps every other core busy until at least 880 cycles after the
fourth job of each trial has completed. Note that the test does not check this itself.
``top_watchdog_hold`` waits 8,000 cycles for a full-width job that must not
start, about three times the 2,600 cycles that the job takes once the reads
are released. The test sees such a job only when it completes, so one that
started late in the wait would be missed. The transient link faults use
three-pass jobs, because the held wire stops the run in its first pass.

The table gives the processor time (user and system) of one run of ``make
build/test/<name>/result`` with the simulator set to one thread, and the
cycle of the last completion. The load average of the 8-core machine was 30
to 65 at the time, so the same run can take a quarter more or less processor
time.

.. list-table:: Run times of the longest top-level tests
   :header-rows: 1
   :widths: 40 30 30

   * - Make test
     - Processor time
     - Cycle of the last completion
   * - ``top_wdog_handoff16``
     - 229 s
     - 158,678
   * - ``top_wdog_handoff2``
     - 97 s
     - 33,094
   * - ``top_abort_restart``
     - 94 s
     - 20,712
   * - ``top_watchdog_hold``
     - 106 s
     - 18,284
   * - ``top_link_fail``
     - 76 s
     - 7,929
   * - ``top_link_fail_crc``
     - 93 s
     - 7,327
   * - ``top_c4p16s32_link_fail``
     - 31 s
     - 8,501
   * - ``top_c4p16s32_link_fail_crc``
     - 21 s
     - 5,956

Unit benches
------------

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Bench
     - Make tests
     - Unit
   * - ``dv/ref``
     - ``ref_selftest``
     - Reference model
   * - ``dv/common``
     - ``common_*``
     - SECDED, CRC, FIFO, arbiter and RAM wrapper
   * - ``dv/lane``
     - ``lane_*``
     - Processing element, lane array and pass controller
   * - ``dv/walk``
     - ``walk_*``
     - Traceback store and walker
   * - ``dv/tbcode``
     - ``tbcode``
     - Traceback code
   * - ``dv/sbuf``
     - ``sbuf_*``
     - Shared buffer
   * - ``dv/dma``
     - ``dma_*``
     - DMA engine
   * - ``dv/host``
     - ``host_*``
     - Host interface, scheduler and RAS manager
   * - ``dv/ring``
     - ``ring_*``
     - Ring stops and links
   * - ``dv/zdrop``
     - ``zdrop_*``
     - Z-drop row-best selection and drop unit, against the reference
       model's row rule (``ref_zdrop_*``), at 16 and 64 PEs, directed and
       random, two of them from a random start state

Ring bench
----------

The ring bench connects four stops in a ring, drives every injection port and
takes every delivery port with random flits and ready, and corrupts the wires
between the stops. Its scoreboard keeps the flits of every source,
destination and direction in order. A flit may be lost only when a pair on its
route went down while it was queued or was sent into a down pair, and every
flit that arrives must be the oldest one still expected after those losses.
The slot and epoch of every lost flit must appear in a link failure report of
an end of its pair, and each ``link_fail`` output must come in the cycle of
its RAS_LINK_FAIL event with the same slot and epoch. In the tests that stop
the traffic over a pair while it is down, a flow that lost a flit takes no
flit sent before the pair came back up. The tests of corrupted flits check
that no pair goes down and no flit is lost.

The bench also keeps, for every end, the slot and epoch of each of its
RAS_LINK_FAIL events until it starts a run of that slot and epoch at the
stop, and fails a test when the end's transmitter takes a flit of one of
them. Random flits avoid the runs that an up end on their route blocks, a
flit that meets such an end anyway may be lost there, and the failure tests
start a run of every slot and epoch at every stop once a pair is up again.

.. list-table:: Link failure tests (bench ``dv/ring``)
   :header-rows: 1
   :widths: 24 76

   * - Make test
     - Checks
   * - ``ring_short_break``
     - A wire broken for five replay timeouts costs replays only. Nothing is
       lost and no pair goes down.
   * - ``ring_crc_credit_burst``
     - Bursts of two to five consecutive corrupted flits on every wire, at
       least 20 starting on a credit return and 20 with a credit return later
       in the burst. ``ring_credit_error`` corrupts a credit return and up to
       three flits after it, so it covers only the first case.
   * - ``ring_fail_full``
     - Stop 0's counter-clockwise buffers fill, then the clockwise wire of
       pair 0 breaks while stop 0 sends. The window holds 16 flits on both
       VCs and flits wait at least 100 cycles to enter the pair. The pair
       goes down 120 to 212 cycles after the break and discards all of it,
       the down end takes every local flit within four cycles once its held
       flits are gone, and the pair comes up within 64 cycles of the release
       and then carries random traffic.
   * - ``ring_fail_dead``
     - The counter-clockwise wire of pair 1 stays broken for 8,000 cycles of
       random traffic. The pair goes down once and stays down, and every
       flow that does not cross it is delivered whole.
   * - ``ring_fail_handshake``
     - Twelve trials over every pair and both wires. The broken wire is
       released while one end waits, both wires then lose three flits in ten
       for 20 to 185 cycles, and in every third trial the wire breaks again
       after one end is up. Reset flits are lost and reach ends that are
       already up, and the pair comes up within 64 cycles of the last fault.
   * - ``ring_stale_reset``
     - The counter-clockwise end of pair 0 sends to stop 0, fails, restarts
       on stop 0's reset and fails again while stop 0 still waits. Flits of
       its ended period reach stop 0 in the cycles before it goes down, and
       its resets of the next generation are lost for 60 cycles. Once the
       wires are clean the pair must come up in one handshake and stay up,
       with no flit lost while it is up and the checkers' counts and windows
       intact. This is the reset model's counterexample 3.
   * - ``ring_fail_queued``
     - Four flits of a run wait in stop 1's clockwise VC0 buffer behind a
       flit for stop 1 that stop 1 does not take, while the clockwise wire of
       pair 1 breaks under three flits of the same run from stop 1. Stop 1
       reports the run, and the pair comes up with the five flits still
       queued. The retry starts under the next epoch and queues five flits
       behind them. Once stop 1 takes its flits, no flit of the failed run
       is written into stop 1's replay buffer or reaches stop 2, and the
       retry's five flits arrive. A run of the failed run's slot and epoch
       started afterwards passes the pair again.

Cover points
------------

The cover points are cover properties, and one covergroup for the completion
writer, in modules of ``dv/cover``, bound into the units from outside, so no
unit or checker file changes. Every coverage bench binds them, and ``make coverage`` counts each
point from the merged coverage data, because Verilator's ``get_coverage()``
returns 0. A covergroup bin is named ``group.coverpoint.bin``. A point that is
not hit fails the step unless ``coverage/cover_points.txt`` lists it with its
reason. Each point names the test meant to hit it.

.. list-table::
   :header-rows: 1
   :widths: 38 34 28

   * - Cover point
     - Statement
     - Test
   * - Jobs started on groups of 1, 2, 4, 8 and 16 cores
     - ``cov_group_one`` to ``cov_group_sixteen`` (pass controller)
     - ``top_groups``
   * - Jobs started in each mode, with and without traceback
     - ``cov_mode_local``, ``cov_mode_global``, ``cov_mode_semi``,
       ``cov_job_traceback``, ``cov_job_score_only``
     - ``top_modes``
   * - Every status code from 0 to 10, OK with and without traceback
     - ``cg_completion.status``, ``cg_completion.kind`` (completion writer)
     - ``top_corner``, ``top_err_*``, ``top_watchdog``, ``top_abort``,
       ``top_cigar_poison``, ``top_link_fail`` and ``top_link_dead``
       (LINK_ERROR)
   * - UNREACHED
     - ``cg_completion.status.unreached``
     - ``top_band_unreached``
   * - TB_OVERFLOW and CIGAR_OVERFLOW
     - ``cg_completion.status.tb_overflow``,
       ``cg_completion.status.cigar_overflow``
     - ``top_corner``
   * - ``retried`` set on a good and on a failed completion
     - ``cov_retried_ok``, ``cov_retried_failed``
     - ``top_err_seq``, ``top_err_cigar``
   * - Retried run dispatched
     - ``cov_retry_dispatch`` (scheduler slot)
     - ``top_err_seq``, ``top_store_double``
   * - Empty local result, traceback and score-only
     - ``cov_empty_traceback``, ``cov_empty_score_only``
     - ``top_corner``
   * - Phase bit after a completion ring wrap
     - ``cov_phase_wrap``
     - ``top_random``, ``top_err_cpl``
   * - Host abort while a job runs, walks, writes its CIGAR, waits for the
       CIGAR responses, stops, waits for its retry and waits for its
       completion
     - ``cov_abort_run``, ``cov_abort_walk``, ``cov_abort_flush``,
       ``cov_abort_flushed``, ``cov_abort_stopping``, ``cov_abort_retry``,
       ``cov_abort_complete`` (scheduler slot)
     - ``top_abort``, ``top_abort_restart``, ``top_commit_race``,
       ``host_abort_phases``
   * - Watchdog expiry during the walk
     - ``cov_watchdog_walk``
     - ``top_wdog_handoff2``, ``top_wdog_handoff16``, ``host_wdog_walk``
   * - Drain while a retry waits
     - ``cov_drain_retry`` (scheduler)
     - ``top_drain``
   * - Ring-link CRC error, two corrupted flits in a row, and a corrupted
       flit that carried a credit return followed by the replay request
     - ``cov_crc_error``, ``cov_crc_consecutive``,
       ``cov_crc_credit_return`` (link receiver)
     - ``top_crc``, ``top_crc_seed3``, ``top_link_crc_burst``
   * - Replay after a NAK and after a time-out
     - ``cov_replay_nak``, ``cov_replay_timeout`` (link transmitter)
     - ``top_crc``, ``top_crc_seed3``
   * - Flits passing an isolated core's ring stop
     - ``cov_isolated_bypass`` (ring router)
     - ``top_corner``
   * - Walk handed back across a pass wrap in the E and in the F state
     - ``cov_handoff_e_wrap``, ``cov_handoff_f_wrap`` (walker)
     - ``top_gap_wrap``
   * - Local path starting at a ZERO cell and at column -1
     - ``cov_local_start_zero``, ``cov_local_start_column``
     - ``top_corner``, ``top_random``
   * - Semi-global path starting in row -1 with a free target start
     - ``cov_semi_start_row``
     - ``top_corner``, ``top_modes``
   * - Z-drop: a completion with ``dropped`` in each mode, and a drop row
       on a core's first row and on a pass's first row
     - ``cov_cpl_drop_local``, ``cov_cpl_drop_global``,
       ``cov_cpl_drop_semi``, ``cov_cpl_drop_core_start``,
       ``cov_cpl_drop_pass_start`` (DMA, from the completion and its
       descriptor)
     - ``top_c4p16s32_zdrop_pairs``, ``top_c4p16s32_zdrop_rows``
   * - Z-drop: a summary late enough that the step sequence waits for its
       relay, a drop, a drop in the last pass and a drop on a group
     - ``cov_zdrop_late_summary``, ``cov_zdrop_dropped``,
       ``cov_zdrop_dropped_last_pass``, ``cov_zdrop_dropped_multicore``
       (pass controller)
     - ``lane_core_zdrop_late``, ``lane_core_zdrop``, ``lane_core_zdrop4``
   * - Z-drop: a row best without a computed cell, and a dropped job's
       count ended at its row's last cell or after it
     - ``cov_row_best_empty``, ``cov_stop_at_row_end``,
       ``cov_stop_after_row_end`` (PE)
     - ``lane_core_zdrop``, ``lane_core_zdrop_late``
   * - Z-drop: a dropped walk from B with its trailing clip, and a kept walk
       of a job with Z above 0, in each mode
     - ``cov_drop_local``, ``cov_drop_semi``, ``cov_drop_global``,
       ``cov_kept_local``, ``cov_kept_semi``, ``cov_kept_global`` (walker)
     - ``walk_zdrop``, ``walk_zdrop_64``
   * - Z-drop: an error on a slice past the last pass discarded, and one
       released once its pass is known to run
     - ``cov_error_dropped``, ``cov_error_released`` (DMA checker)
     - ``dma_zdrop_error``
   * - Z-drop: a commit waiting for the slot's reads and cores, and an abort
       during that wait
     - ``cov_settle_wait``, ``cov_abort_settle`` (scheduler slot)
     - ``top_c4p16s32_zdrop_wait``, ``top_zdrop_retry``, ``top_abort_settle``
   * - Best cell on the band's left and right edge
     - ``cov_best_left_edge``, ``cov_best_right_edge`` (pass controller)
     - ``top_corner``
   * - Best cell in the last row of a pass, which is spilled
     - ``cov_best_spill_row``
     - ``top_corner``
   * - H at the saturation floor
     - ``cov_saturation_floor`` (processing element)
     - ``top_corner``
   * - Local query of N bases only, loaded up to its last row
     - ``cov_all_n_local`` (pass loader)
     - ``top_corner``
   * - Descriptor ring wrap
     - ``cov_descriptor_ring_wrap`` (descriptor fetch)
     - ``top_abort_restart``
   * - Read data interleaved across IDs, and a read burst ending at a 4 KiB
       boundary
     - ``cov_read_interleaved``, ``cov_read_burst_4k_end`` (top ports)
     - ``top_random``, ``top_query_latency``
   * - Corrected and uncorrectable shared-buffer errors
     - ``cov_sbuf_corrected``, ``cov_sbuf_uncorrected`` (RAS manager)
     - ``top_sram_single``, ``top_sram_double``
   * - Uncorrectable traceback-store error
     - ``cov_store_uncorrected``
     - ``top_store_double``
   * - Uncorrectable lane of an unused block in a store word that the walk
       reads
     - none, the test checks the outcome
     - ``top_store_neighbour``
   * - Register access in the first cycle after reset
     - ``cov_register_after_reset``
     - ``top_regs``, ``top_reset``
   * - Adaptive band decision moving the band left, right, capped at D and
       held
     - ``cov_band_left``, ``cov_band_right``, ``cov_band_capped``,
       ``cov_band_held`` (band controller)
     - ``lane_core_band``, ``lane_core_band_hold``, ``top_band_rules``
   * - Adaptive band decision clipped at the low and the high reach limit
     - ``cov_band_clip_low``, ``cov_band_clip_high`` (band controller)
     - ``lane_core_band``, ``top_band_reach``, ``top_band_window``
   * - Step sequence waiting for the next pass's offset, the load waiting
       for it, and PE 0 waiting for its edge cell
     - ``cov_band_stall``, ``cov_band_load_wait``, ``cov_band_edge_wait``
       (pass controller)
     - ``lane_core_band_late``, ``lane_core_band_wide``
   * - Walker pass jump into a band shifted right and left, on a diagonal and
       in an insertion
     - ``cov_jump_diag_right``, ``cov_jump_diag_left``, ``cov_jump_up_right``,
       ``cov_jump_up_left`` (walker)
     - ``walk_band_diag``, ``walk_band_gap``, ``top_band_walk``

The cover points added for a global path with a leading insertion or
deletion (``cov_global_lead_insert``, ``cov_global_lead_delete``, walker),
sequence bases stored as codes 5 to 15 (``cov_query_code_high``,
``cov_target_code_high``, pass loader) and scores at the saturation floor
across a pass wrap (``cov_floor_across_wrap``, row source) are counted in
``make coverage`` like the others. The points that ``make coverage`` misses
are listed with their reasons in ``coverage/cover_points.txt``.

Results
-------

``make test`` runs every test of this plan on the RTL, the top-level ones
from a random initial state of ``msw_top``. Every test passes with each
completion bit-exact and a clean RAS state after every healthy run, except
those listed as known issues with their reasons. The measured targets are
given once, in the results table of the README, each with the make target
that measured it.
