Interface
=========

Maribor-SWA aligns one query against one target window per job, using the
Gotoh affine-gap recurrence in banded local, global or semi-global mode. The
host places 64-byte descriptors in a ring in host memory and reads 32-byte
completion entries from a second ring. Jobs run on groups of 1, 2, 4, 8 or 16
cores. A job returns its score, its end and start coordinates and a CIGAR in
BAM encoding, which is written into a buffer that the descriptor names.

The subsystem is seen through an AXI4-Lite register port, an AXI4 manager port
into host memory and one interrupt line. It has one clock and one synchronous,
active-low reset.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Parameter
     - Default
     - Legal values
     - Meaning
   * - ``NUM_CORES``
     - 16
     - 2 to 16
     - Cores on the ring
   * - ``PES_PER_CORE``
     - 64
     - 16, 32, 64
     - Processing elements per core, one query row each
   * - ``TB_STORE_KIB``
     - 128
     - 32, 64, 128
     - Traceback pointer store per core, in KiB

The build values can be read from the BUILD register.

Ports
-----

Directions are given from the subsystem's side. The AXI4 manager has no lock,
QoS, region or user signals.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 360 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_awvalid``
     - in
     - 1
     - Register write address valid
   * - ``s_axil_awready``
     - out
     - 1
     - Register write address ready
   * - ``s_axil_awaddr``
     - in
     - 12
     - Register write byte address
   * - ``s_axil_wvalid``
     - in
     - 1
     - Register write data valid
   * - ``s_axil_wready``
     - out
     - 1
     - Register write data ready
   * - ``s_axil_wdata``
     - in
     - 32
     - Register write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write byte strobes
   * - ``s_axil_bvalid``
     - out
     - 1
     - Write response valid
   * - ``s_axil_bready``
     - in
     - 1
     - Write response ready
   * - ``s_axil_bresp``
     - out
     - 2
     - Write response, always OKAY
   * - ``s_axil_arvalid``
     - in
     - 1
     - Register read address valid
   * - ``s_axil_arready``
     - out
     - 1
     - Register read address ready
   * - ``s_axil_araddr``
     - in
     - 12
     - Register read byte address
   * - ``s_axil_rvalid``
     - out
     - 1
     - Read data valid
   * - ``s_axil_rready``
     - in
     - 1
     - Read data ready
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Read response, always OKAY
   * - ``m_axi_arvalid``
     - out
     - 1
     - Read address valid
   * - ``m_axi_arready``
     - in
     - 1
     - Read address ready
   * - ``m_axi_arid``
     - out
     - 4
     - Read ID
   * - ``m_axi_araddr``
     - out
     - 64
     - Read byte address
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one
   * - ``m_axi_arsize``
     - out
     - 3
     - Always 5 (32 bytes a beat)
   * - ``m_axi_arburst``
     - out
     - 2
     - Always INCR
   * - ``m_axi_arcache``
     - out
     - 4
     - Constant
   * - ``m_axi_arprot``
     - out
     - 3
     - Constant
   * - ``m_axi_rvalid``
     - in
     - 1
     - Read data valid
   * - ``m_axi_rready``
     - out
     - 1
     - Read data ready
   * - ``m_axi_rid``
     - in
     - 4
     - Read data ID
   * - ``m_axi_rdata``
     - in
     - 256
     - Read data
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a read burst
   * - ``m_axi_awvalid``
     - out
     - 1
     - Write address valid
   * - ``m_axi_awready``
     - in
     - 1
     - Write address ready
   * - ``m_axi_awid``
     - out
     - 4
     - Write ID
   * - ``m_axi_awaddr``
     - out
     - 64
     - Write byte address
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 5 (32 bytes a beat)
   * - ``m_axi_awburst``
     - out
     - 2
     - Always INCR
   * - ``m_axi_awcache``
     - out
     - 4
     - Constant
   * - ``m_axi_awprot``
     - out
     - 3
     - Constant
   * - ``m_axi_wvalid``
     - out
     - 1
     - Write data valid
   * - ``m_axi_wready``
     - in
     - 1
     - Write data ready
   * - ``m_axi_wdata``
     - out
     - 256
     - Write data
   * - ``m_axi_wstrb``
     - out
     - 32
     - Byte strobes
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a write burst
   * - ``m_axi_bvalid``
     - in
     - 1
     - Write response valid
   * - ``m_axi_bready``
     - out
     - 1
     - Write response ready
   * - ``m_axi_bid``
     - in
     - 4
     - Write response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Normal operation
----------------

The host programs the ring bases and sizes, sets ``CTRL.enable`` and then
submits work by writing descriptors into the descriptor ring and advancing
``DQ_TAIL``. The subsystem fetches descriptors in ring order, validates and
dispatches them in that order, and writes one completion entry per descriptor.
Completions may come back in any order and carry the descriptor's tag and ring
position. The host learns of new completions from ``CQ_TAIL`` or from the
completion interrupt, and returns the entries by advancing ``CQ_HEAD``.

Descriptor ring
~~~~~~~~~~~~~~~

The descriptor ring holds 2\ :sup:`n` entries of 64 bytes, where n is
``DQ_SIZE_LOG2`` and lies in [1, 16]. Indices count descriptors modulo
2\ :sup:`16`. Descriptor k has the ring position k mod 2\ :sup:`n` and is read
from ``DQ_BASE + 64 * (k mod 2^n)``. The entries from ``DQ_HEAD`` up to
``DQ_TAIL`` belong to the subsystem, and the host must not change them. The
subsystem fetches the entries from ``DQ_HEAD`` up to
``DQ_TAIL`` and may read ahead of ``DQ_HEAD`` into that range. ``DQ_HEAD``
advances over a descriptor once its read has returned with OKAY, in ring
order, and the host may then reuse the entry. The hardware does not check that
``DQ_TAIL - DQ_HEAD`` (modulo 2\ :sup:`16`) is at most 2\ :sup:`n`. A larger
distance makes it fetch ring entries again.

Completion ring
~~~~~~~~~~~~~~~

The completion ring holds 2\ :sup:`n` entries of 32 bytes, where n is
``CQ_SIZE_LOG2`` and lies in [1, 15]. A ring of 2\ :sup:`16` entries is not
supported because its full and empty states cannot be told apart with 16-bit
indices. Completions are numbered in the order in which their entries are
queued to the completion writer, counting from 0 after reset. Completion e has
the ring position e mod 2\ :sup:`n` and is written to
``CQ_BASE + 32 * (e mod 2^n)``. Completion e is written only when
``e - CQ_HEAD`` (modulo 2\ :sup:`16`) is less than 2\ :sup:`n`. Otherwise
the completion writer waits for the host to advance ``CQ_HEAD``.

``CQ_TAIL`` counts the published entries. An entry is published when its
B response was OKAY and all earlier entries are published. The host must read
only entries below ``CQ_TAIL``. The phase bit of an entry is 1 in the first
pass through the ring after reset and toggles at each wrap. A host can
therefore also poll the ring memory, but must not advance ``CQ_HEAD`` past
``CQ_TAIL``, because an entry whose write failed is written again at its own
position. At most 16 entries are held between ``CQ_TAIL`` and the newest
entry, and the completion writer waits while 16 are held.

A job that cannot queue its completion keeps its cores. The host must
therefore consume completions and should size the completion ring no smaller
than the descriptor ring.

Descriptor
----------

