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
   * - ``tbcode_16_1024``, ``tbcode_32_1024``, ``tbcode_64_1024``
     - With 500-base queries in a 1,024-column band on one core the store
       holds more than half the raw pointer bits: semi-global 57.8%, 54.6%
       and 55.1% at 16, 32 and 64 PEs, and local 50.7% at 16 PEs. The first
       rows right of the path hold about a fifth of such a job's cells, where
       the free leading gap keeps the scores near zero and the pointers hardly
       repeat. The same band with 1,000-base queries on a two-core group stays
       at or under 49.3%. The store contents match the reference encoder.
   * - ``top_store_neighbour``
     - The test finds a store word shared by two blocks from the reference
       model of the traceback code and damages the lane of the block the walk
       does not need. The word it picks is not seen written within its wait,
       so the case of a double-bit error in a neighbouring block's lane is
       reached only in the walker bench (``walk_lane_error``) and not yet at
       the top level.

   * - ``top_wdog_handoff16``
     - The test aims a watchdog expiry at a walker handoff of a 16-core group
       by cycle offsets measured in earlier trials. A handoff there is on the
       counter-clockwise ring for about one cycle, and in the run of
       ``make test`` none of the six trials lands inside one (one of six did
       in earlier runs). Every retry completes bit-exact. ``top_wdog_handoff2``
       lands its expiries in two-core handoffs and passes.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Target
     - Best figure
     - Measured by
   * - Compressed store at most 50% of raw pointer bits
     - met in all 27 cases with 1,000-base queries (36.6% to 49.3%); missed
       with 500-base queries at 1,024 columns on one core (up to 57.8%)
     - ``make tbcode``
   * - Walker at one move a cycle on gap runs
     - 0.69 to 0.87 moves a cycle on one-core gap runs at 16 and 32 PEs, and
       0.92 to 0.98 at 64 PEs, measured by hand with the walker bench.
       Diagonal runs and pass jumps reach 1.000 at every PE count.
     - ``walk_rate``, ``walk_rate_32``, ``walk_rate_16`` measure diagonal
       runs only
   * - Walker with a narrow store word
     - 0.623 moves a cycle at 64 PEs with a 32 KiB store on a 200-column
       band, as the word width allows
     - ``walk_rate_32k`` (printed, no threshold)
   * - Place and route at 4 cores of 16 PEs
     - DMA -48 ps setup at the slow corner (``cfg`` through the descriptor
       address sum into the descriptor request address); shared buffer
       -22 ps on port paths, after three attempts, where hold buffers against
       the 20 ps minimum input delay lengthen the paths on a die with a clock
       tree about 700 ps deep; the walker was not laid out
     - ``make pnr-dma``, ``make pnr-sbuf``
   * - Full default build synthesized and timed as one netlist
     - not run. ``make synth-split`` synthesizes one core at full size
       (+4 ps) and the top with the cores as black boxes whose pins are timed
       by a fixed budget (+1 ps), so paths through a core's pins are timed
       against that budget rather than the core's own logic
     - ``make synth``, ``make synth-split``
   * - 64-PE lane array on its own at 360 MHz
     - -6 ps, on a path from the ``head_f`` input port into PE 0 after the
       0.3-period input budget; inside the pass controller the same logic
       starts at registers and meets
     - ``make synth-unit UNIT=msw_lane_array UNIT_PARAMS="PES=64"``

Limitations and weaknesses
--------------------------

* Each walk start and each handoff spends about 36 cycles loading its first
  segments before the first move. The rate tests count only the cycles after
  that load, so a multi-core walk runs well below one move a cycle overall
  (about 0.31 on a two-core walk at 16 PEs with short core crossings).
* The gate-level netlist of ``make gate-test`` and ``make gate-reset`` (2
  cores of 16 PEs) was made with the earlier walker and has not been made
  again since the walker was rebuilt.
* The scheduler keeps its per-core job contexts (16 × 278 bits) and the
  information of its 16 slots (16 × 352 bits) in registers. The contexts are
  16 separate ports driven to their cores every cycle, not an addressed array,
  but ``make ram-audit`` lists them as one array of 4,448 bits. About 40% of
  the scheduler's 82,000 cells at 16 cores are the per-slot gathers of every
  core's event records, which a per-core gather would shrink.
* The shared buffer has 186,000 cells at 16 cores beside its 64 macros,
  mostly per-client queues of 4 × 264 bits in 51 copies.
* One mutant of the walker (m40) is proved equivalent with a SymbiYosys
  k-induction proof under the walk's reachable states, not with eqy or mcy,
  because eqy compares the two copies with free inputs. m02 and m22 stay
  waived with their arguments.
* ``make formal`` closes ten of its fourteen proofs unbounded. The shared
  buffer proof is bounded at depth 14 with its fill flag cut, the ring link
  at depth 12, and link progress at depths 30 and 28 with at most one
  corrupted flit. A run with two corrupted flits passed at depth 40 in about
  15 minutes outside ``make formal``. The ring proof holds isolation fixed
  and covers the clockwise direction.
* The RAS manager remembers four corrected locations per source and job run,
  so a run that keeps reading more than four corrected locations of one
  source counts them again as they are replaced.
* A shared-buffer scrub waits for a cycle with no request for its bank, and
  each bank holds one waiting scrub, so under sustained load a corrected word
  can stay unscrubbed.
* A stop that leaves reads open keeps their read ID and the group's cores
  until the memory answers. A job at the head of dispatch that needs those
  cores waits and holds the jobs behind it.
* At 64 PEs with a 32 KiB store no top-level test makes the store's space
  output drop; only the compression bench (``tbcode_64_behind``) does.
* The benches repeat the AXI memory model (``tb_dma``, ``tb_sbuf`` and the
  top-level bench), host-side tasks (``tb_dma``, ``tb_host``), the store read
  harness and the per-test boilerplate of several ``tests.mk`` files.
* Seven of the test plan's 61 cover points are missed in ``make coverage``
  and listed with their reasons in ``coverage/cover_points.txt``. One of them,
  a handoff in state E across a pass wrap, cannot occur. Three cover points
  of the plan have no cover statement: a global leading insertion or
  deletion, bases stored as codes 5 to 15, and the saturation floor across a
  pass wrap.
* Tests left out of the coverage build, each with its reason in
  ``coverage/benches.txt``: every segment decoder test, ``dma_fetch_crowded``,
  ``walk_lane_error``, ``walk_ring``, ``top_abort_restart``,
  ``top_corr_once`` and ``top_sram_double`` fail in the Verilator build while
  they pass in the simulator, and the cause has not been found;
  ``top_watchdog_hold`` and ``top_sram_single`` run for over 15 minutes in it;
  ``top_wdog_handoff2`` and ``top_wdog_handoff16`` aim their expiries by
  cycle offsets that the Verilator build does not reproduce.
* CI (lint, test, elaboration, mutants, formal and coverage) ran for about
  50 minutes on an 8-core machine before its coverage step was cut short for
  the tests now left out, about nine of them in the default build's lint and
  most of the rest in the coverage builds and runs. On two cores it will take
  well over an hour, against the half hour it aims at.
