Known issues
============

This release has every feature of the first specification built, the ring's
link failure path, the adaptive band and Z-drop termination included, and no
known data corruption or hang. The targets it misses are listed below with
their best figures, and each failing test stays in the suite and is listed
here with its reason.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``walk_rate_gap``, ``walk_rate_gap_32``, ``walk_rate_gap_16``,
       ``top_walk_rate_gap``, ``top_c4p32s128_walk_rate_gap``,
       ``top_c4p16s128_walk_rate_gap``
     - The walker stays below one move a cycle on long insertion and deletion
       runs with the 128 KiB store: 0.857 to 0.989 at 64 PEs, 0.844 to 0.973
       at 32 PEs and 0.773 to 0.878 at 16 PEs (seven walks in the walker
       bench, one of them also in the whole design). A change of run needs
       segments that the previous run did not fetch ahead, the three
       decoders are then busy with later landings, and a segment can be used
       only once it is complete, because the walk enters it at its last row.
       The loss depends on where each change of run falls against the
       store's blocks and grows with fewer PEs, so other walks can go lower
       (Traceback code, Walker decode).
   * - ``tbcode_band_16_1024``, ``tbcode_band_32_1024``,
       ``tbcode_band_16_128_four``, ``tbcode_band_16_256_two``
     - The store holds more than half the raw pointer bits of adaptive bands
       on pairs that drift by 12.5% or more: up to 63.0% (semi-global, 1,024
       columns, one core of 16 PEs). The figures are in the adaptive band
       table of Traceback code. Two draws of the pairs were measured, and no
       change of the code was tried for them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Target
     - Best figure
     - Measured by
   * - Walker at one move a cycle on gap runs
     - 0.77 to 0.88 at 16 PEs, 0.84 to 0.97 at 32 PEs and 0.86 to 0.99 at
       64 PEs, the lowest at 64 PEs on a local walk with gap runs of 25 to
       45 bases in the whole design. Diagonal runs and pass jumps reach
       1.000 at every PE count.
     - ``walk_rate_gap``, ``walk_rate_gap_32``, ``walk_rate_gap_16``,
       ``top_walk_rate_gap``, ``top_c4p32s128_walk_rate_gap``,
       ``top_c4p16s128_walk_rate_gap``
   * - Walker with a narrow store word
     - 0.987 moves a cycle at 64 PEs with a 32 KiB store on a 200-column
       band, 1.000 on a 32-column band
     - ``walk_rate_32k`` (printed, no threshold)
   * - Traceback store at most 50% of the raw pointer bits with an adaptive
       band
     - On drifting pairs 20 of the 27 adaptive cases are within it, from
       30.8%, and seven above it, up to 63.0% (semi-global, 1,024 columns,
       one core of 16 PEs). On the target's own pairs (5% substitutions, 1%
       indels) all 90 adaptive cases at S = 16 and 32 are within it, up to
       45.4%
     - ``make tbcode`` (``tbcode_band_*``, ``tbcode_shift16_*``,
       ``tbcode_shift32_*``)
   * - ``msw_tb_walk`` alone at 64 PEs with 128 KiB, 0 ps or more
     - -66 ps on a segment decoder's record parse loop, which Z-drop did not
       change. The same unit at the Z-drop contract, before any walker
       change, gave -93 ps, and the last release's tree +59 ps; the figure
       moves with changes elsewhere in the walker (below). At 16 PEs it
       meets with +61 ps
     - ``make synth-unit UNIT=msw_tb_walk UNIT_PARAMS="PES=64
       TB_STORE_KIB=128 NUM_CORES=16"``

Limitations and weaknesses
--------------------------

* A walk start spends 38 cycles and a handoff 39 before the first move, at 16
  and at 64 PEs, most of it decoding the first segments (about 14 cycles from
  taking a segment to its first row). The rate tests count each walk from its
  first move to its last, after that load, so a walk with many core crossings
  runs well below one move a cycle overall. At 16 PEs the decoders are about
  88% busy on gap runs and about half of the segments they decode are never
  read.
* The walker's fetch ahead sees the walk's state five cycles late.
* Every layout run times its ports from the clock's arrival at one flop of
  the unit at each corner, which stands for the registers of the
  neighbouring units on the chip's tree. The spread of the unit's own flops
  around it (873 to 912 ps against 888 ps at the slow corner in the shared
  buffer) is left to the clock uncertainty and to hold repair.