All multi-byte fields are little endian. Reserved bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Offset
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - ``tag``
     - Copied into the completion entry
   * - 0x04
     - 1:0
     - ``mode``
     - 0 local, 1 global, 2 semi-global, 3 invalid
   * - 0x04
     - 2
     - ``score_only``
     - 1 skips the traceback and the CIGAR
   * - 0x04
     - 3
     - reserved
     -
   * - 0x04
     - 6:4
     - ``group_log2``
     - The job runs on G = 2\ :sup:`g` cores, g at most 4
   * - 0x04
     - 7
     - reserved
     -
   * - 0x04
     - 14:8
     - ``band_shift``
     - S, the largest shift of the band per pass, 0 to 64 (Adaptive band);
       0 keeps the band static
   * - 0x04
     - 15
     - reserved
     -
   * - 0x04
     - 31:16
     - ``zdrop``
     - Z, the Z-drop threshold, unsigned (Z-drop); 0 turns Z-drop off
   * - 0x08
     - 63:0
     - ``query_addr``
     - Byte address of the query, first base in the low nibble
   * - 0x10
     - 63:0
     - ``target_addr``
     - Byte address of the target window, first base in the low nibble
   * - 0x18
     - 63:0
     - ``cigar_addr``
     - Byte address of the CIGAR buffer, 4-byte aligned
   * - 0x20
     - 15:0
     - ``query_len``
     - Nq, 1 to 16384
   * - 0x20
     - 31:16
     - ``target_len``
     - Nt, 1 to 32768
   * - 0x24
     - 15:0
     - ``band_lo``
     - lo, signed diagonal offset of the band's left edge
   * - 0x24
     - 31:16
     - ``band_width``
     - W, 1 to 2048
   * - 0x28
     - 7:0
     - ``gap_open``
     - o, unsigned
   * - 0x28
     - 15:8
     - ``gap_extend``
     - e, unsigned
   * - 0x28
     - 31:16
     - ``cigar_cap``
     - CIGAR buffer size in 32-bit words
   * - 0x2C
     - 149:0
     - ``matrix``
     - Substitution matrix s[q][t] (q the query base, t the target base),
       entry k = 5q + t at bits 6k+5:6k, counted from bit 0 of byte 0x2C,
       each a signed 6-bit value
   * - 0x2C
     - 159:150
     - reserved
     -

A descriptor is invalid, and completes with status INVALID without running,
when any of these holds:

* ``mode`` is 3.
* Nq is 0 or above 16384, or Nt is 0 or above 32768.
* W is 0 or above 2048.
* ``group_log2`` is above 4.
* ``score_only`` is 0 and ``cigar_addr[1:0]`` is not 0.
* S is above 64.
* The mode is global or semi-global and lo lies outside the reach interval
  of pass 1 (Adaptive band). For a static band this says that, in global
  mode, the end cell (Nq-1, Nt-1) lies outside the band, that is
  Nt - Nq - lo is not in [0, W-1], and, in semi-global mode, that row Nq-1
  has no computed cell.
* The mode is local and the static band at lo has no computed cell.

A valid descriptor whose group is larger than ``NUM_CORES``, or that no run of
healthy cores can hold (see Dispatch), completes with status NO_CORES.

Sequences
---------

Query and target are packed as 4-bit codes, two bases per byte. Base j of a
sequence at byte address a lies in byte a + j/2, in the low nibble for even j
and the high nibble for odd j. The address may be any byte address. Codes 0 to
4 are A, C, G, T and N, and codes 5 to 15 are read as N (code 4). The matrix
row and column of a base are its code after this mapping.

Alignment rules
---------------

Scores
~~~~~~

Scores are 20-bit two's complement values. The code -524288 (``20'h80000``)
stands for minus infinity (written NEG_INF below). Real scores lie in
[-524287, 524287], and sat(x) clamps x into that range. Saturation does not
produce NEG_INF. Two saturating operators are used:

* a ⊖ p is NEG_INF when a is NEG_INF, and sat(a - p) otherwise.
* a ⊕ s is NEG_INF when a is NEG_INF, and sat(a + s) otherwise.

Comparisons are plain signed comparisons, in which NEG_INF loses to any real
score. The completion reports a score sign-extended to 32 bits.

A gap of length L costs o + L·e, where o and e are the descriptor's unsigned
penalties. The first position of a gap therefore costs oe = o + e (up to 510).

Coordinates and band
~~~~~~~~~~~~~~~~~~~~

Row i is query position i (0 to Nq-1) and column j is target position j (0 to
Nt-1). Row i of the band covers the columns i + lo to i + lo + W - 1. The band
step of cell (i, j) is m = j - i - lo. A cell is computed when
0 ≤ i < Nq, 0 ≤ j < Nt and 0 ≤ m < W.

Row -1 (for j from -1 to Nt-1) and column -1 (for i from -1 to Nq-1) are
boundary cells. They hold E = F = NEG_INF and the H values below, whatever the
band, and they have no pointer. Any other cell that is not computed is
masked, holding H = E = F = NEG_INF and no pointer.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - Mode
     - H(-1, -1)
     - H(-1, j), j ≥ 0
     - H(i, -1), i ≥ 0
   * - local
     - 0
     - 0
     - 0
   * - global
     - 0
     - sat(-(o + (j+1)·e))
     - sat(-(o + (i+1)·e))
   * - semi-global
     - 0
     - 0
     - sat(-(o + (i+1)·e))

Adaptive band
~~~~~~~~~~~~~

A job whose descriptor has ``band_shift`` S above 0 may move its band between
passes toward the best cell of the rows computed so far. The band of a pass
is the static band at that pass's offset, and only the offset changes from
pass to pass. The rules below fix every offset from the sequences and the
descriptor alone, never from timing.

.. code-block:: text

   N     = G * PES_PER_CORE          rows per pass
   P     = ceil(Nq / N)              passes
   D     = min(S, floor(W / 2))      step of the job
   pass p holds rows p*N to min(p*N + N, Nq) - 1, at offset lo_p

A job with D = 0 has a static band: lo_p = lo for every pass. A job with
D above 0 is adaptive. Its passes 0 and 1 use lo_0 = lo_1 = lo. At the end
of pass p, for p from 0 to P-3, the offset of pass p+2 is decided from row
r = p*N + N - 1, the last row of pass p, as follows.

