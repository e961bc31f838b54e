Architecture
============

The subsystem is a ring of ``NUM_CORES`` alignment cores around a shared
buffer, fed by one DMA engine and controlled by one job scheduler. Each core
is a linear systolic array of ``PES_PER_CORE`` processing elements (PEs) that
computes one anti-diagonal of its rows per cycle. A job runs on a group of G
consecutive cores, which together hold N = G × ``PES_PER_CORE`` query rows per
pass. The last core's bottom row goes back to the first core through a spill
row in the shared buffer, and a group covers any query length in
P = ceil(Nq / N) passes. Pointers are compressed into a per-core traceback
store, and a walker on each core reads them backward and hands the path from
core to core over the ring.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 15 10 57

   * - Unit
     - Module
     - Instances
     - Interfaces
   * - Host interface
     - ``msw_host_if``
     - 1
     - ``msw_axil_if.subordinate``, ``host_cfg_t`` out, the status structs
       of the scheduler, DMA and RAS manager in, per-core performance pulses,
       ``irq``
   * - Job scheduler
     - ``msw_sched``
     - 1
     - ``msw_desc_if.sink``, ``msw_dma_job_if.sched``, one
       ``msw_job_if.sched`` per core, slot clear, isolation requests, link
       pair down and dead masks, a watchdog event
   * - DMA engine
     - ``msw_dma``
     - 1
     - ``msw_axi_if.manager``, ``msw_desc_if.source``,
       ``msw_dma_job_if.dma``, one ``msw_fill_if.dma`` per core, one shared
       buffer read and write client
   * - Shared buffer
     - ``msw_sbuf``
     - 1
     - One read and one write server per core and for the DMA, spill commit
       counts per slot
   * - RAS manager
     - ``msw_ras``
     - 1
     - ``ras_evt_t`` from the other units, the link pair down mask, link
       clears from the host interface, ``ras_sts_t`` out
   * - Core
     - ``msw_core``
     - ``NUM_CORES``
     - ``msw_job_if.core``, ``msw_fill_if.core``, one shared buffer read and
       write client, spill commit count, CW and CCW flits in and out, link
       down flags of the stop's two ends
   * - Pass and band controller
     - ``msw_pass_ctrl``
     - per core
     - Step sequencing, masks, row streams, spill, best cell, walk start
   * - Wavefront lane array
     - ``msw_lane_array``
     - per core
     - ``PES_PER_CORE`` instances of ``msw_pe``, pointer word out, row bests
       of a job with Z above 0 out
   * - Traceback store
     - ``msw_tb_store``
     - per core
     - ``msw_ptr_if.sink``, overflow flag and lost row, read port for the
       walker
   * - Traceback walker
     - ``msw_tb_walk``
     - per core
     - CCW flit streams, staging writes, staged and drained counts
   * - Ring stop
     - ``msw_ring_stop``
     - per core
     - CW and CCW links, ``msw_flit_stream_if`` injection and delivery,
       link down flags, discarded-flit reports, link events

Inside ``msw_core`` the pass controller and the walker share the core's write
client through a mux that serves the pass controller first. The core merges
the events of its units into one ``msw_job_if`` event stream. The ring links
between cores are the nets ``ring_cw[c]`` (driven by core c, read by core
c+1) and ``ring_ccw[c]`` (driven by core c, read by core c-1) in ``msw_top``.

Each unit leaves reset idle, and none of its ports accepts a transfer while
it is in reset. Common blocks (``msw_ram_sp``, ``msw_fifo``, ``msw_rr_arb``,
``msw_ecc_enc``, ``msw_ecc_dec``, ``msw_crc16``) are shared by all units.

Wavefront schedule
------------------

In pass p, PE k of the group's core c holds query row
i = p·N + c·``PES_PER_CORE`` + k. Let r = c·``PES_PER_CORE`` + k be the row's
position in the group. PE r processes band step m of pass p at step

.. code-block:: text

   s = p * T + 2 * r + m,        T = max(W, 2 * N + R)

A core has one step counter and one registered advance enable shared by
all of its PEs. A PE moves from its last cell of pass p to its first cell of
pass p+1 without a gap, and it is idle in the steps of a pass that fall
outside its band. The pass controller skips the leading steps in which no PE
of the core has a cell inside the target window.

Cell (i, m) needs H at (i-1, m) on the diagonal, H and F at (i-1, m+1) above
and H and E at (i, m-1) on the left. Inside a core the first two come from
PE k-1 two steps and one step earlier, and the left values are held in the
PE. PE 0 of a core takes them from an input stream, which is the
previous core's last row over the clockwise ring for a core other than the
group's first. The first core reads the spill row of the previous pass, or
generates the boundary row -1 in pass 0. The boundary row stream covers band
steps 0 to W (columns lo-1 to lo+W-1 of row -1). Each PE loads the column -1
boundary value of its row at pass load.

Target bases travel with the row. A PE uses, at band step m, the base that
its upstream neighbour used at band step m+1. The one base that the row above
never held (column i+lo+W-1) is loaded into the PE as its edge base at pass
load, together with its query base and profile.

Pass controller
~~~~~~~~~~~~~~~

``msw_pass_ctrl`` keeps the job sequence and leaves the rest of a core's job
to the units in the table. The job plan reaches the units that use it over
``msw_pass_plan_if``, the row source and the pass load reach the read arbiter
over one ``msw_sbuf_rd_if`` each, and the row source and its segment planner
share ``msw_row_segment_if``.

.. list-table:: Units of the pass controller
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``msw_pass_plan``
     - Geometry of the job on this core, its first and last steps, the load
       gates and the boundary values, registered in the setup and plan
       cycles of each job
   * - ``msw_pass_read``
     - Arbiter of the row source's and the pass load's reads on the core's
       read client, with a requester tag per read and the drop of the reads
       that an abort leaves open
   * - ``msw_pass_load``
     - Query rows, profiles, column -1 values and edge bases into the PEs
   * - ``msw_row_source``
     - PE 0's input stream from the boundary row, the spill row or the ring
   * - ``msw_row_segment``
     - Segment plan of an adaptive pass for the row source, with its window
       reads and the elements that it generates or skips
   * - ``msw_row_sink``
     - The last PE's row to the ring or to the spill row, and the count of
       passes whose row flits have all been sent
   * - ``msw_band_ctrl``
     - Band decisions, the offset ring and the band table
   * - ``msw_pass_result``
     - Clockwise receive and send, the Z-drop summaries of the core, the
       group's best cell reduction (``msw_best_reduce``) and the core's events
   * - ``msw_pass_step``
     - The step counters and phases, the head token, the readiness terms
       and the advance of each step to the lane array, the row gate, and
       the registered controls of the executing step and of its pointer
       word
   * - ``msw_pass_zdrop``
     - The drop unit (``msw_zdrop_unit``) of a job with Z above 0, its
       summaries in from the band relay or the previous core, the passes that
       the relays allow and the last pass of a dropped job
   * - ``msw_lane_array``
     - The core's PEs, and the selection of their row bests
       (``msw_zdrop_sel``) with the step of each row's end beside it

Loop latency and R
~~~~~~~~~~~~~~~~~~

``T ≥ 2N`` keeps the pass wrap free of deadlock, because the first PE of pass
p+1 needs only values that the group produced at earlier steps. Because one
enable drives all PEs of a core, a first PE that waits at the wrap also stops
the core's last PE, and the loop then gains only G steps per trip. R covers
the loop latency so that the wrap does not wait in steady state:

.. code-block:: text

   R ≥ (G - 1) * (Lh - 1) + (Ls - 1) + margin

Lh is the number of cycles from a core's last PE producing a cell to the next
core's first PE using it, and Ls is the same through the spill row. Both are
bounded by the design (``HOP_LATENCY_MAX`` and ``SPILL_LATENCY_MAX`` in
``msw_pkg``).

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Bound
     - Value
     - Rests on
   * - Lh
     - at most 9 cycles
     - Row packing, one ring hop with registered outputs, delivery and
       unpacking
   * - Ls
     - at most 32 cycles
     - Spill write, bank write and acknowledgement, commit count broadcast,
       spill read and return

.. list-table:: R per group size
   :header-rows: 1
   :widths: 16 16 22 22 24

   * - G
     - N at 64 PEs
     - (G-1)·8 + 31
     - R = 8G + 40
     - T at W = 2048, 64 PEs
   * - 1
     - 64
     - 31
     - 48
     - 2048
   * - 2
     - 128
     - 39
     - 56
     - 2048
   * - 4
     - 256
     - 55
     - 72
     - 2048
   * - 8
     - 512
     - 87
     - 104
     - 2048
   * - 16
     - 1024
     - 151
     - 168
     - 2216

Each R leaves 17 cycles of margin over the bound. A replay on a ring link
delays the loop by at most 18 cycles, which the margin does not absorb, and
the replay budget below covers it.

The scheduler computes T and P at dispatch and sends them in the job context.
T fits in 12 bits and P in 11 bits. A traceback job holds at most 65,536
steps per core (2,048 blocks of 32 steps).

Processing element
------------------