* The default build cannot be synthesized as one netlist here: ``make synth``
  stopped out of memory under its 12 GB cap after 28 minutes (10.8 GB
  resident). ``make synth-split`` times the whole through a timing model of
  core 0, which stands for all 16 cores.
* The timing engine of ``make synth-split`` times every path of the default
  build with ideal wires and an ideal clock, so its slack of the build
  (+240 ps) is well above the synthesis estimates of the core (+16 ps) and
  the top (+18 ps), which include wires. No path of the full
  build is timed with wires by one engine. The target also fails if either
  synthesis estimate is negative.
* The core's timing model is optimistic by 4.30 ps at one port bit
  (``fill.query_ready[10]``) and by 0.35 ps at another
  (``sbuf_rd.req_addr[12]``), against the timing engine's own timing of the
  core's netlist, and pessimistic by 0.1 ps or more at 302 of the 1,905 port
  bits timed (Synthesis, Model fit), as compared in the Z-drop round. The
  model of the last run was not compared again.
* Synthesis results move between runs whose RTL differs elsewhere: the
  core's estimate on its path from ``job.start`` to ``job.busy``, which no
  change touched, went from +7 ps to -36 ps with the walker's parse loop
  change, and that path was then cut by a register on ``job.busy``.
* ``make ram-audit`` fails on one entry: the shared buffer's write data
  entries (``wr_entries``), 8,704 bits in all. The audit counts together the
  copies of one declaration that a generate loop makes in one module, and
  the buffer has one copy per client, each two entries of 256 bits with its
  own write and read port. A macro could not give every client one write a
  cycle, so the entries stay flops. Every other register array of the
  default build is at or under 4,096 bits.
* The cores take every shared-buffer read return in the cycle it is offered,
  and the buffer keeps a return queue for the DMA only. A core-side client
  that stalls its returns would need the queue back; a checker assertion
  fails if one does.
* A shared-buffer bank holds one waiting scrub and loads none in the cycle it
  issues one, so under sustained load a corrected word can stay unscrubbed.
* The scheduler merges each core's events down its group to the group's
  first core, which relies on every group being a run of cores that starts at
  its slot. The proofs of the scheduler show this at 4 and 8 cores; at 16
  cores it is checked by assertions in simulation. The host bench does not
  check the contents of a retried job's context; only the top-level tests do.
* The scheduler's layout at 4 cores of 16 PEs needs a 40% die for the pins
  that Z-drop's summary relay and run messages added (4,593 port bits), and
  its hold slack at the slow corner is +2 ps (``make pnr-sched``). The
  scheduler alone meets the clock with +2 ps at the default size (``make
  synth-unit UNIT=msw_sched``), down from +35 ps before Z-drop, on its
  existing dispatch path; Z-drop added 4,981 register bits, 2,160 of them
  the summary fields of each core's event register.
* The scheduler's descriptor check holds up to five descriptors, and each of
  its stages carries the descriptor's fields of the job record, about 2,680
  flops at any core count, because the DMA's queue frees a descriptor when
  the check takes it. At 4 cores of 16 PEs the scheduler has 31,250 cells
  and 8,826 register bits (``make synth-unit UNIT=msw_sched
  UNIT_PARAMS="NUM_CORES=4 PES_PER_CORE=16"``). The check that carries only
  these fields was compared with the one before in random simulation, not
  proved: a formal equivalence run stopped undecided after 900 s.
* A register write reaches the DMA one cycle after the host interface takes
  it, and the descriptor enable and tail two cycles after. Rewriting a
  queue's base or size while that queue is enabled with work pending is not
  safe. The DMA's hold margin at the fast corner is 12 ps, from ``axi.rid``
  into its read data queue.
* One mutant of the walker (m40) is proved equivalent with a SymbiYosys
  k-induction proof under the walk's reachable states, not with eqy or mcy,
  because eqy compares the two copies with free inputs. m40's proof has no
  make target and was not run again. m22 is proved equivalent by a
  SymbiYosys proof over the scheduler's check, the pass controller's job plan
  and both copies of the row source at 16, 32 and 64 PEs (``make
  mutant-proofs``, outside CI). m02 stays waived with its argument.