1. The best cell of row r is its computed cell (in pass p's band) of
   largest H, with ties going to the smallest column j*. The decision holds
   (u = 0) when row r has no computed cell, when its best H is NEG_INF, or in
   local mode when its best H is 0.
2. Otherwise the band is moved toward the offset that puts the best cell in
   band step floor(W/2):
   u = clamp((j* - r - floor(W/2)) - lo_(p+1), -D, D).
3. lo_(p+2) = lo_(p+1) + u in local mode. In global and semi-global mode
   lo_(p+2) = clamp(lo_(p+1) + u, L_(p+2), U_(p+2)), with the reach
   interval of pass q

   .. code-block:: text

      L_q = A - D * (P - 1 - q)
      U_q = B + D * (P - 1 - q)
      global:       A = Nt - Nq - W + 1,   B = Nt - Nq
      semi-global:  A = 2 - Nq - W,        B = Nt - Nq

[A, B] holds the offsets at which the last pass's band contains the end
cell (global) or a column of row Nq-1 inside the window (semi-global). A
descriptor is valid in these two modes only when lo lies in
[L_q, U_q] for q = min(1, P-1), so every later clamp can be met within
one step of D. For a static band, or when P is at most 2, that interval is
[A, B]. Local mode has no reach interval, and a band that moves outside the
window is masked there as anywhere else.

Consecutive offsets differ by at most D, which is at most half the band, so
the bands of two consecutive passes overlap by at least half their width.
Every other rule of this section holds with the pass's own offset: the band
step of cell (i, j) is m = j - i - lo_p for the pass p that holds row i, a
cell is computed when it lies in the window and 0 ≤ m < W, and cells of the
row above that lie outside that row's band are masked. Row -1 and column -1
hold their boundary values whatever the offsets. Pointers, tie-breaks, the
best cell and the CIGAR follow the rules below unchanged. The completion of
an adaptive job has the same fields as that of a static job, and the offsets
of its passes are not reported.

The reach interval keeps the end cell (global) or a column of row Nq-1
(semi-global) inside the last pass's band, but it cannot keep a path to it.
A band whose rows meet the window only where no computed cell of the row
above and no boundary cell leads, for example after a pass that lay wholly
outside the window, holds only NEG_INF cells from then on. When the end cell of a
global or semi-global adaptive job holds NEG_INF, no walk runs and the job
completes with status UNREACHED and score NEG_INF. Example: global, Nq = 26,
Nt = 8, lo = 6, W = 15, S = 12 on 5 rows per pass is valid, because lo lies
in [L_1, U_1] = [-60, 10], and ends UNREACHED. A static band never reaches
this status.

Recurrence
~~~~~~~~~~

For a computed cell, with q the query base of row i and t the target base of
column j::

   E(i,j) = max( H(i,j-1) ⊖ oe, E(i,j-1) ⊖ e )
   F(i,j) = max( H(i-1,j) ⊖ oe, F(i-1,j) ⊖ e )
   D(i,j) = H(i-1,j-1) ⊕ s[q][t]
   H(i,j) = max( D, E, F )          global and semi-global
   H(i,j) = max( 0, D, E, F )       local

E is the horizontal gap (a deletion from the query, CIGAR D) and F the
vertical gap (an insertion, CIGAR I).

Pointer and tie-break
~~~~~~~~~~~~~~~~~~~~~

A computed cell has a 4-bit pointer. Bits 1:0 give the H source (0 ZERO,
1 DIAG, 2 E, 3 F), bit 2 is ``e_ext`` and bit 3 is ``f_ext``.

* ``e_ext`` is 1 when E(i,j-1) ⊖ e is strictly greater than H(i,j-1) ⊖ oe. On
  a tie the gap is opened.
* ``f_ext`` is 1 when F(i-1,j) ⊖ e is strictly greater than H(i-1,j) ⊖ oe.
* In local mode a cell whose H is 0 has source ZERO. Otherwise the source is
  the first of DIAG, E and F, in that order, whose value equals H.
* In global and semi-global mode the source is the first of DIAG, E and F
  whose value equals H. A cell whose three candidates are all NEG_INF has
  source DIAG.

Best cell
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - End cell
   * - local
     - The largest H over all computed cells. Ties go to the smallest i, then
       the smallest j. A best score of 0 gives the empty result.
   * - semi-global
     - The largest H over the computed cells of row Nq-1. Ties go to the
       smallest j.
   * - global
     - Cell (Nq-1, Nt-1).

The end coordinates are exclusive: ``query_end`` = i\ :sub:`end` + 1 and
``target_end`` = j\ :sub:`end` + 1. A job that drops ends at the cell given
under Z-drop instead.

The empty result has score 0, all four coordinates 0 and no CIGAR words. It
is reported with status OK even when the traceback store overflowed, because
no walk is needed.

Traceback
~~~~~~~~~

The walk starts at the end cell in state H and runs until it stops. Operations
come out end first.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - State
     - Condition
     - Action
   * - H at (i, j)
     - source ZERO
     - Stop. The cell is not part of the alignment.
   * - H at (i, j)
     - source DIAG
     - Emit M, go to H at (i-1, j-1).
   * - H at (i, j)
     - source E
     - Go to E at (i, j).
   * - H at (i, j)
     - source F
     - Go to F at (i, j).
   * - E at (i, j)
     - any
     - Emit D. Go to E at (i, j-1) when ``e_ext`` is 1, else to H at
       (i, j-1).
   * - F at (i, j)
     - any
     - Emit I. Go to F at (i-1, j) when ``f_ext`` is 1, else to H at
       (i-1, j).

Reaching a boundary cell in state H ends the path:

* At (i, -1) with i ≥ 0, global and semi-global mode emit a leading
  insertion of i+1. Local mode emits nothing.
* At (-1, j) with j ≥ 0, global mode emits a leading deletion of j+1.
  Semi-global and local mode emit nothing.
* At (-1, -1) nothing is emitted.

Let (i\ :sub:`a`, j\ :sub:`a`) be the cell where the path stops (the ZERO
cell or the boundary cell). Then ``query_start`` = i\ :sub:`a` + 1 and
``target_start`` = j\ :sub:`a` + 1, except that a leading insertion gives
``query_start`` = 0 and a leading deletion gives ``target_start`` = 0.

Local mode adds soft clips: an S run of ``query_start`` at the front and an S
run of Nq - ``query_end`` at the end, each left out when it is zero.

CIGAR
~~~~~

Each CIGAR word is ``len << 4 | op`` with a 28-bit length and the operations
M = 0, I = 1, D = 2 and S = 4. Adjacent equal operations are merged into one
run. Word w counts from the end of the alignment (w = 0 is the last run) and
is written to ``cigar_addr + 4 * (cap - 1 - w)``, where cap is the
descriptor's ``cigar_cap``. A CIGAR of n words therefore lies in forward order
in the n words that end at the end of the buffer, starting at
``cigar_first = cigar_addr + 4 * (cap - n)``. A job that completes OK writes
no word of its buffer below ``cigar_first``.

When n is larger than cap, the words with w ≥ cap are discarded, the buffer
holds the last cap runs in forward order, and the job completes with status
CIGAR_OVERFLOW. No byte outside the buffer is ever written.

A traceback job whose pointers do not fit its cores' traceback stores
completes with status TB_OVERFLOW and the exact score and end coordinates,
except that a dropped job needs only the blocks that its walk can reach
(Z-drop). The capacity of the store depends on the pointer code and is given
in the Traceback code section.

Z-drop
~~~~~~

A job whose descriptor has ``zdrop`` Z above 0 ends its alignment at the
first row that falls too far below the best row before it, so that a pair
that stops aligning costs at most two passes more than the rows it aligns.
Z-drop applies in every mode and with a static or an adaptive band, and
every value of ``zdrop`` is valid. A job with Z = 0 computes exactly what it
computes without the field.

The rule is applied to the rows in row order. The best cell of row i is its
computed cell of largest H, ties going to the smallest column. A row that has
no computed cell, or whose best H is NEG_INF, is skipped. The running best
B = (H\ :sub:`B`, i\ :sub:`B`, j\ :sub:`B`) is set by the first row that is
not skipped, and a later row replaces it only when its best H is strictly
larger. B is therefore the local end cell of the rows seen so far, with the
tie-break of the Best cell section. A row r that is not skipped and does not
replace B, with best cell (H\ :sub:`r`, r, j\ :sub:`r`), drops the job when

.. code-block:: text

   H_B - H_r - e * |(j_r - r) - (j_B - i_B)|  >  Z

where e is ``gap_extend``. The test uses exact integer arithmetic, and none
of its terms saturates, although the left side can leave the score range. The
first row that drops the job is the drop row i\ :sub:`Z`, and no row after it
counts for anything. A row whose best H equals H\ :sub:`B` keeps B and cannot
drop the job, because Z is at least 1.

A dropped job ends at B in every mode. Its score is H\ :sub:`B`, and
``query_end`` and ``target_end`` are i\ :sub:`B` + 1 and j\ :sub:`B` + 1.
The walk starts at B in state H and follows the Traceback rules of the
job's mode, including where the path stops and which leading runs it emits.
In global and semi-global mode the Nq - i\ :sub:`B` - 1 query bases after
row i\ :sub:`B` become a trailing soft clip, an S run of Nq - ``query_end``
at the end of the CIGAR that is left out when it is zero, so the CIGAR still
spans the whole query. Local mode adds its usual soft clips. A dropped local
job has H\ :sub:`B` above Z and never gives the empty result, and no dropped
job completes UNREACHED, because B never holds NEG_INF.

A job that never drops completes exactly as with Z = 0. Its end cell is the
one of the Best cell section (the best cell overall in local mode, the best
cell of row Nq-1 in semi-global mode and cell (Nq-1, Nt-1) in global mode),
and it completes UNREACHED where an adaptive band left that cell at NEG_INF.

The completion of a dropped job has ``dropped`` set and ``drop_row`` equal
to i\ :sub:`Z`, and its status is OK, TB_OVERFLOW or CIGAR_OVERFLOW by the
usual rules, with the result fields of that outcome. Every other completion
has both fields at 0.

The walk of a dropped job reads no row after i\ :sub:`B`. Let L be the
smallest row that has a computed cell in a block of pointers that a core of
the group could not store (Blocks and the block index, in the Traceback code
section). A traceback job that drops completes with TB_OVERFLOW exactly when
a block was lost and L ≤ i\ :sub:`B`. A traceback job that does not drop
completes with TB_OVERFLOW when any block was lost, as with Z = 0.

Passes and transfers
^^^^^^^^^^^^^^^^^^^^

With N rows per pass and P passes as defined under Adaptive band, the drop row
lies in pass p\ :sub:`Z` = floor(i\ :sub:`Z` / N). A dropped job runs passes
0 to min(p\ :sub:`Z` + 1, P - 1) and no other, whatever the timing of its
cores, and a job that does not drop runs all P passes. The passes that run
are computed in full, the rows after i\ :sub:`Z` included, so ``PERF_CELLS``
adds the computed cells of rows 0 to min((p\ :sub:`Z` + 2)·N, Nq) - 1, and
``PERF_ACTIVE`` counts each PE up to its last cell in the last pass that
runs. For example, a one-core job at 64
PEs with Nq = 1,024 has P = 16, and if it drops at row 150 (pass 2) it runs
passes 0 to 3.

The query is fetched ahead as for any job, so a job that never drops waits
for no slice. Once the drop is known, no slice of a pass after the last one that
runs is requested. Reads of such slices that are already open are received
and their data is discarded. A SLVERR or DECERR on the read of a slice fails
the run only once the slice's pass is known to run, and never for a pass that
does not run, so the status never depends on when the drop became known. No core
reads such a slice from the shared buffer. The RAS manager logs these
responses as any other.

The watchdog limit is computed from all P passes, whether or not the job
drops. A retry runs the job again from pass 0 with no running best and gives
the same result, and an abort stops a job with Z above 0 as any other.

Z-drop and the adaptive band are independent. The best cell of a row is taken
over the row's band at the offset of its pass, and the offsets of the passes
that run follow the Adaptive band rules unchanged. A band that has left the
window, or whose cells hold only NEG_INF, gives skipped rows. An adaptive job
that ends UNREACHED with Z = 0 therefore ends UNREACHED with any Z unless a
row before the band lost its path drops it.

Examples
^^^^^^^^

The examples use match 2, mismatch -4, N -1, o = 4 and e = 1.

A semi-global job with query ACGTACGGGG, target ACGTACTTTT, lo = -1, W = 3
and Z = 6 aligns its first six bases on diagonal 0. The rows are tested as
follows.

.. list-table::
   :header-rows: 1
   :widths: 14 18 18 50

   * - Row
     - Best H
     - Best cell
     - Outcome
   * - 0 to 5
     - 2 to 12
     - (i, i)
     - Each replaces B, which ends at (5, 5) with H\ :sub:`B` = 12
   * - 6
     - 8
     - (6, 6)
     - 12 - 8 - 0 = 4, not above 6, B is kept
   * - 7
     - 4
     - (7, 7)
     - 12 - 4 - 0 = 8, above 6, row 7 is the drop row

The job completes with status OK, ``dropped`` set, ``drop_row`` 7, score 12,
query 0 to 6, target 0 to 6 and the CIGAR 6M4S. With Z = 0 the same job
ends at (9, 9) with score -4 and the CIGAR 10M. In global and local mode the
job also drops at row 7 with the same completion.

A global job with query ACGT, target ACGTA, lo = -1 and W = 4 has the row
bests 2, 4, 6 and 8 on diagonal 0, and each of them replaces B, so no Z drops
it. With Z = 0 and with any Z above 0 it completes with score 3 at
(3, 4), query 0 to 4, target 0 to 5, the CIGAR 4M1D and ``dropped`` clear.
Its end cell is no row's best, because row 3's best is 8 at (3, 3).

Completion entry
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Offset
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - ``tag``
     - The descriptor's tag
   * - 0x04
     - 7:0
     - ``status``
     - Status code
   * - 0x04
     - 8
     - ``score_only``
     - The descriptor's ``score_only`` bit
   * - 0x04
     - 9
     - ``retried``
     - Set when the job was dispatched a second time
   * - 0x04
     - 10
     - ``dropped``
     - Set when the job ended at a drop row (Z-drop)
   * - 0x04
     - 14:11
     - reserved
     - 0
   * - 0x04
     - 15
     - ``phase``
     - 1 in the first pass through the ring, toggles at each wrap
   * - 0x04
     - 31:16
     - ``cigar_words``
     - n, the CIGAR length in words, saturating at 65535
   * - 0x08
     - 31:0
     - ``score``
     - Score, sign-extended
   * - 0x0C
     - 15:0
     - ``query_start``
     -
   * - 0x0C
     - 31:16
     - ``query_end``
     - Exclusive
   * - 0x10
     - 15:0
     - ``target_start``
     -
   * - 0x10
     - 31:16
     - ``target_end``
     - Exclusive, up to 32768
   * - 0x14
     - 15:0
     - ``desc_index``
     - The descriptor's position in the ring (its index modulo 2\ :sup:`n`)
   * - 0x14
     - 31:16
     - ``drop_row``
     - The drop row i\ :sub:`Z` when ``dropped`` is set, otherwise 0
   * - 0x18
     - 63:0
     - ``cigar_first``
     - Address of the first CIGAR word

.. list-table:: Status codes
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - The job completed
   * - 1
     - TB_OVERFLOW
     - The traceback store overflowed
   * - 2
     - CIGAR_OVERFLOW
     - The CIGAR is longer than the buffer
   * - 3
     - INVALID
     - The descriptor is invalid
   * - 4
     - NO_CORES
     - No run of healthy cores can hold the group
   * - 5
     - ABORTED
     - The host aborted the job
   * - 6
     - WATCHDOG
     - The watchdog expired on the last run
   * - 7
     - MEM_ERROR
     - An uncorrectable memory error poisoned the last run
   * - 8
     - DMA_SLVERR
     - A transfer of the last run got SLVERR
   * - 9
     - DMA_DECERR
     - A transfer of the job got DECERR
   * - 10
     - LINK_ERROR
     - A ring link pair of the group went down and lost flits of the last run
   * - 11
     - UNREACHED
     - The adaptive band left no path to the end cell (Adaptive band)

.. list-table:: Result fields by outcome
   :header-rows: 1
   :widths: 30 14 20 12 24

   * - Outcome
     - ``score``
     - Coordinates
     - ``cigar_words``
     - ``cigar_first``
   * - OK with traceback
     - exact
     - all four
     - n
     - ``cigar_addr + 4*(cap-n)``
   * - OK, empty local result, with or without ``score_only``
     - 0
     - all 0
     - 0
     - ``cigar_addr + 4*cap``
   * - OK with ``score_only``
     - exact
     - ends, starts 0
     - 0
     - 0
   * - TB_OVERFLOW
     - exact
     - ends, starts 0
     - 0
     - 0
   * - CIGAR_OVERFLOW
     - exact
     - all four
     - n
     - ``cigar_addr``
   * - UNREACHED
     - NEG_INF
     - all 0
     - 0
     - 0
   * - INVALID, NO_CORES, ABORTED and failures
     - 0
     - all 0
     - 0
     - 0

Jobs
----

Dispatch
~~~~~~~~

Descriptors are validated and dispatched strictly in ring order, and a
descriptor at the head of dispatch blocks the ones behind it. A job of
G = 2\ :sup:`g` cores is given the first run of G consecutive cores, in core
index order and without wrapping past core ``NUM_CORES - 1``, whose cores are
healthy and idle and whose link pairs are up. A core is idle when it holds no
job and no DMA transfer of a stopped group is open on its behalf (see Retry).
A core is healthy when it is neither isolated nor waiting to be isolated.

Link pair k joins core k and core (k + 1) mod ``NUM_CORES``, so pair
``NUM_CORES - 1`` joins the last core to core 0. A run uses the pairs between
its cores, and a run of ``NUM_CORES`` cores also uses pair ``NUM_CORES - 1``.
A pair is up when it is neither down nor dead (see Link pairs). A dead pair
breaks runs like an isolated core, and a down pair breaks them like a busy
core. When runs of G healthy cores exist whose pairs are not dead, but each of
them holds a core that is not idle or a pair that is down, the head waits.
When no such run exists, the job completes with NO_CORES.

The group's first core names the job's slot in the shared buffer.

Dispatch starts the watchdog, clears the slot's spill count and starts the
fetch of the target window and query. A job runs until it commits or fails.
An invalid descriptor, or one that completes with NO_CORES, commits at the
head of dispatch without running.

Watchdog
~~~~~~~~

Each job has a cycle limit, computed when its descriptor is validated from
the register values of that moment and used for both runs:

.. code-block:: text

   N     = G * PES_PER_CORE
   R     = 8 * G + 40
   D     = min(S, floor(W / 2))
   T     = max(W, 2 * N + R + D)
   P     = ceil(Nq / N)
   limit = ((P * T + Nq + Nt) << WDOG_SCALE) + (8 + P) * WDOG_LATENCY

The limit is computed in 32 bits and saturates at 2\ :sup:`32` - 1. The count
starts again at each dispatch and stops at commit. After reset it does not
advance until the shared buffer has finished its initialization, so jobs
submitted at once are fetched meanwhile and that time never counts against
them. The watchdog expires in the
cycle in which the count reaches the limit. The second term allows for the job's serial
memory round trips, and ``WDOG_LATENCY`` should be set to the host memory's
worst round trip in cycles.

Commit
~~~~~~

A job commits when its result is final, all B responses of its CIGAR writes
have arrived, every read of its run has returned and every shared-buffer write
of its cores has been acknowledged, so no data of the job reaches the next job
of its slot. Once the result is final and the CIGAR writes are answered, the
DMA requests no further part of the job's sequences and discards the late
beats of its reads. A SLVERR or DECERR on such a beat is logged by the RAS
manager and does not fail the job. At commit the
watchdog stops, and aborts have no effect on the job from then on. The job
keeps its cores until its completion entry has been queued to the completion
writer. The completion write follows, and the entry is published as described
under Completion ring.

Retry
~~~~~

A run fails on a watchdog expiry, an uncorrectable memory error read by the
job, a SLVERR on one of its transfers or a ring link failure. A run has a link
failure, and fails with LINK_ERROR, when a link pair that it uses goes down and
discards a data flit of the run. The group is then stopped, and the job is
queued once more at the head of dispatch, ahead of all first-time
descriptors. The retry is allocated like any dispatch, may use the same cores
and sets ``retried``. After a link failure it therefore runs on cores that do
not span the down pair, or waits until the pair is up again. A second failure
completes the job with the status of that failure. A DECERR is not retried,
and the job completes at once with DMA_DECERR. If no run of healthy cores can
hold the retry any more, for example because the pair has become dead, the
job completes with the status of its first failure.

Stopping a group aborts its cores, makes flits and DMA returns of the old run
be discarded where they arrive, waits for the slot's outstanding DMA transfers
and then frees the cores. The host buffer of a failed or aborted job may hold
CIGAR words of the failed run, but never outside the buffer.

The wait for the outstanding transfers lasts at most
``2 * WDOG_LATENCY + 64`` cycles, with the value that ``WDOG_LATENCY`` holds
during the wait, so a memory that never answers cannot keep a job from
completing. If transfers are still open then, the job goes on to
its retry or completion as usual, the RAS log records an event of kind
WATCHDOG from the DMA with the slot in its info field, and the group's cores
are not allocated again until the last of those transfers has returned. A
retry that could only be allocated to such cores is refused, and the job
completes with the status of its first failure. A memory that never answers a
read therefore completes the job with WATCHDOG, after its retry where another
run of cores can hold it.

Abort
~~~~~

A write to ``ABORT`` aborts every job with that tag that has been dispatched
and not committed, including a job waiting for its retry. A write of 1 to
``ABORT_ALL`` bit 0 does the same for all such jobs. The job's group is
stopped as for a retry, and the job completes with status ABORTED. Its
``retried`` bit shows whether the retry had been dispatched. Descriptors not yet dispatched are not affected, and an abort
that matches no job is ignored.

Drain
~~~~~

While ``CTRL.drain`` is 1 no first-time descriptor is dispatched or
completes at the head of dispatch.
Retries still dispatch, and running jobs go on to commit. The drain is done
when no job is running, waiting for its retry or waiting for its completion
write to be published. ``STATUS.draining`` is 1 while the drain is not done,
and the ``drain_done`` interrupt bit is set when it becomes done. A drain set
while no job is running, waiting for its retry or waiting for its completion
write is done at once and sets ``drain_done``. Clearing ``CTRL.drain``
resumes dispatch.

Isolation
~~~~~~~~~

A core is isolated by the host through ``RAS_ISOLATE`` or by the RAS manager,
whose request for a core is raised when that core's traceback memories
reported uncorrectable errors in two job runs, or when its count of corrected
locations (see `RAS log and counters`_) passes ``RAS_CORR_THRESH``. A
request takes effect only when the core is idle, that is after its current
job has queued its completion entry or its group has been stopped. The core
then shows in ``RAS_ISOLATED``, is not allocated, and its ring stop forwards
traffic in both directions and delivers nothing locally.

Uncorrectable errors count once per job run of a core, because a walk reads a
damaged word many times and the retry rewrites the store. A single upset
therefore never isolates a core, and a job that fails on one can be retried on
the same cores. Writing ``RAS_UNCORR`` or ``RAS_CORR``
clears the per-core counts of that kind and withdraws the RAS manager's
requests that it raised. A core is restored once neither its ``RAS_ISOLATE``
bit nor a RAS request is set.

A link failure isolates no core. The pair masks of dispatch already keep
jobs off a failed pair, and a core next to it stays usable by runs that do not
span it.

Link pairs
~~~~~~~~~~

Each ring stop reports whether its end of each of its two pairs is down, and
a pair is down while either end reports it. The ring link protocol describes
when a pair goes down and how it comes back up. ``RAS_LINK_DOWN`` shows the
pairs that are down now.

A pair whose ``RAS_LINK_DOWN`` bit stays set for 16,384 consecutive cycles
becomes dead, 16,384 cycles after the bit was set, and shows in
``RAS_LINK_DEAD``. A cycle in which the pair is up restarts the count. A dead
pair stays dead when it comes up again, until the host writes 1 to its bit of
``RAS_LINK_CLEAR``. The write clears the dead flag and restarts the count, so
a pair that is still down becomes dead again 16,384 cycles after the clear.
Bits of pairs at and above ``NUM_CORES`` read 0 in both status registers and
are ignored in ``RAS_LINK_CLEAR``.

DMA transfers
-------------

Bursts use INCR, 32-byte beats and a start address that is a multiple
of 32 bytes, and never crosses a 4 KiB boundary. A sequence fetch reads only
the 32-byte beats that hold bases of its sequence. At most 16 reads are
outstanding. A sequence fetch that a 4 KiB boundary splits issues its next
burst on the ARID of its open burst, so that the two return in order, and
every other read takes an ARID with no read outstanding. Read data may return
interleaved across IDs. Write IDs carry no meaning, and several writes may be
outstanding on one ID. ``m_axi_arcache``, ``m_axi_awcache``,
``m_axi_arprot`` and ``m_axi_awprot`` are constant. Write strobes cover only
the bytes that a transfer owns. A CIGAR write touches only its buffer and a
completion write only its 32-byte entry. A response of EXOKAY is treated as
OKAY. A read fails when any of its beats returns SLVERR or DECERR.

The transfers of the subsystem are:

* descriptor fetch, in ring order, ahead of dispatch,
* target window and query fetch of a running job, the query as far ahead as
  the job's query buffer allows and, once a job has dropped, no further than
  its last pass (Z-drop),
* CIGAR write-back during the walk, downward from the end of the buffer,
* completion write-back, one entry per burst, after all B responses of the
  job's CIGAR writes.

Writes of one job may overlap, and completion writes of several jobs may
overlap. The completion interrupt for an entry is raised only after that
entry's B response.

.. list-table:: Error responses
   :header-rows: 1
   :widths: 22 39 39

   * - Transfer
     - SLVERR
     - DECERR
   * - Descriptor fetch
     - The fetcher stops at the failed entry. ``DQ_ERROR`` records the
       response and index, ``STATUS.dq_error`` and the ``dq_error``
       interrupt bit are set.
     - Same as SLVERR
   * - Sequence fetch
     - The run fails and is retried once. A second failure completes the job
       with DMA_SLVERR.
     - The job completes with DMA_DECERR, without retry.
   * - CIGAR write
     - Same as for a sequence fetch
     - Same as for a sequence fetch
   * - Completion write
     - The entry is held and ``CQ_TAIL`` stops before it. ``CQ_ERROR``
       records the response and index, ``STATUS.cq_error`` and the
       ``cq_error`` interrupt bit are set. The job is not run again.
     - Same as SLVERR

The RAS manager also logs each SLVERR and DECERR.

A CIGAR staging word that the shared buffer returns poisoned fails the run
as an uncorrectable memory error, so the job is retried once and a second
failure completes it with MEM_ERROR.

Descriptor reads are handled in ring order, and ``DQ_ERROR`` names the
earliest entry with a failed beat and ``DQ_HEAD`` stops at it. The entries
before it are dispatched, also those of the same burst, and descriptors read
past it are discarded. Writing 1 to ``DQ_ERROR`` bit 0 clears the error and restarts
the fetch at ``DQ_HEAD``.

Completion writes continue past a failed entry while they fit the ring, and
each entry is kept until its B response. ``CQ_ERROR`` names the earliest
failed entry in ring order. Writing 1 to ``CQ_ERROR`` bit 0 clears the error
and rewrites the entries whose write had failed, and no others. Once they
are written, ``CQ_TAIL`` advances over them and the entries behind them whose
B responses were OKAY.

Registers
---------

The register port is AXI4-Lite with 32-bit data and a 12-bit byte address.
All responses are OKAY. Unmapped addresses read as 0 and ignore writes.
Read-only registers ignore writes, write-only registers read as 0, and bits
outside the fields below read as 0. A field resets to 0 unless the table
gives another value.

Write strobes are honoured per byte. A byte whose strobe is 0 keeps its value
in a RW register and is taken as 0 in a W1C, write-only or self-clearing
field, so a write with no strobe set has no effect. A write to ``RAS_CORR``,
``RAS_UNCORR`` or ``RAS_LOG_POP`` acts when any strobe is set, whatever the
data.

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 12 50

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D535741
     - "MSWA"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x008
     - ``BUILD``
     - RO
     - build
     - 7:0 ``NUM_CORES``, 15:8 ``PES_PER_CORE``, 23:16 ``TB_STORE_KIB``
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - 0 enable, 1 drain
   * - 0x014
     - ``STATUS``
     - RO
     - 0x1
     - 0 idle, 1 draining, 2 dq_error, 3 cq_error
   * - 0x018
     - ``ABORT``
     - WO
     -
     - 31:0 tag of the job to abort
   * - 0x01C
     - ``ABORT_ALL``
     - WO
     -
     - 0 abort all jobs
   * - 0x020
     - ``DQ_BASE_LO``
     - RW
     - 0
     - Descriptor ring base bits 31:6, bits 5:0 read 0
   * - 0x024
     - ``DQ_BASE_HI``
     - RW
     - 0
     - Descriptor ring base bits 63:32
   * - 0x028
     - ``DQ_SIZE_LOG2``
     - RW
     - 0
     - 4:0 n, 2\ :sup:`n` entries, n in [1, 16]
   * - 0x02C
     - ``DQ_TAIL``
     - RW
     - 0
     - 15:0 host producer index
   * - 0x030
     - ``DQ_HEAD``
     - RO
     - 0
     - 15:0 hardware consumer index
   * - 0x034
     - ``DQ_ERROR``
     - RW
     - 0
     - 0 error (W1C), 2:1 response, 31:16 ring position of the failed
       entry. Writing 1 to bit 0 clears bit 0 only. The response and
       position keep their values until the next error.
   * - 0x040
     - ``CQ_BASE_LO``
     - RW
     - 0
     - Completion ring base bits 31:5, bits 4:0 read 0
   * - 0x044
     - ``CQ_BASE_HI``
     - RW
     - 0
     - Completion ring base bits 63:32
   * - 0x048
     - ``CQ_SIZE_LOG2``
     - RW
     - 0
     - 4:0 n, 2\ :sup:`n` entries, n in [1, 15]
   * - 0x04C
     - ``CQ_HEAD``
     - RW
     - 0
     - 15:0 host consumer index
   * - 0x050
     - ``CQ_TAIL``
     - RO
     - 0
     - 15:0 published entries
   * - 0x054
     - ``CQ_ERROR``
     - RW
     - 0
     - 0 error (W1C), 2:1 response, 31:16 ring position of the failed
       entry. Writing 1 to bit 0 clears bit 0 only. The response and
       position keep their values until the next error.
   * - 0x060
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 4:0 enable per ``IRQ_STATUS`` bit
   * - 0x064
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - 0 completion, 1 dq_error, 2 cq_error, 3 ras, 4 drain_done
   * - 0x070
     - ``WDOG_SCALE``
     - RW
     - 2
     - 2:0 shift of the watchdog's size term
   * - 0x074
     - ``WDOG_LATENCY``
     - RW
     - 512
     - 15:0 cycles per serial memory round trip
   * - 0x080
     - ``RAS_CORR``
     - RW
     - 0
     - 31:0 corrected errors, saturating, a write clears
   * - 0x084
     - ``RAS_UNCORR``
     - RW
     - 0
     - 31:0 uncorrectable errors, saturating, a write clears
   * - 0x088
     - ``RAS_CORR_THRESH``
     - RW
     - 0xFFFF
     - 15:0 per-core corrected-error threshold
   * - 0x08C
     - ``RAS_ISOLATE``
     - RW
     - 0
     - 15:0 host isolation request per core
   * - 0x090
     - ``RAS_ISOLATED``
     - RO
     - 0
     - 15:0 cores isolated now
   * - 0x094
     - ``RAS_LOG_COUNT``
     - RO
     - 0
     - 4:0 entries held (0 to 16), 8 overflow
   * - 0x098
     - ``RAS_LOG_POP``
     - WO
     -
     - Any write pops the oldest entry
   * - 0x0A0
     - ``RAS_LOG_W0``
     - RO
     - 0
     - Oldest entry: 3:0 kind, 7:4 source, 11:8 core, 31:16 info
   * - 0x0A4
     - ``RAS_LOG_W1``
     - RO
     - 0
     - Oldest entry: 31:0 cycle stamp
   * - 0x0B0
     - ``RAS_LINK_DOWN``
     - RO
     - 0
     - 15:0 link pairs down now
   * - 0x0B4
     - ``RAS_LINK_DEAD``
     - RO
     - 0
     - 15:0 link pairs dead
   * - 0x0B8
     - ``RAS_LINK_CLEAR``
     - WO
     -
     - 15:0 a 1 clears the pair's dead flag and restarts its count
   * - 0x0C0
     - ``PERF_CTRL``
     - RW
     - 0
     - 0 freeze, 1 clear (reads 0)
   * - 0x0C4
     - ``PERF_CYCLES_LO``
     - RO
     - 0
     - Cycles in which any job runs, bits 31:0
   * - 0x0C8
     - ``PERF_CYCLES_HI``
     - RO
     - 0
     - Bits 63:32
   * - 0x0CC
     - ``PERF_CELLS_LO``
     - RO
     - 0
     - Computed-cell updates, bits 31:0
   * - 0x0D0
     - ``PERF_CELLS_HI``
     - RO
     - 0
     - Bits 63:32
   * - 0x0D4
     - ``PERF_ACTIVE_LO``
     - RO
     - 0
     - Active PE cycles, bits 31:0
   * - 0x0D8
     - ``PERF_ACTIVE_HI``
     - RO
     - 0
     - Bits 63:32
   * - 0x0DC
     - ``PERF_JOBS``
     - RO
     - 0
     - Completions queued, of any status

Control and status
~~~~~~~~~~~~~~~~~~

While ``CTRL.enable`` is 0 no descriptor is fetched and no first-time
descriptor is dispatched. Retries, running jobs and completion writes go on.
The ring bases and sizes must be changed only while ``CTRL.enable`` is 0 and
``STATUS.idle`` is 1. ``STATUS.idle`` is 1 when no job is queued, running,
waiting for its retry or waiting for its completion write to be published.

Interrupt
~~~~~~~~~

Each ``IRQ_STATUS`` bit is set by its event and cleared by writing 1 to it.
The events are:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set when
   * - 0
     - completion
     - ``CQ_TAIL`` advances
   * - 1
     - dq_error
     - ``DQ_ERROR`` is set
   * - 2
     - cq_error
     - ``CQ_ERROR`` is set
   * - 3
     - ras
     - an event is offered to the RAS log, whether it is stored or dropped
       because the log is full
   * - 4
     - drain_done
     - a drain becomes done

``irq`` is a registered level, equal to the OR of ``IRQ_STATUS & IRQ_ENABLE``
one cycle earlier.

RAS log and counters
~~~~~~~~~~~~~~~~~~~~

``RAS_CORR`` counts corrected errors and ``RAS_UNCORR`` uncorrectable errors
from every SECDED decoder. Both saturate at 2\ :sup:`32` - 1, and several
events in one cycle are all counted. The log holds up to 16 events, oldest
first. ``RAS_LOG_W0`` and ``RAS_LOG_W1`` show the oldest entry and read 0 when
the log is empty. A write to ``RAS_LOG_POP`` removes it, and is ignored when
the log is empty. The log takes one event per cycle, and each source (the
shared buffer, the DMA, the scheduler, and the store and ring stop of each core)
holds one event while it waits. An event that finds the log full, or its
source still holding an earlier event, is dropped from the log and sets the
overflow bit, which a write to ``RAS_LOG_POP`` clears. Dropped events are
still counted. The order in which waiting events enter the log is free. The
cycle stamp is a free-running 32-bit count of cycles since reset, taken when
the event enters the log.

.. list-table:: Event kinds
   :header-rows: 1
   :widths: 10 30 60

   * - Kind
     - Name
     - Event
   * - 0
     - CORRECTED
     - A SECDED decoder corrected a single-bit error
   * - 1
     - UNCORRECTED
     - A SECDED decoder found an uncorrectable error
   * - 2
     - LINK_CRC
     - A ring link received a flit with a bad CRC, once for each run of
       consecutive bad flits and only while the receiving end of its pair
       is up
   * - 3
     - LINK_FAIL
     - A link pair was down and discarded a data flit of a job run
   * - 4
     - DMA_SLVERR
     - An AXI response was SLVERR
   * - 5
     - DMA_DECERR
     - An AXI response was DECERR
   * - 6
     - WATCHDOG
     - A job's watchdog expired
   * - 7
     - FLIT_DROP
     - A ring stop dropped a flit that circled the ring without reaching its
       core, because that core is isolated or does not exist

.. list-table:: Event sources
   :header-rows: 1
   :widths: 10 30 60

   * - Source
     - Name
     - Unit
   * - 0
     - SBUF
     - Shared buffer
   * - 1
     - TB_STORE
     - Traceback store of the core in the core field
   * - 2
     - TB_INDEX
     - Block index of the core in the core field
   * - 3
     - RING
     - Ring stop of the core in the core field
   * - 4
     - DMA
     - DMA engine
   * - 5
     - SCHED
     - Job scheduler

The core field of DMA and scheduler entries is free.
The info field carries detail of the source, such as a RAM address or a ring
index, and is not checked, apart from the FLIT_DROP entry described in the
ring link protocol (section "Errors and events") and the LINK_FAIL entry
below.

.. list-table:: Info field of a LINK_FAIL entry
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 0
     - Direction of the link that discarded the flit, 0 clockwise and 1
       counter-clockwise
   * - 7:4
     - Slot of the job run
   * - 9:8
     - Epoch of the job run
   * - 15:12
     - Link pair
   * - 3:1, 11:10
     - 0

A LINK_FAIL entry comes from the ring stop of the core in the core field, and
both stops of a pair can report the same run. The RAS manager remembers, for
each pair, the slot and epoch of the last LINK_FAIL event it passed to the
log. An event whose pair, slot and epoch equal those is dropped before the log
and has no other effect, so each pair logs a run once. When both ends report
the same run in one cycle, one of the two is logged. Only the last run of a
pair is remembered, and the epoch has two bits, so a failure of a later run
of the same slot whose epoch has come round to the remembered value is not
logged either. A ring link that stays corrupted logs one LINK_CRC entry, not
one per flit, so the LINK_FAIL entries of the pair still find room in the log.
Link events are not counted in ``RAS_CORR`` or ``RAS_UNCORR``.

A corrected location counts once per job run. The RAS manager remembers, for
the shared buffer and for the traceback memories of every core, the last four
corrected locations (source, core and info) reported in the current job run of
the core in the core field. For the shared buffer that core is the first core
of the slot that holds the word. A corrected event for a location
already remembered is dropped before the counters and the log, so it does not
count in ``RAS_CORR`` or against ``RAS_CORR_THRESH``, is not logged and does not
set the ras interrupt bit. A fifth location replaces the oldest one. A job run
of a core (its dispatch or its retry) forgets the locations of that core.
Uncorrectable errors are not filtered.

A shared-buffer read that corrects a lane writes the corrected lanes back to
the word (a scrub), so an upset is normally reported once. The scrub takes a
later cycle in which no client requests that bank, so it never delays a client.
A lane that a client write reaches after the read is left out of the scrub, and
an uncorrectable lane is never written back. A scrub waits until its bank's
fill has ended. Each bank holds one waiting scrub.
A corrected read that finds it occupied is not written back, and the next read
of that word corrects it again.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The four 64-bit counters and ``PERF_JOBS`` count while ``PERF_CTRL.freeze`` is
0. Writing 1 to ``PERF_CTRL.clear`` clears all five. A read of a ``_LO``
register latches the matching ``_HI`` value, which the next read of ``_HI``
returns. ``PERF_CELLS`` adds each computed-cell update, and a retried job
counts twice. ``PERF_ACTIVE`` adds, in each cycle, the PEs that have done their
first cell of their job and not yet their last. A job runs from its dispatch
to its commit.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in the same cycle or overlapping
     - Outcome
   * - Hardware set and host clear of one ``IRQ_STATUS`` bit
     - The bit stays set.
   * - Host write to ``RAS_CORR`` or ``RAS_UNCORR`` and a counted event
     - The count restarts from 0 and counts the events of that cycle.
   * - Write to ``RAS_LOG_POP`` and a new event
     - Both take effect. Whether a pop of a full log makes room for an event
       of the same cycle is free.
   * - Write to ``PERF_CTRL.clear`` and a counter increment
     - The counter reads 0 afterwards.
   * - Clear of ``DQ_ERROR`` and a new descriptor error
     - Cannot meet, because the fetcher issues no read while ``DQ_ERROR``
       is set and restarts only after all earlier reads have returned.
   * - Clear of ``CQ_ERROR`` and a failing completion B response
     - The clear rewrites the entries that had failed before that cycle. The
       new failure sets ``CQ_ERROR`` again, and its entry is rewritten at the
       next clear.
   * - ``DQ_TAIL`` write while descriptors are fetched
     - The fetcher uses the new value from its next read decision on.
   * - ``CQ_HEAD`` write while completions are written
     - The writer uses the new value from its next entry on.
   * - Abort and commit of the same job
     - The commit wins and the abort has no effect.
   * - Abort of a job running its retry
     - The job completes with ABORTED and ``retried`` set.
   * - Abort of a job waiting for its retry, or whose group is being stopped
       for one
     - The retry is not run. The job completes with ABORTED and ``retried``
       clear.
   * - Watchdog expiry and commit of the same job
     - The commit wins.
   * - Two failures of one run in the same cycle
     - One retry follows. Which status a second run's double failure reports
       is free.
   * - A second link event of one run, from another core or another pair
     - The run has already failed. Its events carry the old epoch and are
       ignored, and the RAS log keeps one entry per pair and run.
   * - Dispatch and a pair of the new run going down
     - The run is dispatched. If it loses a data flit at the pair it fails
       with LINK_ERROR and is retried once, like any link failure.
   * - Write of 1 to a ``RAS_LINK_CLEAR`` bit in the cycle its pair becomes
       dead
     - The clear wins. The pair is not dead afterwards, and a pair still down
       becomes dead again 16,384 cycles after the clear.
   * - A pair becoming dead while the job at the head of dispatch waits for
       it
     - A first-time job that no run can hold any more completes with
       NO_CORES, and a retry with the status of its first failure.
   * - ``RAS_ISOLATE`` write for a core in a job
     - The job runs on. The core is isolated when it becomes idle.
   * - Drain set while a job's first run fails
     - The retry dispatches and the drain waits for it.
   * - Shared-buffer scrub and a client write of the same word
     - The client write is kept. Lanes that a client write reaches after the
       read that found the error are left out of the scrub.
   * - Corrected event and the start of a job run of its core
     - The event is compared with the locations of the run that ends. If it
       is counted, its location is remembered for the run that starts.
   * - Two shared-buffer clients on one bank
     - Round-robin per bank, so the order between clients is free. Writes of
       one client are performed and acknowledged in order, and reads of one
       client return in order.
   * - AXI4-Lite read and write of one register in the same cycle
     - The order is free.

Reset
-----

The subsystem has one clock domain and one reset, and ``rst_n`` resets all of
it. It is sampled on the rising edge of ``clk``. While ``rst_n`` is 0, no port
accepts a transfer: ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``, all
``m_axi_*valid``, ``m_axi_rready``, ``m_axi_bready`` and ``irq`` are 0.
From the first cycle after ``rst_n`` is sampled high the register port may
accept an access.

After reset every bank of the shared buffer writes zeros, with their check
bits, to all of its rows. It takes the slots in turn, one row of each, and
inside a slot it writes the query rows and the first four CIGAR rows first,
then the first target rows and the spill rows alternately, then the rest of
the target window and of the CIGAR area. A bank writes a row in every cycle in which no client requests a row it
has already written, and in one cycle of eight in any case, so a bank without
client traffic is filled by the end of the 2,048th cycle after ``rst_n`` is
sampled high, and one under load within 16,384 cycles. The buffer's client
ports accept requests from the first cycle after reset. A request for a row
that its bank has not yet written waits at the head of its client's queue
until the row is written, so every word reads as zero until it is written
and no read finds an ECC error that no upset caused. A reset in mid-traffic abandons every queued and in-flight
buffer request without a response or acknowledgement, and the fill then
runs again.

Reset returns the registers to their reset values and abandons all jobs,
queued descriptors and outstanding transfers without a completion. Host memory is not
touched. The AXI subordinate behind ``m_axi`` must be reset together with the
subsystem, because responses to transfers issued before the reset have no
owner afterwards. After reset the host programs the rings again and starts
with ``DQ_TAIL`` and ``CQ_HEAD`` at 0.
