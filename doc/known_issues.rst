Known issues
============

Work lands with the items below. A release has every feature built and no
known data corruption or hang. Each failing test stays in the suite and is
listed here with its reason.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``top_perf_onecore16``
     - Sixteen one-core jobs reach 64.02% (6,949 cycles) lane utilization against the
       65% target. Compute and the serial end of each job (walk, CIGAR
       responses, completion response) take longer than the budget allows.
   * - ``walk_rate``
     - The walker makes 0.93 moves a cycle on long diagonal runs at 64 PEs,
       against one move a cycle. Decoding two 64-PE records a cycle missed
       the clock by 1.2 ns, so one record a cycle is decoded. Splitting a
       block into six sub-segments with their starts in a block trailer
       would let six decoders run in parallel.
   * - ``walk_rate_16``
     - At 16 PEs a pass holds only 16 rows, and the fetcher does not refill
       the decoded blocks fast enough across pass jumps (0.85 moves a
       cycle).

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Target
     - Best figure
     - Measured by
   * - 16 one-core jobs, at least 65% lane utilization
     - 64.02% (6,949 cycles)
     - ``make test`` (``top_perf_onecore16``)
   * - Walker at one move a cycle
     - 0.93 (64 PEs), 0.85 (16 PEs)
     - ``make test`` (``walk_rate``, ``walk_rate_16``)
   * - Compressed store at most 50% of raw pointer bits
     - met at 256 columns (``make tbcode``: 46.2% local, 43.5% global,
       45.1% semi-global); 56.8% to 59.0% for a 128-column band at 64 PEs
     - the 128-column figures were run by hand with the compression bench,
       ``make tbcode`` runs the 256-column case
   * - Line and branch coverage of 90% with the test plan's cover points
     - 98.9% of lines and 95.5% of branches from the unit benches, with
       ``msw_core`` at 4 of 11 lines and ``msw_top`` at 3 of 9; no cover
       point is declared
     - ``make coverage``
   * - Timing at 360 MHz, slow corner
     - 200 ps short by the layout estimate, 4 cores of 16 PEs
     - ``make synth-unit UNIT=msw_top UNIT_PARAMS="NUM_CORES=4
       PES_PER_CORE=16 TB_STORE_KIB=32"``

Limitations and weaknesses
--------------------------

* The top-level checks that a one-core job with a 128-column band and a
  two-core job with a 256-column band run at their expected step counts are
  not written. The core bench's ``lane_core_rate`` and ``lane_core_rate16``
  compare steps with cycles for bands of 32 and 128 columns at every group
  size instead.
* CI (lint, test, elaboration, mutants, formal and coverage) took 11 minutes
  and 50 processor minutes on an 8-core machine, most of it in the coverage
  builds. On two cores it will take well over the ten minutes it aims at.

* The top-level testbench does not build in Verilator within 20 minutes at
  the default size, so ``make coverage`` counts the unit benches only, and
  ``msw_core`` and ``msw_top`` are counted from a build that runs no cycles.
  ``common_ram`` reads zeros in the coverage build and ``walk_rate`` samples
  its monitor on the updating edge there. These three are listed in
  ``coverage/benches.txt``.
* The test plan's cover points are not yet written as cover statements. The
  test plan names the test meant to hit each one, which nothing records.
* From a random initial state, a read of a shared-buffer word that no
  transfer wrote logs an uncorrectable error and counts it in
  ``RAS_UNCORR``, although no job uses the damaged lanes and every job
  completes good. The log can fill and the RAS interrupt can be raised.
  Writing the unused tail of the target window and query slices would
  avoid it.
* The RAS manager counts every corrected read against ``RAS_CORR_THRESH``,
  so one single-bit upset that a walk reads many times counts many times.
  Uncorrectable errors already count once per job run.
* A poisoned CIGAR staging word fails the job with DMA_SLVERR rather than
  MEM_ERROR.
* A stopped group waits for every read it has outstanding. A memory that
  never answers therefore leaves the job without a completion.
* A descriptor burst that returns an error fails as a whole, so
  ``DQ_ERROR`` names the first entry of the burst rather than the entry
  whose beat failed.
* ``make synth`` of the full default build was stopped by the machine's
  memory limit (24 GiB) during synthesis. About 59% of its gates come from
  the walker's decoded block buffers, 36,864 register bits per core read
  through wide indexed selects, which belong in macros.
  The 4-core build of 16 PEs with 32 KiB stores synthesizes to 1,441,410
  cells and misses the 2,778 ps clock by 200 ps by the synthesis tool's
  layout estimate, on the walker's record parse path (from the parse
  position register through the buffer select into the parse window),
  measured by ``make synth-unit UNIT=msw_top UNIT_PARAMS="NUM_CORES=4
  PES_PER_CORE=16 TB_STORE_KIB=32"``.
  Place and route (``make pnr``), equivalence checks of routed netlists and
  the gate-level test are release steps that have not been run, and the
  ``pnr`` target does not exist yet.
* ``msw_fifo`` builds every FIFO from registers. The DMA's 16-entry
  descriptor queue holds 8,448 bits, above the 4,096 bits at which arrays
  are meant to sit in macros, and synthesis is told to accept it.
* The pass controller tags its shared-buffer reads with a one-bit job
  generation, and its tag queue is cleared only by reset. A read still open
  across two aborts and restarts within about 12 cycles could be taken by
  the third job as its own. No test reaches this case.
* ``make formal`` closes eight of its ten proofs unbounded. The shared
  buffer's proof is bounded at depth 14 and the ring link's at depth 12,
  and no proof covers the link's progress or the ring router.