The PE computes the recurrence of the interface specification for one cell a
step. D is formed one step ahead from the PE's query profile, which is the
matrix row of its query base (five signed 6-bit entries), loaded at pass load
into shadow registers and swapped at the PE's turnover step. The H-to-E
loop closes in one cycle. The comparisons of a step are made in parallel and
feed a one-hot select, so the loop holds one subtract, one compare and one
select level. At the slow corner a 20-bit add takes about 0.8 ns of the
2.78 ns cycle.

At its last band step the cell above a PE lies outside the row that PE k-1
computes, so the PE takes H and F of that cell from its edge inputs
(``edge_h`` and ``edge_f``) instead. Both are reduced by the gap penalties
into registers one step ahead, which keeps them off the H-to-E loop. The
edge inputs of PEs 1 and up are tied to NEG_INF. PE 0 of the first core
receives the boundary H of row -1 with F = NEG_INF in pass 0, and the cell
of the spill row after a left shift of the adaptive band. In every other
case both inputs hold NEG_INF.

Each PE emits its 4-bit pointer and keeps its best cell with the mode's
tie-break. At the end of a job the lane array reduces its PEs in a pipelined
tree. The group then reduces its cores over the clockwise ring, core by core,
ending at the last core, and the reduction carries the OR of the cores'
traceback overflow flags. The last core reports the result to the scheduler
and starts the walk. No walk is started for an empty local result, or in
global and semi-global mode for a best score of NEG_INF, and the scheduler
completes such a job from the result alone, as UNREACHED in the second case.

Pass and band controller
------------------------

The controller derives the mask of each PE from the step counter with comparisons
and counters. It loads the next pass's query bases, edge bases and column -1
values while the current pass runs, generates the pass-0 boundary row and the
target stream on the first core, reads the spill row on the first core and
writes it on the last core, and packs the last PE's outputs two cells per flit
for the ring. The advance enable is computed one cycle ahead from FIFO levels
and leaves a flop. A stall therefore does not reach a PE through a
combinational handshake. The core advances when PE 0's input for the step is present, the
outgoing row has space and the next pass's profile is loaded before any PE
turns over. The traceback store takes one pointer word each cycle and does
not stall the core.

Adaptive band
~~~~~~~~~~~~~

A job whose context has a band step D above 0 moves its band between passes
by the rule of the interface specification (Adaptive band). Within a pass the
band is the static band at that pass's offset, so the PEs, the lane array and
the row flits between the cores of a pass work as for a static job. The band
logic is kept in ``msw_band_ctrl``, one instance in each pass controller.

The decision is made at the group's last core. As the last PE's cells leave
the array, the controller keeps the computed cell of highest H in each row,
ties going to the first band step. At the end of row r of pass p, for p up to
P-3, a pipeline of four registered stages forms the move toward the centring
offset, caps it at D, adds it to the offset of pass p+1 and clamps the result
to the reach interval of pass p+2 in global and semi-global mode. The reach
interval starts at ``ctx.clip_lo`` and ``ctx.clip_hi`` and moves inward by D
after every decision, so no multiply is needed. The last core keeps its own
chain of decisions and does not wait for its own events to come back.

Each decision leaves the core as one ``CORE_EVT_BAND`` event with the run's
slot and epoch and ``band_lo`` set to the new offset. A decision waits in one
register while a poison or result event takes the event port, which is
enough because decisions are at least a period apart. The scheduler returns
each decision to every core of the group on ``band_valid`` and ``band_lo``,
in order, and the k-th pulse after a start is the offset of pass k+2.

.. list-table:: Offsets inside a core
   :header-rows: 1
   :widths: 25 75

   * - Store
     - Content
   * - Offset ring
     - Offset and shift of the four passes most recently known, indexed by
       pass number modulo 4. Passes 0 and 1 are known at the start, and every
       pulse adds the next pass. The load, the step sequence, the first
       core's row source and the last core's spill writer each read their
       own pass.
   * - Band table
     - The offset of every pass and of the pass before it,
       ``ceil(16384 / PES_PER_CORE)`` entries of 36 bits in ``msw_ram_sp``,
       written as each pass is announced. It is read once at the end of the
       job for the column of the best cell, and by the walker during the
       walk through ``msw_band_rd_if``. It is the only table of every
       pass's offset in the core.
   * - ``msw_band_if``
     - One pulse per pass, in pass order from pass 0 after every start, with
       the pass and its offset. A static job announces every pass at once,
       one a cycle. An adaptive job announces a pass in the cycle after its
       offset is known, which is before the first step of that pass enters
       the array.

A core does not wait for an offset that it has. When the next pass's offset
is missing, the core stalls in two places. The step sequence holds its last
step before the wrap to the pass, because the column of PE 0's first element
of the pass is formed at the wrap, and the load does not start the pass,
whose edge bases depend on its offset, until the offset is known. The pass
before it counts as loaded while the load waits, so the turn to that pass is
not delayed.

The last core writes only the spill cells that the next pass reads, band
steps 0 to min(W-1, W+Δ) of its bottom row, where Δ = lo_(p+1) - lo_p.
Steps below W-D are written whatever the shift, so the spill writer waits for
Δ only at step W-D of a row, and cells past the range are dropped. The spill row therefore holds W cells per row
after a right shift or no shift and W+Δ+1 after a left shift.

The first core feeds PE 0 of pass q from the spill row of pass q-1 with
element e taken from band step e+Δ. After a right shift it reads and drops
the first Δ cells, takes W-Δ cells and generates the last Δ elements. After
a left shift it generates the first -Δ elements, takes W+Δ cells and reads
one more cell, band step W+Δ, which PE 0 needs as the cell above its last
step. A generated element lies outside the band of the row above and holds
H = F = NEG_INF, except the diagonal source of column 0, which is the column
-1 boundary cell of the row above and holds the mode's boundary H of row
qN-1. The row source never waits for a spill cell outside the written range.

Target bases come from the spill cells where a cell is taken. A generated
element, and the element taken from the row's last cell after a right shift,
whose base field describes a column outside the band above, take their bases
from the target window instead. The source requests the window words of a
pass in the order its elements use them (the words of the left run, the spill
words of the row, then the words of the right run), so all of them share the
source's response queue. The requests follow a plan of their own in
``msw_row_segment``, which moves to the next pass as soon as the last request
of a pass is sent, so the reads of a pass start while PE 0 still takes the
elements of the one before. A right shift skips the cells of a spill word in
one cycle.

After a left shift the row source puts H and F of band step W+Δ of the
spill row on PE 0's edge inputs, and the step sequence holds PE 0's last step
of a pass until they are present.

Each PE counts for ``PERF_ACTIVE`` from its first cell of the job until it
ends its last row with a cell. The load gives every row two flags at its own
pass's offset, one for a cell in the row and one for no cell in the row or in
any later row of the PE. A static job marks the last row from the
descriptor's offset instead. In an adaptive job lo_(p+1) tells whether a
row of pass p is the PE's last. With D at most N the load marks the row as
the last when lo_(p+1) is already known as the row is written, which always
holds in pass 0. Otherwise the PE learns it from its row of pass p+1,
which is loaded only once lo_(p+1) is known and can arrive after the row's
last cell. A PE that has ended a row is therefore counted until its next
row is loaded, and it stops in that cycle when the row's flags rule out a
later cell. For such a PE the count exceeds the schedule's by the cycles
from its last cell to that load.

With D above N a row of a PE can lie past column Nt-1 or before column 0
while a later row of the same PE has cells again, so a row without a cell
does not end the count on its own. Such a PE stays counted until one of its
rows has a cell or it has no row left. In local mode the count also ends when
the row lies past column Nt-1 and either the row before it did too or no step
of D can bring the next row back, because the decision then holds for every
later pass.

Z-drop
~~~~~~

A job whose context has a Z-drop threshold above 0 applies the rule of the
interface specification (Z-drop) to its rows in row order. The cores of a
group take their rows in turn, so the running best passes from core to core
within a pass and from the last core back to the first between passes. Each
pass controller holds a drop unit (``msw_zdrop_unit``, in
``msw_pass_zdrop``) for its core's rows. A job with Z = 0 starts no drop
unit, sends no summary and computes exactly what it computes without the
feature.

.. list-table:: Z-drop formats in ``msw_pkg``
   :header-rows: 1
   :widths: 25 75

   * - Type
     - Content
   * - ``row_best_t``
     - One row's best H and band step, and H of cell (Nq-1, Nt-1) on the
       last row of a global job. A row without a computed cell carries
       NEG_INF.
   * - ``zdrop_sum_t``
     - The summary after a core's rows of a pass: B and its found bit, the
       dropped flag and drop row, the end entry of row Nq-1 and the pass
   * - ``summary_flit_t``
     - Payload of a ``FLIT_SUMMARY`` flit, laid out in the Ring protocol
       section
   * - ``LOST_ROW_NONE``
     - The smallest lost row of a core or group that lost no block

For a job with Z above 0, the PE's best-cell tracker restarts at the first
band step of each row, and at the row's last band step the PE hands its
row best to the pass controller. The PE therefore gains no comparator. The
tracker's value at the end of the job is not used, and the end cell comes
from the drop unit instead of the lane array's reduction tree. In global mode
the PE that computes cell (Nq-1, Nt-1) latches its H without a comparison,
because no row best has to hold it, and hands it with its row best.