* The segment decoder bench draws one job a test, and a change of its
  processes moves the draws. When the band interface was added to it,
  ``segdec_mixed_16_128`` stopped killing mutants m77, m78 and m82, which
  then named ``segdec_mixed_16_64``. When the interface took the walker's
  offset ring, ``segdec_mixed_16_64`` and ``segdec_mixed_32_64`` stopped
  killing those three and m101 to m104, and all seven now name
  ``segdec_mixed_16_128``, which kills them again. Other tests of that
  bench may have lost cases in the same way; this was not measured.
* Mutant m98 of the walker survived its three tests and left the table
  when its line changed (the walker's pass count dropped a term that only
  groups of two or more cores used). No proof of its equivalence was run.
* ``make formal`` closes ten of its eighteen proofs unbounded. The shared
  buffer proof is bounded at depth 14 with its fill flag cut, the ring link
  at depth 12, link progress at depths 30 and 28 with at most one corrupted
  flit, and the link pair proofs of the reset handshake at depth 20; two
  more are cover runs that reach the handshake's follow and restart. A run
  of link progress with two corrupted flits passed at depth 40 in about 15
  minutes, and the link pair at depth 24 in 194 s, outside ``make formal``.
  The ring proof holds isolation fixed, covers the clockwise direction and
  blocks no run at the routers' entries, whose discard only the router
  proof covers.
* The RAS manager remembers four corrected locations per source and job run,
  so a run that keeps reading more than four corrected locations of one
  source counts them again as they are replaced.
* The RAS manager remembers the last logged run of each link pair only, so a
  link failure of a later run of the same slot whose two-bit epoch has come
  round to the remembered value is not logged.
* A dispatch within about two cycles of a stop reporting its link pair down
  is not held back. That run fails with LINK_ERROR and is retried.
* A stop discards at the entry to a pair the flits of every run that an end
  of the pair reported, until its core starts a run of the same slot and
  epoch. A flit of the failed run that still waited in the stop when the
  slot's two-bit epoch came round, which takes at least two more failed
  runs of that slot, would enter the pair. This follows from reading the
  RTL, and no test makes the case.
* The first core of an adaptive job takes the target base of PE 0's
  element from the spill cell it reads, and from the target window only for
  a generated element and for the row's last cell after a right shift
  (Architecture, Adaptive band). The plan had the first core stream every
  pass's bases from the window. The tests compare every result with the
  model, and none differs.
* ``top_watchdog_hold`` sees a job that must not start only when it
  completes, so a job that started late in its 8,000-cycle wait would be
  missed, and ``top_abort_restart`` does not check itself that the other
  cores stay busy until the fourth job of each trial has completed (Test
  plan, Run times).
* ``PERF_ACTIVE`` of an adaptive job can exceed the count from the passes'
  offsets that the specification gives. A PE whose last cell comes before
  its core has loaded its row of the next pass, which waits for that pass's
  offset, is counted until that load. Where the step D is above N in
  global and semi-global mode, a PE whose row leaves the target is counted
  until a later row of it has a cell or its rows run out. The counter is
  checked cycle for cycle against the model on adaptive jobs at both builds
  (``top_band_step_count``, ``top_c4p16s32_band_step_count``) and on the
  16-core adaptive throughput job, and none of them shows an excess. No test
  makes one.
* ``PERF_ACTIVE`` of the one-core throughput jobs is checked only as at
  least the schedule, because their cores stall on the 200-cycle memory
  (6,272 PE cycles of stalls in ``top_perf_onecore16``, 41,424 in
  ``top_perf_onecore16_band``). Their lane utilization comes from the
  model's cell count and the memory model's cycle stamps, not from the
  counter.
* ``PERF_ACTIVE`` of a dropped job counts a PE past its last cell when the
  relay of pass p\ :sub:`Z` arrives after that PE's row of pass
  p\ :sub:`Z` + 1 has ended, until the relay arrives. The lane core bench
  saw it 47 times with relays held 150 to 400 cycles
  (``lane_core_zdrop_late``), and no top-level run showed it.
* A PE of an aborted job stays counted in ``PERF_ACTIVE`` until its core's
  next job starts, for jobs of any Z. A probe on ``lane_core_abort`` counted
  32 such PE cycles. No test checks the counter across an abort.
* The traceback store derives each step's active PEs from all P passes, so in
  the last steps of a dropped job, where the last pass's final steps overlap
  the next pass's first steps, it counts PEs of a pass that never runs as
  active and stores pointer bits for cells that were not computed. No walk
  reads them. The store's checker allows these PEs for a dropped job instead
  of matching the lane array's mask exactly there.