The PEs of a core end their rows two steps apart in row order. The lane
array collects the row bests through a pipelined selection
(``msw_zdrop_sel``), which needs no arbitration because at most one PE ends a
row in a step, into one stream of one row per two steps, and attaches the
index of the PE so that the drop unit can number the row. The selection ORs
the row bests of each group of eight PEs in one registered stage and the
groups in a second, and it carries the core's step counter beside the
stream with the same two cycles of delay. A row whose last band step falls in
the leading steps that the pass controller skips has no computed cell and
hands no row best, and the drop unit treats it as a skipped row. The drop unit closes a
core's rows of a pass once the step counter has passed the end of the core's
last row of the pass, so a pass whose rows were all skipped still gives its
summary. On the core's own step counter, at which PE k works on band step m
of pass p at step p·T + 2k + m, the rows of pass p end at step
p·T + 2·(``PES_PER_CORE`` - 1) + W - 1. A row best that arrives at a later
step belongs to pass p+1, and the queue entry carries the lowest bit of its
pass.
A row numbered Nq or above is skipped like a row at NEG_INF.

.. list-table:: Drop unit ports
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Direction
     - Description
   * - ``start``, ``clear``
     - in
     - Start of a job, whose fields are read from the cycle after, and abort
   * - Job fields
     - in
     - Mode, e, Z, Nq, Nt, W, P, T, group size and the core's position
   * - ``row_best``, ``row_pe``, ``step_valid``, ``step``
     - in
     - The selection's stream and the step counter beside it
   * - ``offset_pass``, ``offset_lo``
     - out, in
     - Pass whose rows are tested and its offset from the offset ring
   * - ``sum_in_valid``, ``sum_in``
     - in
     - Summary that starts the next pass, taken in the cycle it is offered
   * - ``sum_out_valid``, ``sum_out_ready``, ``sum_out``
     - out, in, out
     - Summary of a pass, held until taken
   * - ``busy``
     - out
     - A row, a pass end or a summary out is still held

The drop unit queues the stream and processes one row a cycle through these
stages.

.. list-table:: Drop unit
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - Queue
     - Row bests wait until the summary of the rows before them is present
   * - 1
     - Row number from the pass and the PE index, and diagonal
       j - i = lo\ :sub:`p` + m, with the offset of the row's pass from the
       core's offset ring
   * - 2
     - Skip test, strict comparison with H\ :sub:`B`, update of B. The row
       leaves with the B that it is tested against.
   * - 3
     - Diagonal distance, the magnitude of (lo\ :sub:`p` + m) -
       (j\ :sub:`B` - i\ :sub:`B`), 16 bits, and H\ :sub:`B` -
       H\ :sub:`r` - Z in 22 bits
   * - 4 and 5
     - Product e × distance, 24 bits, in two registered halves
   * - 6
     - H\ :sub:`B` - H\ :sub:`r` - Z > product in 26 bits, first drop row
       latched

Only stage 2 holds a loop. A row after the drop row can update B in stage 2
before stage 6 finds the drop, so the unit takes the final B from the row
that dropped, which carries the B it was tested against. Rows after the drop
row pass through and change nothing. From the selection to the summary the
unit adds about 10 cycles. A pass is closed once its end has been seen on the
stream, its rows have left stage 6 and the previous summary out has been
taken. The summary out then gives the pass, the B of the dropping row or the
running B, the dropped flag and drop row, and the end entry. Its B fields are
0 while no row has set B, and its drop row is 0 while the job has not
dropped. The empty summary has every field at 0 except an end H of NEG_INF.

The drop unit of the group's first core starts pass 0 from the empty summary
and pass p from the summary of pass p-1, which reaches it with the band
event. Every other core starts a pass from the summary flit of the previous
core, which that core sends after its last row of the pass has left its drop
unit. A core holds room for two summary flits and takes each one as it
arrives. Two is enough, because a core that sends the summary of pass p has
started pass p, which needs the summary of pass p-2 from the last core, and
that summary exists only after every core has taken its flit of pass p-2.
The drop unit holds this room, so its summary input has no ready.
The unit keeps the end entry of row Nq-1 in its own register, the best cell
of the row in semi-global mode and the latched H in global mode. Local mode
fills it as semi-global mode does and never reads it. The entry is taken
from row Nq-1 whether or not the job has dropped, because a dropped job ends
at B. An entry at NEG_INF has column 0, and the found bit is set in the
summary of the pass that holds row Nq-1, also when that row hands no row
best.

The queue holds 2 × ``PES_PER_CORE`` row bests of H, band step, PE index and
pass bit, 38 bits at 64 PEs and 4,864 bits in all, so ``msw_fifo`` builds it
on a register-file macro, and an assertion in the drop unit's checker flags
a push into a full queue. At 16 PEs the 32 entries of 36 bits are flops.
The bound follows from the stall rule below. A core that starts pass q+1 has the summary of
pass q-1 from the last core, which exists only after its own drop unit has
taken every row of pass q-1. Its queue can therefore hold only rows of passes
q and q+1 until the summary of pass q arrives, and without it the core does
not start pass q+2.

Synthesized alone at the slow corner, the drop unit meets the 2,778 ps clock
with 477 ps to spare at 64 PEs (4,896 cells, one fakeregfile_128x64 macro,
``make synth-unit UNIT=msw_zdrop_unit``) and with 548 ps at 16 PEs
(8,611 cells, ``make synth-unit UNIT=msw_zdrop_unit UNIT_PARAMS=PES=16``).
The selection was not synthesized on its own.

The group's last core sends one ``CORE_EVT_BAND`` event for each pass p from
0 to P-2, or to min(p\ :sub:`Z`, P-2) for a job that drops, with the summary
of pass p beside the offset. A static job with Z above 0 sends these events
too, with the descriptor's offset, which its cores ignore. The event of pass P-2
carries no offset. An adaptive job's event waits for both the decision and
the summary, and the event chain and the scheduler's relay carry the summary
to every core of the group with the offset. The core event carries the
summary and the result's dropped flag and drop row, the job interface the
relayed summary (``band_sum``) and the job context the threshold.

A core does not start pass p+2 until it has the event of pass p. The step
sequence holds at the wrap to pass p+2 and the load of pass p+2 from the
shared buffer waits, as for a missing offset of an adaptive job, and a skip
of leading steps does not pass the start of pass p+2 either. When the
summary of pass p says that the job has dropped, the core does not start
pass p+2 and ends its job after pass p+1 as after its last pass. Every core
therefore runs passes 0 to min(p\ :sub:`Z` + 1, P - 1), sends and takes the
row and summary flits of exactly those passes, and leaves none of them in the
ring. The last core writes the spill row of pass p\ :sub:`Z` + 1 although no
pass reads it, and the commit waits for those writes.

The summary of pass p leaves the last core about 10 cycles after its last
row of the pass, and the relay takes 3 more. The first core needs it at the
start of pass p+2, about 2T - 2N - W steps after that row, which is at least
R + D. A job with Z above 0 that does not drop therefore keeps the period and
the stall-free wrap of a job with Z = 0.

The scheduler sees the dropped flag in the relayed summary of pass
p\ :sub:`Z`, and gives the DMA the job's last pass,
min(p\ :sub:`Z` + 1, P - 1). The DMA goes on fetching the query ahead as for
any job until then, and afterwards requests no slice past the last pass. Open
reads of such slices are received and their data discarded. Because the drop
is known at a time that depends on the traffic, the DMA takes an error on the
read of slice k, for k of 2 or more, as a failure of the run only once pass k
is known to run, which is when the summary of pass k-2 has arrived without
the dropped flag, and discards it when pass k does not run. A job with Z = 0
knows at dispatch that every pass runs. No core reads a slice of a pass that
it does not start, so no poisoned word of such a slice can fail the run.

A job of any Z commits only when the DMA shows no read open for its slot and
no core of its group is busy, so the shared-buffer writes of all its cores,
the unread spill writes included, have been acknowledged. A late read beat or
spill write can then never reach the next job of the slot, whatever its
epoch.

The end of the job follows the reduction over the clockwise ring as for
Z = 0, but the last core takes the end cell from its drop unit: B for a
dropped job, and otherwise B in local mode, where an H\ :sub:`B` of 0 gives
the empty result, and the end entry in global and semi-global mode, where an
end entry at NEG_INF gives UNREACHED. The walk
start carries the dropped flag, and the walker of a dropped global or
semi-global job emits the trailing soft clip of Nq - i\ :sub:`B` - 1 bases
after the last run, as it does in local mode. The result event carries the
dropped flag and i\ :sub:`Z` for the completion.

Each traceback store forms, as the steps of a block arrive, the smallest row
that has a computed cell in the block, and keeps the minimum of this value
over the blocks that it could not store. The reduction carries the minimum
over the group's cores in bits 70:55 of the reduction flit, with
``LOST_ROW_NONE`` when no core lost a block, beside the OR of the overflow
flags in bit 53, which is unchanged. The last core reports TB_OVERFLOW for a
dropped job exactly when this row is at or before i\ :sub:`B`, and for a job
that does not drop when any block was lost.

A retry or an abort stops the group, and a retry starts again from the empty
summary, so the summaries of the failed run are discarded with its other
flits and events. The watchdog limit is the job's full size.