* For a job with Z above 0 the store keeps the pointer sources of every PE 0
  cell and of every row's first cell, which a dropped walk from B may need,
  at a cost of -0.1 to +1.1 points of store size (Traceback code). The
  traceback code model (``msw_ref_code_pkg``) does not have this rule, so
  ``top_zdrop_store`` and the compression bench mark those cells themselves.
* A dropped walk takes its first move from B as diagonal when B lies below
  row 0 and right of column 0, from the Z-drop rule rather than from the
  stored pointer (Traceback code).
* The commit wait of a dropped job's slices is seen only at 4 cores of 16
  PEs: with the wait removed, ``top_c4p16s32_zdrop_wait``,
  ``top_c4p16s32_zdrop_wait2`` and ``top_c4p16s32_zdrop_latency`` fail on
  the commit order, the idle status and the scheduler checker's
  ``every_commit_settled``, while both jobs' results still match the model.
  The two wait tests run at the small build only, to keep CI's time. The
  wait for a job's target window, which changes the next job's result when
  it is missing, is seen at both builds (``top_late_beats``).
* No test answers a read with an error while its job waits at commit. The
  DMA drops the beats of a slot that waits and the RAS manager logs their
  errors (Jobs, Commit), which follows from the DMA's design and is not
  checked. A clear of ``CQ_ERROR`` in the cycle of a failing completion B
  response is timed exactly only in the DMA bench (``dma_cpl_clear_race``).
* ``top_load_once`` fails on the loader before its mend only for the cases
  whose load ends while the core still waits for its spill row, which
  depends on the traffic: its first case is submitted while the shared
  buffer initializes, and at the default build only that case failed.
* Mutant m142 of the scheduler (the relayed pass narrowed to 10 bits) is
  waived with its argument: it differs only for a pass of 1,024 or more,
  which no build reaches. m114 of the pass result is proved equivalent by an
  invariant proof that assumes the drop unit's summary contract (a summary
  changes only with a new one, and none is offered after the last) rather
  than proving it.
* The scheduler's properties that every core of a group holds the same
  summary and that the run message's pass stays in range are checked in
  simulation only. As proofs they slowed ``make formal``'s ``sched.cores4``
  from 5 s to about 200 s and did not finish ``sched.cores8`` in 600 s.
* The lane core bench ties the store's lost row to none, so the Z-drop
  TB_OVERFLOW rule is checked by ``lane_pass_result`` with drawn lost rows
  and at the top by ``top_zdrop_store``.
* The 16 one-core throughput jobs with a threshold that never drops reach a
  lane utilization of 65.25% (``top_perf_onecore16_zdrop``), just above the
  65% target and about one point below the same jobs with Z = 0. They run
  about 110 cycles longer, and the pass result's wait for the last summary
  was measured not to be the cause; the rest was not traced.
* A traceback job now enters its reduction only once the core's store has
  flushed its last record. Before, the reduction sampled the overflow flag
  about 20 cycles earlier, so an overflow of a block that starts in the
  job's last steps could be missed and the walk would meet a lost block.
  This was found by reading the store's timing, and no test places an
  overflow in a job's last block.
* The walker's segment decoder parse loop has little margin, and its figure
  moves with changes elsewhere in the decoders. The walker alone at 64 PEs
  went from +53 ps to +29 ps with the single offset table, to -48 ps with a
  reset added to one register of the offset ring, and between -141 ps and
  +59 ps with the form of the active set's division (``make synth-unit
  UNIT=msw_tb_walk``). Inside the full-size core the same loop met with
  +16 ps in the last ``make synth-split``, after missing by 36 ps in the
  Z-drop round, though no change touched the walker.