The step sequence also holds the last step of pass p+1 until the relay of
pass p has arrived, so that the pointer word's last flag falls on the true
last step of a dropped job. The last pass of the job, P-1, does not wait for
the relay of pass P-2, because no pass follows it whether or not the job
drops. A PE whose row of pass p\ :sub:`Z` + 1 ends before the relay of pass
p\ :sub:`Z` arrives is counted in ``PERF_ACTIVE`` until the relay arrives,
which is listed among the known issues.

A traceback job of any Z enters its reduction only once the core's
traceback store has flushed its last record, so that an overflow of a block
in the job's last steps, and the lost row of a job with Z above 0, are final
when the reduction samples them. The walk waits for the same flush, so the
job ends about 5 cycles later than before (``top_perf_onecore16``).

.. list-table:: Z-drop targets
   :header-rows: 1
   :widths: 40 40 20

   * - Target
     - How it is met
     - Measured by
   * - 16-core score-only job above with Z above 0 and no drop, active-PE
       ratio at least 90%
     - T is unchanged, and the summary arrives within the slack of the band
       event
     - 93.30%, ``PERF_ACTIVE`` equal to the schedule
       (``top_perf_score16_zdrop``)
   * - 16 one-core jobs above with Z above 0 and no drop, lane utilization
       at least 65%
     - Same, and the commit's wait ends with the job's last transfers
     - 65.25% (``top_perf_onecore16_zdrop``), against 66.32% with Z = 0
   * - A job that drops runs no pass after p\ :sub:`Z` + 1
     - The stall rule and the summary of pass p\ :sub:`Z`
     - ``PERF_CELLS`` equal to the model's cells of the passes that run
       (``top_zdrop_cells``, ``top_zdrop_latency``, ``top_zdrop_band``,
       ``top_zdrop_retry``, at both builds)

Traceback
---------