* The pass controller was split into its job plan, read arbiter, result unit
  and row source with its segment planner. The row source is proved equal to
  the one before by an unbounded equivalence run. The same run of the pass
  controller at 16 PEs stopped after 50 minutes with 22,185 of 37,671
  points open, so its split rests on the unchanged tests and mutant
  verdicts. No bound checker covers the new internal interfaces (the read
  arbiter's two requesters, the plan and the segment interface), and the
  pass controller's checker checks its shared-buffer read port as a whole.
* The walker reads the pass controller's band table on a path from its walk
  start and flit inputs to the table's RAM address that no register cuts.
  It is timed only through the whole core: ``make synth-split`` does not
  list it among the core's 20 worst path ends, so it has at least +297 ps
  by the timing engine.
* A stop that leaves reads open keeps their read ID and the group's cores
  until the memory answers. A job at the head of dispatch that needs those
  cores waits and holds the jobs behind it. Because every job waits at
  commit for its slot's reads, a read that the memory never answers now
  leads there even when the job no longer needs its data: the job waits
  until its watchdog stops the group (Design review, Review of the commit
  wait revision).
* The reference model of the traceback code numbers blocks from the first
  step with a cell, while the store numbers them from its first written
  step, so the model gives a core's store layout only in the compression
  bench, not at the top level. ``top_store_neighbour`` reads the layout from
  the block index as it is written.
* The store read harness is still written three times (``tb_common_store_read``,
  ``tb_walk`` and ``tb_tbcode``), and the macro models in ``dv/models``
  repeat one body per macro (fifteen single-port and three register-file
  models).
* Verilator keeps the first of two nonblocking writes that one waiting
  process makes to a variable in one time step, shares the arguments of a
  task with a ``fork`` between processes that call it at once, and stops
  with an internal error on a queue indexed by a cast. The segment decoder,
  band controller, active-set and DMA benches avoid all three, as
  ``coverage/README.rst`` says.
* The coverage build of the 64-PE walker bench needs about 12 GB for one
  compiler process, so it ran out of memory while a CI run shared the
  machine, and it was built and run again alone for the last full ``make
  coverage``.
* One of the 103 cover points is missed in ``make coverage`` and
  listed with its reason in ``coverage/cover_points.txt``: a handoff in state
  E across a pass wrap, which cannot occur.
* Two tests are left out of ``make coverage`` for failures there that the
  simulator does not show, each listed in ``coverage/benches.txt``:
  ``tbcode_band_32_128_four`` and ``tbcode_band_32_256_two`` store more
  than half the raw pointer bits on the pairs that Verilator's generator
  draws. The top-level adaptive band
  tests pass in the coverage build. The units of ``rtl/common`` are
  counted at 45% of their lines, because the two RAM wrappers' macro shape
  tables are functions evaluated only at elaboration, whose lines Verilator
  counts as never run.
* The coverage build runs every top-level test at 4 cores of 16 PEs, so it
  leaves out the tests whose only change is another build (the twins at 2, 4
  and 8 cores), the eight that measure a target of the default build and the
  16-core drifting pairs; ``coverage/benches.txt`` lists each with its
  reason, and the other tests that it leaves out. The walker bench's gap
  rate tests draw their random pairs from each simulator's own generator,
  so their figures in Verilator differ from the simulator's (0.960, 0.906
  and 0.815 on their first jobs).
* The walker bench's pointer stream starts at the first step with a cell,
  while the lane array starts earlier with steps of empty words, so the
  bench's store blocks begin at other steps than the whole design's on the
  same job. The walk's stalls then fall differently, so a walk rate of the
  bench is not the design's on the same walk (0.900 against 0.857 at 64
  PEs on the fixed gap walk).
* CI's time on two processors is within 6 minutes of its 60-minute goal
  (53 min 58 s in the last two-core clean-clone run, with a full ``make
  coverage`` on four other processors). About two thirds of the test step
  is spent in the default-build top-level tests, mostly in their first
  3,000 cycles (Continuous integration).
* ``scripts/one_cpu.sh`` keeps its processor locks in the checkout's build
  folder (``CPU_LOCKS``), so makes in two checkouts on one machine may hold
  the same processor and each runs slower. A make started with ``CPU_LOCKS``
  set to a shared folder, or held by ``taskset`` to other processors, avoids
  it.
* CI checks coverage with ``make coverage-ci``, which runs the unit benches
  of ``COV_CI_BENCHES`` and leaves out the top-level bench and
  ``tb_lane_core_16``, because the full ``make coverage`` took 9,880 of the
  14,818 processor seconds of a two-core clean-clone CI run before. In the
  last two-core run of this release ``make coverage-ci`` took 1,069
  processor seconds without the host bench (Continuous integration). The cover points that only the benches outside it hit are listed
  for the CI run in ``coverage/cover_points_ci.txt``, and the full ``make
  coverage`` must pass before each release.