The pointer word of a step (``PES_PER_CORE`` × 4 bits and a mask) is encoded
in blocks of 32 steps, each decodable alone. The block index holds one 32-bit
entry per block (the block's start address) in a RAM of 2,048 entries. When
the next block would not fit in the store or the index is full, the core stops
writing and sets its overflow flag, and scoring continues. The code and its
measured ratios are given in the Traceback code section.

The walker starts at the end cell when the walk start arrives, runs the affine
state machine and reads the store strictly backward (step s-1 for a left or up
move, s-2 for a diagonal move). Three segment decoders take any segment of any
block and write its rows into their own two-port RAMs, and a table maps each
resident segment to its RAM and rows. Each RAM holds 64 rows of
``PES_PER_CORE`` × 4 bits, which ``msw_ram_1r1w`` builds from four
fakeregfile_64x64 macros at 64 PEs (12 a core, 192 in the default build), from
two at 32 PEs and from flops at 16 PEs. The fetcher decodes only the segments
that the walk can reach, in walk order along the run that the walker's state
predicts (diagonal, up or left) and across the jump to the previous pass, and
a move that waits for a row may take the oldest slot that is neither the
walker's nor being written. The walk reads one row a cycle and sustains one
move a cycle, diagonal moves and pass jumps included, with the default store.
Gap runs stay below one move a cycle, the more so the closer they lie and the
fewer PEs a core has. When the path leaves a core's top row,
the walker sends a handoff to the previous core of the group, or from the
first core to the last core for the previous pass (see Routing within a
group). The handoff carries the position, the state, the open CIGAR run, the
staging write position and the progress. In a one-core group the handoff stays
inside the core. The fetch order, the slots and the measured rates are given
in the Walker decode section of Traceback code.

With an adaptive band the store and the walker take the offset of every pass
from the pass controller's announcements (``msw_band_if``), one a pass in pass
order. The encoder and the walker's decoders derive the active PEs of a step
from the offset of each PE's own pass, because the PEs of one step can belong
to two passes at the wrap. The store keeps the offsets of the last eight
passes in flops. The walker reads the band controller's table, which holds
every pass's offset, once the job has announced all its passes. Its offset
unit (``msw_tb_offsets``) translates band steps by the shift Δ at a pass jump,
reads the offset of a handed-off cell's own pass, and copies the offsets of
the passes around the walk into a 16-entry flop ring, in which the decoders
look up their passes. A core takes its next job only after its group's walk has
completed, so the walk never shares the table with the passes of another
job, and a core keeps one table. A static job uses the descriptor's offset
throughout, so its stream, its decode and its cycles are those of a static
band. The reads are described in the Pass offsets section of Traceback
code.

CIGAR staging
~~~~~~~~~~~~~

CIGAR words are staged in a ring at the end of the group's region of the
shared buffer and drained by the DMA while the walk runs. The walker counts
the words it has written and had acknowledged (staged), and the DMA counts the
words it has read from the ring (drained). The walker writes only while
staged minus drained is below the ring's capacity and waits for space
otherwise. A CIGAR of any length therefore passes through. A walker waits for
its staging writes to be acknowledged before it sends a handoff, which lets
the DMA take the largest staged count of the group's cores as the group's staged count. The
DMA writes word w to the host buffer at ``cigar_addr + 4*(cap-1-w)`` and
discards words with w ≥ cap, and the job then completes with CIGAR_OVERFLOW.

Shared buffer
-------------

The buffer has eight banks of 2,048 words of 256 bits, addressed by a 14-bit
word address with the bank in bits 2:0. Each bank is built from eight 2048×39
macros, one per 32-bit lane with a SECDED code. Each core has one read and one
write port, and the DMA has one of each. Arbitration is round-robin per bank
with one access per bank per cycle, and the crossbars are pipelined. The reads
of one client return in order. A write enables whole lanes, so no write needs
a read-modify-write. The writes of one client are performed in order, even
when the head write waits on a busy bank, and each is acknowledged when its
bank performs it. A client hands data to another client only after its writes
are acknowledged. A corrected error is counted and the data returned
corrected, and the corrected lanes are written back in a later cycle that no
client asks the bank for. An uncorrectable error marks the lane poisoned, and
the job that reads it fails. After reset every word is written with zeros, and
a request for a word waits until its row is written, as the interface
specification gives under "Reset".

Every client has a read queue and a write queue of two requests each, so a
client can issue a read and a write in every cycle. The head of each queue
asks the bank it addresses. The data of a write waits in an entry beside the
write queue, and its bank reads it from there in the cycle after the grant, so
the grant selects only addresses, lanes and flags. A core takes every read
return in the cycle it is offered (its ``rsp_ready`` is held high out of
reset), so its reads need no reserved return space, and each return reaches
the core through one register. The DMA can hold returns back. Its returns wait
in a queue of four entries, and a DMA read is accepted only when an entry is
reserved for its return. A bank takes a granted access through the stages
below.

.. list-table:: Bank pipeline
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - Grant
     - Round-robin grant over the queue heads, request crossbar, and the fill
       or a scrub in a cycle without a grant
   * - 1
     - Write data taken from the client's entry or the scrub, check bits
       formed, macro read or write, write counted for its acknowledgement and
       the spill commit count
   * - 2
     - Read data decoded, corrected and sent through the return crossbar,
       corrected lanes held for the scrub except those that a write in stage 1
       will overwrite
   * - 3
     - ECC event to the RAS manager
   * - Return
     - Core return register or the DMA's return queue

With no other traffic on the bank, a read returns 4 cycles after the cycle in
which it is accepted, and a write is acknowledged 3 cycles after it
(``sbuf_random`` prints both). A bank holds one waiting scrub. The corrected
lanes of a read are not scrubbed when another scrub waits, or is issued, in
the read's decode cycle, and the word is corrected again when it is next read.

Slots and regions
~~~~~~~~~~~~~~~~~

The buffer is split into one slot per core of S = 16384 >> clog2(``NUM_CORES``)
words (1,024 words, or 32 KiB, at 16 cores). Core c's slot starts at word
c·S. A job of G cores whose first core is f owns words f·S to (f+G)·S - 1,
its region, and the slot number is f.

.. list-table:: Region layout
   :header-rows: 1
   :widths: 22 14 14 50

   * - Area
     - First word
     - Words
     - Content
   * - Target window
     - 0
     - 512
     - Nibble j of the region is target base j
   * - Spill row
     - 512
     - 256
     - Cell n at lane n mod 8 of word 512 + (n / 8) mod 256
   * - Query slices
     - 768
     - 2 × 16
     - Slice k at word 768 + 16·(k mod 2), base k·N + r at nibble r
   * - CIGAR staging
     - 800
     - G·S - 800
     - CIGAR word w at lane w mod 8 of word 800 + (w / 8) mod (G·S - 800)

The DMA reports the target window ready, and each query slice written, only
after its writes are acknowledged. It writes slice k only once all cores of
the group has taken slices 0 to k-2.

Spill row
~~~~~~~~~

The last core writes one 32-bit spill cell per column of its bottom row, and
the first core reads it back in the next pass.

.. list-table:: Spill cell
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Content
   * - 19:0
     - H
     - H of the cell
   * - 22:20
     - base
     - Target base of the next column (band step m + 1), which the next
       row uses at step m one step earlier than a base of its own column
       would arrive
   * - 31:23
     - d
     - H - F when F is real and H - F ≤ 510, otherwise 511

A row flit carries two cells in payload bits 85:0, each cell holding H in
bits 19:0, F in bits 39:20 and the next column's base in bits 42:40. Bit 86
marks the second cell valid, bits 98:87 give the band step of the first
cell and bits 109:99 the pass. A reduction flit carries the best column in
bits 15:0, its row in bits 31:16, the score in bits 51:32, a found bit (52),
the OR of the cores' traceback overflow flags (53) and a poison bit (54).

The reader rebuilds F = H - d for d below 511. The code 511 means that F
cannot win any later comparison, and the reader forces F to NEG_INF. Because
oe is at most 510, F is exact wherever it can still beat the open value, and
the top code also covers F at NEG_INF and H at the saturation floor.

The buffer counts, per slot, the spill cells written, which are the enabled
lanes of writes flagged as spill in the writing client's order. The count is
cleared when the scheduler dispatches a job to the slot and is broadcast to
every core. The first core reads only cells below the count. Because one
client's writes are performed and acknowledged in order, the count advances
only over an unbroken run of written cells and does not cover a cell that is
still waiting on a busy bank.

Job scheduler
-------------

The scheduler has one job slot per core. A job takes the slot of the first
core of its group, and the slot follows the job from dispatch to its
completion entry or its retry. It holds the job's state, epoch, watchdog count
and result.

Allocation
~~~~~~~~~~

The scheduler checks every window of G consecutive cores that does not wrap
past core ``NUM_CORES - 1``. A window is free when its cores are available
(idle, healthy and not held) and the link pairs between them (see Ring) are
up. It can hold the job when its cores are healthy and none of those pairs is
dead. The window of the whole ring also uses the dateline pair. The head of
dispatch takes the free window with the lowest first core. It waits while some
window can hold it but none is free, and completes with NO_CORES when none can
hold it. For a retry, a window with a held core cannot hold the job, so a
retry that only held cores could take is refused.

The pair masks reach the allocation from registers, so a run can be
dispatched in the cycle in which one of its pairs goes down. Such a run fails
with LINK_ERROR if it loses a flit at the pair and is retried like any link
failure. A retry is allocated like a first dispatch, so after a link failure
it takes cores that do not span the down pair, or waits until the pair is up.

Descriptor checks
~~~~~~~~~~~~~~~~~

Each descriptor passes through a five-stage check before it reaches the head
of dispatch. The stages advance together, so a stall at the head holds all of
them.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Capture of the descriptor and its index
   * - 2
     - Range rules, the local band rule, the pass count P, the step
       D = min(S, floor(W/2)) and the period T = max(W, 2N + R + D), and
       the bounds A and B of the last pass's offset
   * - 3
     - P × T and (8 + P) × ``WDOG_LATENCY`` for the watchdog limit, and
       D × (P-2) and D × (P-3) for the reach intervals of passes 1 and 2
   * - 4
     - The scaled compute time, and the reach intervals
       [A - D·(P-2), B + D·(P-2)] and [A - D·(P-3), B + D·(P-3)]
   * - 5
     - The watchdog limit saturated to 32 bits, the reach check of the
       descriptor's offset in global and semi-global mode, the clamp
       interval of the context, and the CIGAR end address and
       ``gap_open_extend`` of the job record

Both products use P-2 and P-3 held at 0, so a job of one or two passes is
checked against [A, B]. A static job has D = 0, and its reach check is the
static band rule. The clamp interval is the reach interval of pass 2 in
global and semi-global mode when P is at least 3, and the whole range of
``band_off_t`` otherwise. The clamp interval of a valid job lies within
-83,774 to 98,111, so its saturation to ``band_off_t`` never binds.

Stages 2 to 4 carry the descriptor's fields of the job record with P, T and
D (518 bits), the invalid flag and the terms of their own checks. The CIGAR
end address and ``gap_open_extend`` are formed at stage 5 from the fields
they come from, and the fields that the record leaves at zero are not
carried. The descriptor's fields themselves cannot be dropped from the middle
stages. The stages advance together and hold up to five descriptors, the
DMA's descriptor queue frees an entry when the check takes it, and the job
record reads every field at stage 5, so each stage holds its own copy.

At 4 cores of 16 PEs the check holds 3,057 of the scheduler's 8,826 register
bits, 2,682 of them in the capture register, the fields of stages 2 to 4 and
the output record, and the scheduler has 31,250 cells and meets the clock
with +26 ps (``make synth-unit UNIT=msw_sched UNIT_PARAMS="NUM_CORES=4
PES_PER_CORE=16"``). With the whole record in every stage these figures were
3,270 and 2,898 of 9,039 register bits, 32,369 cells and +34 ps.

Job context
~~~~~~~~~~~

Every unit of a core copies the job context from ``msw_job_if`` in the cycle
of ``start``, so the scheduler keeps one copy of the fields that are the same
for every core of a job and loads it at each dispatch. Per core it keeps only
the group size, the position in the group, the slot and the epoch. The context
of a core is therefore complete only in its ``start`` cycle. Outside that cycle
only ``ctx.group_log2``, ``ctx.group_pos``, ``ctx.first_core``, ``ctx.slot``
and ``ctx.epoch`` hold the values of the core's current job.

A core's ``busy`` leaves it from a register. It is high from the cycle after
``start`` until the cycle after the pass controller, the walker and the
core's shared-buffer writes are all idle, so no path crosses the core from
``start`` or ``abort`` to the scheduler, which registers ``busy`` again.

The adaptive band adds three fields, which the descriptor checks compute
once per job. ``band_step`` is D, ``clip_lo`` and ``clip_hi`` are the clamp
interval of pass 2, and ``period`` includes D. A core steps the clamp
interval outward by D after every pass, so it needs no multiply. A retry
loads the context of its job record, so its cores start again from the
descriptor's offset and clamp interval.

Core events
~~~~~~~~~~~

An event of a core counts for a slot when the core belongs to the slot's group,
and the event names that slot and carries its current epoch. The events of a
group are passed down a chain from each core to the one below it, and the
chain is cut wherever two neighbouring cores belong to different groups or to
none. The first core of a group thus hands its slot the events of the whole
group, and the logic grows with the number of cores and not with cores times
slots.

Band decisions
~~~~~~~~~~~~~~

An adaptive job's band decisions come from the group's last core as
``CORE_EVT_BAND`` events, one per decision and in pass order. A job with Z
above 0 sends these events too, with the Z-drop summary of the pass. Each one
passes down the event chain like any event of the slot, and the scheduler
sends its ``band_lo`` and its summary (``band_sum``) to every core of the
group with a one-cycle ``band_valid`` pulse on ``msw_job_if``. All cores of
the group see the pulse in the same cycle, three cycles after the event is on
the last core's port.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - 0
     - The event is on the last core's ``msw_job_if``
   * - 1
     - The event register holds it, it matches the slot and epoch of the
       core's owner, and it passes down the chain to the slot while the slot
       is in its run state. Every core of the group sees it on the chain
       and loads the summary into a register of its own, which drives
       ``band_sum`` until the next band event
   * - 2
     - A register per slot holds the decision, its epoch and a valid flag
   * - 3
     - A register per core drives ``band_valid`` and ``band_lo``. It took
       its owner's decision only if the slot was still in its run state with
       the same epoch and was not failing in cycle 2

A failure increments the slot's epoch and stops its run in the same cycle,
so a decision still in the chain or the slot register when the run fails is
dropped. No pulse reaches a core in the cycle of its ``abort`` or after it,
and a decision of the failed run never reaches the cores of its retry. Events
of an old epoch are dropped at the input of the chain like any other kind. The
relay takes 21 register bits per slot and 137 per core, 118 of them for the
summary. Because a core takes the summary from the chain rather than from its
slot, the relay relies on band events coming from the group's last core only,
which the scheduler's checker asserts.

For a job with Z above 0 the relayed summary of pass p also tells the DMA
which passes run. The slot keeps P - 1 from its dispatch, and in cycle 2 it
queues a run message with the pass min(p + 2, P - 1), or min(p + 1, P - 1)
and the last flag when the summary has dropped. The flag is also set when the
pass is P - 1. A newer message of the slot replaces one still queued, a
failure or a dispatch removes it, and the lowest queued slot goes to the DMA
each cycle as ``run_valid``, in cycle 4 at the earliest. The pick does not
wait for the slot's failure or dispatch, whose paths are long, so a message
picked in such a cycle is dropped at the output a cycle later. This takes 37
register bits per slot and 20 for the message.

A job does not go from its result, or from its flushed CIGAR, straight to its
commit. Its slot waits in a state of its own, in which the watchdog still
runs and a failure or an abort still stops the job, until the DMA has no
transfer open for the slot and no core of the group is busy, both seen a cycle
late. Neither can start again while the slot waits, so the late view is safe.
The job then commits, which stops its watchdog and ends the effect of aborts,
and keeps its cores until its completion entry is queued. The completion takes
``dropped`` and ``drop_row`` from the result event, and both stay 0 for a job
with Z = 0.

Synthesized alone, the scheduler with the summary relay and the run messages
has 74,652 cells and 18,985 register bits at the default size and meets the
clock with +2 ps on the dispatch path named under Synthesis (``make
synth-unit UNIT=msw_sched``), and 35,736 cells and 10,270 register bits with
+8 ps at 4 cores of 16 PEs, on the descriptor check's last stage (``make synth-unit UNIT=msw_sched
UNIT_PARAMS="NUM_CORES=4 PES_PER_CORE=16"``). Before them it had 14,004
register bits at the default size. Of the 4,981 that they added, 2,160 are the
summary, dropped flag and drop row in the event register of each core, which
the scheduler did not read before.

Job records
~~~~~~~~~~~

The fields that only a retry reads back, which are the query and target
addresses, the watchdog limit and the job context, form a record of 481 bits.
Each dispatch writes its record into the row of its slot in a ``msw_ram_1r1w``,
and a retry reads its row when it becomes the pending retry. The read data
holds until the retry is dispatched, refused or aborted. No row is written
while a retry waits, because a pending retry holds back first-time jobs and
its slot still owns its cores. The slot keeps in registers only what its completion
entry and its checks read: the tag, which an abort by tag compares in every
cycle, the descriptor index, and the CIGAR address, end and capacity.

A core whose stop left DMA transfers open is held until the DMA clears the open
flag of its slot. A held core is never dispatched, so its owner still names
that slot, and the flag is looked up by the owner.

Modules
~~~~~~~

``msw_sched_dispatch`` holds the head of dispatch: the pending retry and the
job records, the allocation with its link pair registers, the match of host
aborts, and the owner, context, ``start``, ``abort`` and isolation of every
core. It reads ``cfg``, the isolation requests and the link pair masks from
the scheduler's ports. ``msw_sched`` holds the descriptor checks, the slots,
the event chain, the band relay with the run messages and the request
registers to the DMA. A dispatch reaches the slots, the sequence fetch and the
spill count restart as one ``dispatch_t`` record (``head``) beside its
``dispatch`` strobe.

.. list-table:: Ports of ``msw_sched_dispatch`` inside the scheduler
   :header-rows: 1
   :widths: 42 12 46

   * - Signals
     - Direction
     - Contents
   * - ``check_valid``, ``check_rec``, ``check_ready``
     - in, in, out
     - Checked descriptor at the end of the descriptor checks, and its
       acceptance
   * - ``head_complete``, ``head_cpl_grant``
     - out, in
     - Completion of that descriptor without a dispatch (INVALID or
       NO_CORES), and its grant by the completion arbiter
   * - ``fetch_free``
     - in
     - The sequence fetch register can take a request
   * - ``dispatch``, ``head``
     - out
     - Dispatch strobe, and the retry flag, first core, epoch, job fields
       and context fields of the dispatch
   * - ``slot_state``, ``slot_epoch``, ``slot_info``, ``abort_cores``,
       ``cpl_grant``
     - in, per slot
     - State, epoch, tag and CIGAR fields of the slot, the abort of its
       failing run, and the grant of its completion entry
   * - ``slot_dispatch``, ``retry_taken``, ``retry_refused``,
       ``host_abort``, ``cores_idle``
     - out, per slot
     - Dispatch to the slot, its retry taken or refused, a host abort of its
       job, and no core of its group busy
   * - ``core_busy``, ``core_held``
     - in, per core
     - Registered ``busy``, and the hold after a stop that left DMA
       transfers open
   * - ``owned``, ``owner``, ``core_start``, ``core_abort``, ``core_ctx``,
       ``isolated``
     - out, per core
     - Owner of the core, and its ``msw_job_if`` outputs

Memories
--------

Every RAM sits behind one of two wrappers in ``rtl/common``. An array of 4,096
bits or less is built from flops, and a larger one is tiled side by side and
in depth from one macro shape of the ASAP7 platform. The wrapper picks the
shape that needs the fewest macros and, among those, the one with the least
macro area.

.. list-table:: RAM wrappers
   :header-rows: 1
   :widths: 18 42 40

   * - Wrapper
     - Ports and timing
     - Macros
   * - ``msw_ram_sp``
     - One port with a write enable per lane. Read data follows the cycle
       after ``en`` and holds while ``en`` is low. A write cycle returns the
       old word.
     - fakeram7 2048×39, 256×256, 64×256, 256×32, 128×64, 256×34, 64×21,
       64×25 and 64×28, and fakeram 256×128, 256×64, 32×46, 512×8, 64×20 and
       64×22. A lane takes whole macro columns, because the macros have no
       write mask.
   * - ``msw_ram_1r1w``
     - One write and one read port. Read data follows the cycle after ``re``
       and holds while ``re`` is low. A read of the address written in the
       same cycle returns undefined data, and no user does it.
     - fakeregfile 64×64, 128×64 and 32×46, with the write mask tied high

``msw_fifo`` keeps the same rule. A FIFO of more than 4,096 bits and more than
two entries is built on ``msw_ram_1r1w`` with two head registers in front of
the RAM. A word pushed while the RAM is empty goes straight to the head, so the
FIFO keeps the ports and timing of the flop version: the output shows ahead, a
word pushed into an empty FIFO is visible in the next cycle, and a word moves
every cycle at full rate.

The make variable ``RAM_MACROS`` names every macro the wrappers can use. Lint,
the elaboration check and synthesis take the models and Liberty files of the
macros from it. The platform ships no simulation models, so ``dv/models``
holds one behavioural model per macro, with the pin names of its Liberty
file. Each model has a ``flip_bit(address, bit)`` task for error tests, and it
flags an unknown enable, address or write control from the first edge at
which its enable is known. A macro is reached at
``gen_macros.gen_row[r].gen_col[c].u_macro`` in ``msw_ram_sp`` and at
``gen_macros.gen_row[r].gen_col[c].gen_macro.u_macro`` in ``msw_ram_1r1w``.

.. list-table:: Memories in the default build
   :header-rows: 1
   :widths: 20 34 24 22

   * - Memory
     - Organisation
     - Macros per instance
     - Default build
   * - Shared buffer
     - 8 banks × 2048 × 256 bits, SECDED per 32-bit lane
     - 8 fakeram7_2048x39 per bank
     - 64
   * - Traceback store
     - 2048 × (``TB_STORE_KIB`` / 8 × 32) bits, SECDED per lane
     - ``TB_STORE_KIB`` / 8 fakeram7_2048x39
     - 16 per core, 256
   * - Block index
     - 2048 × 32 bits, SECDED
     - 1 fakeram7_2048x39
     - 1 per core, 16
   * - Band table
     - ceil(16,384 / ``PES_PER_CORE``) × 36 bits, 256 × 36 at 64 PEs
     - 1 fakeram_256x64
     - 1 per core, 16
   * - Walker's decoded rows
     - 3 RAMs of 64 × (``PES_PER_CORE`` × 4) bits
     - 4 fakeregfile_64x64 per RAM at 64 PEs
     - 12 per core, 192
   * - Z-drop queue
     - 2 × ``PES_PER_CORE`` × 38 bits, 128 × 38 at 64 PEs
     - 1 fakeregfile_128x64
     - 1 per core, 16
   * - Descriptor queue
     - 16 × 528 bits
     - 9 fakeregfile_64x64
     - 9
   * - Scheduler job records
     - 16 × 481 bits
     - 8 fakeregfile_64x64
     - 8

A core of the default build holds 31 macros (17 fakeram7_2048x39, 12
fakeregfile_64x64, one fakeregfile_128x64 and one fakeram_256x64), 496 in
all, and the build holds 577: 336 fakeram7_2048x39, 209 fakeregfile_64x64,
16 fakeregfile_128x64 and 16 fakeram_256x64, the counts of ``make
synth-split``.

The traceback store is 512 data bits wide at 128 KiB, 256 at 64 KiB and 128 at
32 KiB. The walker's decoded-row RAMs are described with the walker.

``make ram-audit`` lists every register array of more than 4,096 bits in the
default build and fails while one is left. It counts the bits that nonblocking
assignments write, so a pipeline or a reduction tree built by generate loops
counts only the registers it has.

Ring
----

Each ring stop has a clockwise and a counter-clockwise link to each
neighbour, carrying one flit per cycle in each direction, idle flits included.
Clockwise links carry row flits (``FLIT_ROW``, two cells of H, F and the next
column's base) and the best-cell reduction (``FLIT_REDUCE``).
Counter-clockwise links carry the walk start (``FLIT_WALK_START``) and the
handoffs (``FLIT_HANDOFF``), except the wrap handoff of a group smaller than
the ring. A stop delivers a flit whose destination is its core and forwards
the rest. A flit whose slot or epoch does not match the receiver's job is
dropped on receipt. The stop of an isolated core forwards in both directions
and delivers nothing. The link protocol (sequence numbers, acknowledgements,
credits, replay, the dateline and link failure) is given in the Ring protocol
section.

Stop structure
~~~~~~~~~~~~~~

Each direction of a stop has a link receiver (``msw_ring_link_rx``), a router
(``msw_ring_router``) and a link transmitter (``msw_ring_link_tx``), and every
link output leaves a register. A link carries the acknowledgements and credits
of the opposite link, so the two links between neighbouring cores form a link
pair. Pair k joins core k and core (k + 1) mod ``NUM_CORES``, and pair
``NUM_CORES - 1`` is the dateline pair. A stop holds one end of each of two
pairs. Its clockwise end, with the clockwise transmitter and the
counter-clockwise receiver, belongs to pair ``core_id``, and its
counter-clockwise end to pair ``core_id - 1``. An end controller
(``msw_ring_link_end``) per end keeps the end's state, link generation and
peer-seen bit, and runs its discards and their reports. ``msw_ring_ras``
passes the events of both directions to the stop's one RAS port, one a cycle,
and drives the ``link_fail`` output in the cycle of each RAS_LINK_FAIL event.

In the core, ``msw_core_ring_route`` connects the pass controller and the
walker to the stop's injection and delivery ports, and ``msw_core_link_evt``
turns a link failure of the core's run into its error event.

.. list-table:: Flit, in ``flit_t`` order from the most significant bit
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``data``
     - 1
     - 1 for a data flit, 0 for an idle or reset flit
   * - ``gen``
     - 1
     - Link generation of the sending end
   * - ``rst``
     - 1
     - 1 for a reset flit of the link handshake
   * - ``seen``
     - 1
     - In a reset flit, the sender's peer-seen bit
   * - ``ftype``
     - 3
     - ``FLIT_ROW``, ``FLIT_REDUCE``, ``FLIT_WALK_START``, ``FLIT_HANDOFF``
   * - ``vc``
     - 1
     - Virtual channel, 1 after the dateline link
   * - ``dest``
     - 4
     - Destination core
   * - ``slot``
     - 4
     - Job slot
   * - ``epoch``
     - 2
     - Job epoch
   * - ``seq``, ``ack``, ``nak``, ``credit0``, ``credit1``
     - 5, 5, 1, 5, 5
     - Link fields of the Ring protocol section
   * - ``payload``
     - 128
     - Message of the flit type
   * - ``crc``
     - 16
     - CRC-16-CCITT (polynomial 0x1021, initial 0xFFFF, no reflection, no
       final XOR) over all other bits of the flit, most significant first

The dateline links are the CW link out of core ``NUM_CORES - 1`` and the CCW
link out of core 0.

Routing within a group
~~~~~~~~~~~~~~~~~~~~~~

No flit leaves its group, so a link carries the traffic of at most one job,
and a link between two groups or next to an isolated core carries none. Rows
and the reduction go clockwise to the next core of the group, and the walk
start and the handoffs go counter-clockwise to a core of lower position. The
wrap handoff from the group's first core to its last core crosses the
dateline counter-clockwise only when the group is the whole ring. In a smaller
group the first core injects it clockwise, it passes the other cores of the
group, and the last core takes it from its clockwise delivery port to its
walker. The group's rows and reduction have passed by then. In a one-core group
the handoff stays inside the core. ``msw_core_ring_route`` picks the direction
from the group size taken at job start, and at the clockwise injection port it
serves rows and reductions ahead of a handoff. The stop forwards both
directions alike.

Link failure
~~~~~~~~~~~~

Out of reset both ends of every pair are up. An end goes down when its
transmitter has counted ``REPLAY_FAIL_LIMIT`` (8) consecutive replay timeouts
without acknowledgement progress, and the reset flits that it then sends bring
the other end of the pair down. A down end discards, one flit a cycle, the
unacknowledged entries of its replay buffer, the flits of its receiver's two VC
buffers and every flit that the router passes to its transmitter while it is
down. Its transmitter shows an open window and credits meanwhile, so the flits
waiting to enter the pair drain and the injection port stays ready. The end
reports the slot and epoch of a discarded data flit, as a RAS_LINK_FAIL event
and on ``link_fail``, when they differ from the last ones it reported since it
went down.

Flits of the failed run can outlast the handshake in the stop, for example in
a VC buffer behind a flit for the stop's own core. Each end controller
therefore keeps one bit per slot and epoch, set by each of its reports and
cleared when the core starts a run of that slot and epoch (``run_start``,
taken from the core's ``start`` and job context). The router compares the
slot and epoch of both VC heads and of the injection port with these bits
beside its arbitration, and a granted flit of a blocked run leaves its queue
without a push to the transmitter. The retry runs under the next epoch, so
its flits pass while the failed run's are discarded at the entry.

The pair comes back up through a handshake of reset flits. Each down end sends
a reset flit every cycle with its target generation and its peer-seen bit. It
restarts in that generation, with its sequence numbers and counts at zero and
8 credits per VC, once its discards are finished and a reset flit of that
generation with the seen bit set, or a good flit of that generation that is
not a reset, arrives. With nothing to discard, a pair is up again 9 cycles
after its failing end goes down.

The core turns a ``link_fail`` report that carries its run's slot and epoch
into one error event with ``link_error`` set, and the run fails with
LINK_ERROR and is retried once, as the interface specification gives under
"Retry". ``msw_top`` takes pair k as down while bit 0 of core k's
``link_down`` or bit 1 of core k+1's is set. The RAS manager
(``msw_ras_link``) counts the consecutive down cycles of each pair, and a pair
down for ``LINK_DEAD_CYCLES`` (16,384) cycles is dead until the host writes
its bit of ``RAS_LINK_CLEAR``. The down and dead masks show in
``RAS_LINK_DOWN`` and ``RAS_LINK_DEAD`` and go to the scheduler's allocation.
Both stops of a pair can report one run, so the RAS manager drops a
RAS_LINK_FAIL event whose pair, slot and epoch equal the last one it logged for
that pair, and the log holds one LINK_FAIL entry (kind 3) per pair and run.
A link failure isolates no core, because allocation already keeps runs off a
down or dead pair and the cores beside it stay usable.

Budgets
-------

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 30 50 20

   * - Target
     - How it is met
     - Measured by
   * - 16-core score-only job, 8,192-base query, 2,048-column band, active-PE
       ratio at least 90%
     - T = 2N + R = 2,216 at G = 16, and a PE is busy 2,048 of each 2,216
       steps (92.4%). The whole-job ratio cannot pass 88.9%, because the
       longest dependency chain is 2Nq + W cells.
     - top-level test, performance counters
   * - 16 one-core jobs, 300-base queries, 1,024-column windows, 200-cycle
       memory latency, lane utilization at least 65%
     - 4.56 M in-window cells allow 6,840 cycles. Descriptors take about 230
       cycles, two waves of dispatch reads end at about 650 to 860, compute
       takes about 4,900 to 5,060 after the leading masked steps are skipped,
       the walk about 320 and two serial write-response waits about 410, for
       about 6,500 to 6,900 cycles.
     - top-level test
   * - One CRC error per 10,000 ring flits costs at most 3%
     - About 12 data flits of the 16-core job are hit, and each replay
       delays the loop by at most 18 cycles (about 1.2%). Corrupted idle
       flits cost nothing.
     - top-level test with and without forced corruption
   * - Compressed store at most 50% of raw pointer bits
     - Code chosen by measurement on pairs with 5% substitutions and 1%
       indels
     - ``make tbcode``
   * - The 16-core job above with an adaptive band of S = 32, at least 90%
     - T = 2N + R + D = 2,248 at G = 16 and D = 32, and a PE is busy 2,048
       of each 2,248 steps (91.1%). A decision has R + D steps of slack
       before the first core needs it, so a moving band adds no stall.
     - top-level test
   * - The 16 one-core jobs above with S = 32, at least 65%
     - T = max(W, 2N + R + D) stays W = 1,024, so only the decision's
       latency at the wrap can cost steps.
     - top-level test

The measured figures are in the results table of the README, each with the
make target that measured it.

.. list-table:: Design figures
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Bound
     - Measured
   * - Hop latency Lh
     - 9 cycles
     - 5 cycles from injection to delivery by the ring stop, 9 from the last PE to the next core's first PE (``ring_latency``, core bench)
   * - Spill latency Ls
     - 32 cycles
     - about 30 cycles with the core bench's buffer model (``lane_core_rate``)
   * - Replay cost, bad flit to resent flit arriving
     - 18 cycles
     - 7 cycles, 21 when the replay request is also lost (``ring_single_error``, ``ring_nak_error``)
   * - Acknowledgement round trip
     - below 32 cycles
     - 5 cycles, from the pipeline depth
   * - Walker rate on diagonal runs and pass jumps
     - 1 move per cycle
     - 1.000 at 64, 32 and 16 PEs (``walk_rate``, ``walk_rate_32``, ``walk_rate_16``)
   * - Walker rate on gap runs
     - 1 move per cycle
     - 0.77 to 0.99, missed (``walk_rate_gap``, ``walk_rate_gap_32``, ``walk_rate_gap_16``,
       ``top_walk_rate_gap``, ``top_c4p32s128_walk_rate_gap``, ``top_c4p16s128_walk_rate_gap``)
   * - ``msw_pe`` worst setup slack, slow corner, 360 MHz
     - 0 ns or more
     - +13 ps (``make synth-unit UNIT=msw_pe``)
   * - 16-PE lane array worst setup slack, slow corner, 360 MHz
     - 0 ns or more
     - +19 ps (``make synth-unit UNIT=msw_lane_array UNIT_PARAMS=PES=16``)

Synthesis
---------

Every unit is synthesized on its own at the slow corner (ASAP7 RVT cells at
SS) against the 2,778 ps clock of 360 MHz, with input and output budgets of
0.3 of the period. The table lists cells (registers and macros included),
register bits and RAM macros for the default build (16 cores of 64 PEs with
128 KiB stores) and for 4 cores of 16 PEs with 32 KiB stores, as printed by
``make synth-table``. The pass controller contains the lane array, and the
lane array contains its PEs, so these rows overlap. At 16 PEs the walker's
decoded rows are flops.

By the synthesis tool's layout estimate every unit meets the clock at both
sizes. The smallest margins are the traceback store's at 4 cores (+2 ps),
the scheduler's at the default size (+3 ps, from its dispatch's abort value
to ``desc.ready``) and the pass controller's, +15 ps at the default size
and +10 ps at 4 cores. The 64-PE walker meets with +59 ps in the parse loop
of a segment decoder, whose figure moves with changes elsewhere in the decoders
(Traceback code, Walker decode). It missed by 19 ps at 64 PEs (``mask_at`` to
``cells_at``) until the record parser formed the next miss field and literal
mask offsets of every miss count before the count picks one. The 64-PE lane
array on its own, which missed by 6 ps from its ``head_f`` input port before
PE 0 took the edge F input, meets with +74 ps.

The table is of one ``make synth-table`` run after the core kept a single
table of pass offsets, the pass controller and the scheduler were split and
the PE took its activity count for adaptive jobs. The band table is the
pass controller's one macro at both sizes. The walker holds no macro at 4
cores, and its 12 macros at the default size are register files.

.. list-table:: Cells, register bits and macros per unit
   :header-rows: 1
   :widths: 28 12 12 10 12 12 10

   * - Unit
     - Cells, default
     - Register bits, default
     - Macros, default
     - Cells, 4 cores
     - Register bits, 4 cores
     - Macros, 4 cores
   * - PE
     - 2,179
     - 380
     - 0
     - 2,179
     - 380
     - 0
   * - Lane array
     - 143,524
     - 25,008
     - 0
     - 35,838
     - 6,260
     - 0
   * - Pass controller, with the lane array
     - 173,263
     - 31,663
     - 1
     - 68,237
     - 12,999
     - 1
   * - Traceback store
     - 107,033
     - 21,400
     - 17
     - 27,189
     - 6,011
     - 5
   * - Walker
     - 171,445
     - 20,796
     - 12
     - 115,219
     - 22,513
     - 0
   * - Ring stop
     - 36,158
     - 10,482
     - 0
     - 38,063
     - 10,482
     - 0
   * - Shared buffer
     - 122,401
     - 19,150
     - 64
     - 55,115
     - 8,316
     - 64
   * - DMA
     - 114,243
     - 25,636
     - 9
     - 68,296
     - 17,345
     - 9
   * - Scheduler
     - 56,697
     - 13,907
     - 8
     - 31,250
     - 8,826
     - 0
   * - Host interface
     - 4,656
     - 1,174
     - 0
     - 3,381
     - 770
     - 0
   * - RAS
     - 28,292
     - 6,249
     - 0
     - 10,047
     - 2,825
     - 0

Default build
~~~~~~~~~~~~~

The flat synthesis of the default build (``make synth``) stopped out of
memory under its 12 GB cap after about 28 minutes. ``make synth-split``
therefore times the default build in two parts. One core (``msw_core`` with
``CORE_INDEX=0``) is synthesized at full size, and the timing engine writes a
timing model of the core's netlist, with a setup and a hold check on each
input pin, a clock-to-output delay on each output and a combinational arc for
each path that crosses the core without a register. The top is synthesized
with that model standing for all 16 cores. The same engine times the core's
own paths and every path of the top, through the model and with no factor on
its delays, so every path of the build has one figure from one engine at the
slow corner. That engine sees ideal wires and an ideal clock, so the
synthesis estimates of the core and the top, which include wires, are given
beside it. The model is taken from core 0, and the cores differ only in their
core number. The synthesis notes (Default build in two parts) give the model's
fit against the engine's timing of the core's netlist.

.. list-table:: Default build at the slow corner (``make synth-split``)
   :header-rows: 1
   :widths: 34 18 18 15 15

   * - Part
     - Timing engine
     - Synthesis estimate
     - Cells
     - Macros
   * - Core
     - +240 ps
     - +16 ps
     - 518,417
     - 31
   * - Top with the 16 core models
     - +255 ps
     - +18 ps
     - 343,343
     - 81
   * - Default build
     - +240 ps
     - +16 ps
     - 8,638,015
     - 577

The core's synthesis estimate meets the clock with 16 ps in the parse loop of
walker segment decoder 2 (``cells_at[7]`` to ``mask_at[9]``), the same loop
that missed by 36 ps in the Z-drop round without a change of the walker
since. The timing engine's worst path of the core lies in the ring stop's
transmitter, at +240 ps with ideal wires. The walker synthesized alone at 64
PEs missed by 66 ps on that loop in the Z-drop round and met with +59 ps in
the release before. The worst path of the top by the timing engine runs
inside the DMA's CIGAR writer, and the worst path through a core pin meets
with +489 ps. The walker's path from its walk start and flit inputs to the
address of the band table's RAM has no register. It is not among the 20
worst path ends of the core, so it meets with at least +297 ps by the timing
engine.

Until the core's ``job.busy`` output took a register, the core's latest path
by its synthesis estimate was the combinational path from ``job.start`` to
``job.busy`` between the 0.3-period port budgets: a start clears the flits
that the row sink offers in its cycle, and the pass controller's busy counted
them. That path met with +7 ps in one run and missed by 49 ps and by 36 ps in
two others.

Layout
------

Every unit is placed and routed on its own at 4 cores of 16 PEs with 32 KiB
stores (``make pnr``, or ``make pnr-<run>`` for one run). A run passes when
every net is routed, the router reports no violation and no setup or hold
slack is negative at the slow (WC) and fast (BC) corners. The reset is timed
from clock tree synthesis on. The figures below are the standard cells after
layout (hold buffers included), their area, and the worst setup slack at the
slow corner and hold slack at the fast corner. All ten runs close. The lane
array, pass controller, walker and scheduler were laid out again on the RTL
of the table above, and the traceback store after the active set's division
change. The walker's band table is gone, so its run places no macro.

.. list-table:: Layout of each unit at 4 cores of 16 PEs, 32 KiB stores
   :header-rows: 1
   :widths: 30 14 14 10 16 16

   * - Run
     - Standard cells
     - Cell area (um²)
     - Macros
     - Setup slack, WC
     - Hold slack, BC
   * - Lane array (``make pnr-lane_array``)
     - 38,621
     - 4,960
     - 0
     - +211 ps
     - +12 ps
   * - Pass controller with the lane array (``make pnr-pass_ctrl``)
     - 77,325
     - 9,852
     - 1
     - +164 ps
     - +9 ps
   * - Traceback store (``make pnr-tb_store``)
     - 37,448
     - 4,264
     - 5
     - +506 ps
     - +9 ps
   * - Walker (``make pnr-tb_walk``)
     - 127,395
     - 16,821
     - 0
     - +216 ps
     - +11 ps
   * - Ring stop (``make pnr-ring_stop``)
     - 43,948
     - 6,429
     - 0
     - +155 ps
     - +12 ps
   * - Shared buffer (``make pnr-sbuf``)
     - 214,734
     - 15,251
     - 64
     - +320 ps
     - +17 ps
   * - DMA (``make pnr-dma``)
     - 81,623
     - 10,934
     - 9
     - +442 ps
     - +12 ps
   * - Scheduler (``make pnr-sched``)
     - 36,984
     - 5,202
     - 0
     - +278 ps
     - +12 ps
   * - Host interface (``make pnr-host_if``)
     - 4,418
     - 538
     - 0
     - +748 ps
     - +12 ps
   * - RAS (``make pnr-ras``)
     - 11,731
     - 1,668
     - 0
     - +325 ps
     - +11 ps

Every run takes the same constraints (``pnr/constraint.sdc``), with separate
minimum and maximum delays on every port. The port delays count from the
clock's arrival at one flop of the unit, because the units beyond the ports
hang on the same balanced clock tree and their registers see the clock as late
as the unit's own do. At each corner the ports are therefore as late as the
unit's own tree, and before the tree is built the clock is ideal. One flop
stands for every neighbour, and the skew between leaves is left to the clock
uncertainty. Macros are not taken as the reference, because their clock pins
are balanced against an insertion delay of their own.

The DMA registers the ring settings of the descriptor and completion queues
and its stop wait limit before use, so the burst size, the completion ring
space and both address sums start at registers. A register write takes effect
in the DMA one cycle after it reaches the configuration port, except the
descriptor enable and tail, which take two. The descriptor request address is
loaded from a next-address register, and the second cycle of the enable and
the tail lets that register follow a base or size written in the same cycle.
The DMA's worst hold slack at the fast corner, +12 ps (``make pnr-dma``), is
on the path from ``axi.rid`` into its read data queue.

``make pnr-equiv`` proves the routed netlist of each run equal to its RTL, and it
passes on all ten runs of the table. The four runs laid out again were proved
again each with ``make pnr-equiv-<run>``.
