Traceback code
==============

Every step the lane array of a core hands the traceback store one pointer word
of PES_PER_CORE 4-bit pointers. The store codes the pointers of the PEs that
computed a cell at that step into a step record, one record a cycle, and packs
the records into blocks of 32 consecutive steps. A block is decoded without any
other block, so the walker can read the store backward.

Which PEs compute a cell at a step follows from the step and the job geometry
alone, so the record carries nothing for the other PEs. Encoder and decoder
derive this active set with the same module (msw_tb_active).

The store keeps the bits of each pointer that a walk can read. A bit that no
walk from a possible end cell can read is replaced by a fixed value, so the
decoded rows differ from the lane array's words in those bits only, and every
walk over them is the same.

Most stored pointers of a step repeat one of a few values. Cells to the right
of the alignment's path mostly carry an E source with E extension, cells to the
left an F source with F extension, and each region is sprinkled with diagonal
sources wherever a match wins. A cell's pointer is therefore predicted from a
palette of a primary and a secondary value, one palette for the cells before a
split point of the step and one for the cells after it. One palette takes both
values from the pointers of the step before, which follows the short runs that
a free leading gap leaves in the first rows of a wide band. A miss mask marks
the cells that miss the primary value, a literal mask marks those of them that
also miss the secondary value, and only these last cells carry their pointer.
Each record carries a flag for every group of four cells of the next record,
and the next record's miss mask covers only the flagged groups. Consecutive
records usually keep their palettes while the split follows the path, so most
records carry a two-bit kind, the group flags and a few mask bits.

Active cells of a step
----------------------

The job context gives the period T (ctx.period), the band width W
(ctx.band_width), the descriptor's band offset (ctx.band_lo), the step D of an
adaptive band (ctx.band_step), the query length Nq, the target length Nt, the
number of passes and the core's position c in its group. A pass covers
N = PES_PER_CORE << ctx.group_log2 rows, and pass p has the band offset lo_p.
A static job (D = 0) has lo_p = ctx.band_lo in every pass.

PE k computes a cell at core step s when x = s - 2k is not negative and, with
p = floor(x / T) and m = x - p T,

* m < W and p < ctx.passes,
* the row i = p N + c PES_PER_CORE + k is below Nq,
* the column j = i + lo_p + m lies in 0 to Nt - 1.

Each PE takes the offset of its own pass. At a step after the wrap of an
adaptive job the lower PEs are in pass p and the higher ones in pass p - 1,
so one active set can hold cells at two offsets.

The cells of a step are ordered by their core row r = p PES_PER_CORE + k. The
PEs of the current pass hold the higher rows and those still in the previous
pass the lower ones. Because T is larger than 2 PES_PER_CORE, the active cells
hold consecutive core rows, so cell t of a record (t from 0 to n - 1, n the
number of active PEs) is in PE (f + t) mod PES_PER_CORE, where f is the PE of
the first cell. The core row of the first cell grows by 0 or 1 from one step to
the next whenever both steps have active cells.

PE k starts a row at step s when x is not negative and m is zero, which holds
for at most one PE. A PE that does not start a row holds the same row as at the
step before.

A job with a Z-drop threshold above 0 that drops in pass p\ :sub:`Z` runs only
up to pass min(p\ :sub:`Z` + 1, P - 1), while ctx.passes still gives all P. In
the last steps of its last pass, the PEs that have wrapped into the next pass
therefore count as active although the lane array computes no cell there. The
store codes their pointer words like any other and the decoders derive the same
set, and a walk never reads them, because their rows lie after the drop row.

.. list-table:: msw_tb_active ports
   :header-rows: 1
   :widths: 25 10 65

   * - Signal
     - Direction
     - Meaning
   * - clk, rst_n
     - in
     - Clock and synchronous active-low reset
   * - ctx
     - in
     - Job context, stable from ACTIVE_SETUP cycles before the first step to
       the end of the job
   * - step_valid
     - in
     - One step, at most one a cycle
   * - step_load
     - in
     - With step_valid, the step is step_value. Otherwise it is the step after
       the previous one
   * - step_value
     - in
     - Core step of a load
   * - lookup
     - out
     - The offsets of pass lookup_pass are wanted in the next cycle
   * - lookup_pass
     - out
     - The pass of PE 0 at a load, or the pass that PE 0 enters at a wrap
   * - lookup_lo, lookup_prev
     - in
     - lo_p and lo_(p-1) of the pass looked up, the cycle after lookup.
       Not read for a static job
   * - out_valid
     - out
     - The step's active set, exactly ACTIVE_LATENCY cycles after step_valid
   * - out_step
     - out
     - Core step
   * - out_mask
     - out
     - Bit k set when PE k is active
   * - out_start
     - out
     - Bit k set when PE k starts a row
   * - out_last_row
     - out
     - Bit k set when PE k is active on the last query row (i = Nq - 1)
   * - out_count
     - out
     - Number n of active PEs, 0 to PES_PER_CORE
   * - out_first_pe
     - out
     - PE f of the first cell, zero when n is zero
   * - out_row_step
     - out
     - Set when the first cell's core row is one above that of the previous
       step. Zero after a load and when either step has no active PE
   * - out_first_pass
     - out
     - Pass of the first cell's PE, which with out_first_pe gives the
       smallest row of the step. Not read when n is zero

A load divides the step by the period, which takes most of the latency. The
division is a restoring one in ACTIVE_DIV_STAGES (4) register stages of three
quotient bits. A stage takes two bits from three compares against T, 2T and 3T
side by side and the third from one compare against T, so its path holds two
compares. ACTIVE_LATENCY is ACTIVE_DIV_STAGES plus four cycles, for the step
register, the step state, the PE ranges and the outputs, and the store's delay
lines and the walker's decoders take their lengths from it. The following
steps are tracked with adds and compares only. The columns are kept
without the band offset, and the stage that forms the PE ranges adds lo_p for
the current pass and lo_(p-1) for the previous one. The offsets are looked up
when a load leaves the divider and when PE 0 wraps into the next pass, so they
arrive together with the step and the latency stays at ACTIVE_LATENCY. A
lookup returns two offsets, so no subtraction lies on that stage's path.

The store answers a lookup from the offsets of the last eight passes it was
told of on its ``band`` port (``msw_band_if.sink``). An announcement can run
ahead of the pointer words of its own pass by at most the two passes of the
decision lag, and it comes no later than the first pointer word of its pass,
so the eight entries always hold the pass of a word and the pass before it.
The walker's decoders answer from the walker's offset ring (Pass offsets).

Stored pointers
---------------

A walk reads the source of a cell in state H, its E extension bit in state E
and its F extension bit in state F. The encoder keeps a bit wherever a walk
from any possible end cell may read it, judged from the cell's own pointer and
from those of four cells that the core computes in the two steps after it. For
cell X in row i and column j, computed by PE k, these are R (i, j + 1) and R2
(i, j + 2) of the same PE, B (i + 1, j) of PE k + 1, B2 (i + 2, j) of PE k + 2
and D (i + 1, j + 1) of PE k + 1. A neighbour counts only where the core
computes it, so B and D need k < PES_PER_CORE - 1 and B2 needs
k < PES_PER_CORE - 2. The cell below the core's last PE belongs to the next
core or pass, and that PE keeps more bits.

X keeps its source when

* X can end a walk: its source is not zero in local mode, and in global and
  semi-global mode X is on the last query row, or the job has a Z-drop
  threshold above 0 and X lies on row 0 or in column 0 (see below),
* X is in PE PES_PER_CORE - 1,
* D has a diagonal source,
* R has no E extension bit and either an E source or R2 has an E extension bit
  (an E run from the right ends on X), or
* B has no F extension bit and either an F source, or B2 has an F extension
  bit, or B is in PE PES_PER_CORE - 1 (an F run from below ends on X).

X keeps its E extension bit when it keeps an E source or R has an E extension
bit, and its F extension bit when it keeps an F source, B has an F extension
bit or X is in PE PES_PER_CORE - 1. A bit that is not kept is replaced. A
replaced extension bit is zero, and a replaced source is F when the stored F
bit is set, E when the stored E bit is set and diagonal otherwise.

A dropped job's walk starts at B, whose H is larger than that of every cell
to its left in its row and of every computed cell in the rows above it. An E
source would make H no larger than that of the cell to the left, and an F
source no larger than that of the cell above, so B has a diagonal source
unless a boundary cell feeds it, which can happen only on row 0 or in column
0. The walker therefore takes the first move of a dropped walk from B as
diagonal when B lies below row 0 and right of column 0, whatever the store
holds, and with Z above 0 the encoder keeps the source of every cell of PE 0,
which holds row 0, and of every cell that starts its row or whose PE had no
cell in the step before, which includes column 0. The measured cost is given
under Measured compression.

The rules test the lane array's pointers, not the stored ones. Every cell that
a walk reaches in a given state keeps the bits that the walk reads there, so a
walk from any end cell takes the same moves over the stored pointers. The
encoder codes a step once the two steps after it have arrived, and the steps
after the last one of a stream count as empty.

Step records
------------

A record is a string of bits, laid down from bit 0 of its first field in the
order of the table. A step without active PEs has an empty record of no bits.

.. list-table:: Coded record
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Bits
     - Content
   * - Kind
     - 2
     - Record kind, see below
   * - Group flags
     - G = PES_PER_CORE / 4, none in the last record of a segment
     - Bit u set when a cell from 4u to 4u + 3 of the next record misses the
       primary value of its palette. Zero when the next record is raw or empty
   * - Miss mask
     - c
     - Bit set when the cell misses the primary value of its palette. When the
       record before in the segment is not empty, the mask covers the cells of
       the groups that it flags, in cell order, and the other cells take their
       primary value. Otherwise it covers all n cells
   * - Literal mask
     - n1, the set bits of the miss mask
     - Bit u set when the u-th missing cell also misses its secondary value
   * - Literals
     - 4 n2, n2 the set bits of the literal mask
     - Pointers of the literal cells in cell order
   * - Split
     - SPLIT_W = clog2(PES_PER_CORE + 1), full records only
     - Number of cells that take the low palette, 0 to n
   * - Palettes
     - 4, full records only
     - Bits 1:0 low palette, bits 3:2 high palette

.. list-table:: Record kinds
   :header-rows: 1
   :widths: 15 25 60

   * - Kind
     - Name
     - Meaning
   * - 0
     - Short, split kept
     - Palettes of the previous record, split row kept
   * - 1
     - Short, split up
     - Palettes of the previous record, split row one higher
   * - 2
     - Full
     - Split and palettes follow the literals
   * - 3
     - Raw
     - The group flags follow the kind, then the 4n bits of the pointers of
       all cells in cell order, and nothing else

The split of a short record is the previous record's split plus the kind, less
out_row_step of the step. Put differently, the split is kept as a core row and
the cells of the rows below it take the low palette. A short record follows
only a coded record (full or short) of the previous step in the same segment,
so the first record of a segment, and the first after an empty or raw record,
is full or raw. The last record of a stream carries zero group flags unless it
ends its segment.

.. list-table:: Palettes (pointer bits f_ext, e_ext, source)
   :header-rows: 1
   :widths: 15 20 20 45

   * - Palette
     - Primary
     - Secondary
     - Typical cells
   * - 0
     - 6
     - 5
     - E region, E extension with a diagonal source
   * - 1
     - 11
     - 9
     - F region, F extension with a diagonal source
   * - 2
     - From the row before
     - From the row before
     - Short runs of every kind, as under a free leading gap
   * - 3
     - 1
     - 5
     - Near the alignment's path

Palette 2 takes its values from the decoded row of the step before in the same
segment, which is zero at the segment's first step and for PEs without a cell
there. With L the pointer of the cell's own PE and U that of PE k - 1 (PE
PES_PER_CORE - 1 for PE 0), let e be set when L has an E extension bit or an E
source, and f when U has an F extension bit or an F source. The primary value
has these two extension bits and an F source when f is set, an E source when
only e is set, and a diagonal source otherwise. When e or f is set, the
secondary value is 1 (a diagonal source without extension) if L or U is 1 or
both e and f are set, and otherwise the primary value with a diagonal source.
When neither is set, the secondary value is 11 if L has an F extension bit or
an F source, 6 if U has an E extension bit or an E source, and 0 otherwise.

Record length
-------------

With G the group flags of the record (zero in a segment's last record) and c
the length of its miss mask, the length of a record in bits is

* 0 when n is zero,
* 2 + G + 4n for a raw record,
* 2 + G + c + n1 + 4 n2 for a short record,
* 2 + G + c + n1 + 4 n2 + SPLIT_W + 4 for a full record.

The miss mask starts 2 + G bits after the record, and its length c comes from
the flags of the record before and the count n of the active set, both known
before the record is reached. A decoder that holds the offsets of a record and
of its miss mask therefore forms the next offset from the two kind bits, the
popcount n1 of the c bits of the miss mask and one add. The count n2 does not
wait for n1. The decoder counts the set bits of the first u bits after the miss
mask for every u from 0 to PES_PER_CORE in parallel with n1, and n1 selects one
of these prefix counts. The starts of the next record's miss mask and literal
mask are formed by the same add as the next offset, from the next record's n
and the flags that this record carries, so they are registers of the loop as
well.

Decoding a cell
---------------

A decoded record gives the pointer of any cell by prefix counts, with no serial
parse. The miss mask is first spread onto the flagged groups by a bit deposit
of 4-bit groups. For a short or full record, with M the spread miss mask, L the
literal mask and S the split, cell t takes

* the palette low when t < S and high otherwise,
* its primary value when bit t of M is clear,
* else its secondary value when bit u of L is clear, u being the number of set
  bits of M below t,
* else the literal whose index is the number of set bits of L below u.

Cell t of a raw record is bits 4t + G + 5 to 4t + G + 2 of the record.
Spreading the literal mask onto the missing cells is a bit deposit, and
rotating the cells by f gives the pointer row in PE order. The values of
palette 2 are formed after the rotation from the row before, and inactive PEs
read as zero.

Encoder choice
--------------

The choice is fixed, so that the bench can compare the store with the
reference encoder bit for bit. A cell costs 0 under a palette when its stored
pointer is the primary value, 1 when it is the secondary value and 5 otherwise.

* Full record. For every split S from 0 to n the encoder takes the cheapest
  palette for cells 0 to S - 1 and for cells S to n - 1, ties to the lower
  palette, and then the split of the lowest total cost, ties to the lower
  split.
* Short record, when allowed. The encoder costs kinds 0 and 1 with the
  previous palettes and takes the cheaper, ties to kind 0. A kind whose split
  falls outside 0 to n is not used.
* The shorter of the short and the full record is taken, ties to the short
  one. A raw record replaces it when the raw record is shorter.

The lengths compared are those the records would have with a miss mask over
all n cells and no group flags. A raw record bounds the length of every record
to 2 + G + 4 PES_PER_CORE bits. The encoder takes one record a cycle. It holds
each step until the two steps after it arrive, and the record assembly holds
each record until the next record's group flags are known. The last step of a
stream pushes the held ones out in the following cycles.

Blocks and the block index
--------------------------

Block b holds steps 32b to 32b + 31 counted from the first step that the core
wrote in the job. That is the first step for which the lane array delivered a
pointer row, which can come a few steps before the first step with a cell in
the band (five in one-core local jobs with a 160-column band). Its records form three segments of 11, 11 and 10 steps, and
each segment starts on a 32-bit lane of the store, so that three decoders can
work on one block at once. The bits from the end of a segment's last record to
the next lane are zero. The block index holds one entry per block.

.. list-table:: Block index entry
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 14:0
     - Lane address of segment 0
   * - 22:15
     - Segment 1 start, in lanes after segment 0
   * - 30:23
     - Segment 2 start, in lanes after segment 0
   * - 31
     - Zero

A segment ends where the next one starts, and the last segment of a block ends
at the next block's segment 0, or at the store's final lane for the job's last
block. The index is written when a block is complete, and for a last block that
is cut short, when the stream ends. The segment offsets of a short block's
missing segments are zero.

Store
-----

The store is TB_STORE_KIB built from 2048-word macros side by side, one per
32-bit lane with SECDED on each lane, so its word is TB_STORE_KIB / 8 lanes wide
(512 data bits at 128 KiB). The block index is one 2048-entry macro with SECDED.
Records are packed in lane-address order, lane L holding bits 32L to 32L + 31
of the stream, and a store word is written whenever it is complete, at most one
a cycle. The partial last word is written when the stream ends.

Where a raw record with the padding of a segment start (2 + G + 4 PES_PER_CORE +
31 bits) is wider than a store word, a run of poorly coded steps brings more
bits than the store can write. This is the case with 64 PEs and a 32 or 64 KiB
store, and with 32 PEs and a 32 KiB store. Such a store keeps a queue of 64
records ahead of the packer in register-file macros and holds the lane array
back with ptr_space. While the steps come one a cycle, a step enabled by the
pass controller reaches the queue 29 cycles later (two cycles to the pointer
interface, ACTIVE_LATENCY (8) for the active set, 14 for the two steps after
it, the stored pointers and the record choice, and 5 for the assembly). When
the steps pause, up to three records wait in the encoder and the assembly for
the steps after them. ptr_space leaves a flop and is high only while the queue
can take the records of every step that was granted space in the last 29
cycles, the three that may wait, one more step and the record arriving in the
current cycle, so a step that was enabled is never dropped. Records that the
packer takes in the meantime are not credited. A store whose word holds a raw
record with its padding has no queue, and its ptr_space is always high.

.. list-table:: Pointer side of msw_tb_store
   :header-rows: 1
   :widths: 25 15 60

   * - Signal
     - Direction
     - Meaning
   * - ptr
     - in
     - Pointer word, mask, step and last flag of one step (msw_ptr_if)
   * - start, ctx
     - in
     - Job start and its context, which the store keeps for the job
   * - abort
     - in
     - Job abort, which drops the records in flight
   * - ptr_space
     - out
     - Registered. A step may be enabled in a cycle with ptr_space high, and
       it must reach ptr two cycles later
   * - tb_overflow
     - out
     - Store or index full, held until the next job starts
   * - lost_row
     - out
     - Smallest row with a computed cell in a block that the store could not
       keep, ``LOST_ROW_NONE`` while no block is lost, cleared when a job starts
   * - core_id, ras
     - in, out
     - Core number and the error events of walker reads

.. list-table:: Store limits
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Rule
   * - Blocks a job
     - 2048, so 65,536 steps
   * - Room for a block
     - Checked when a block starts, against a block of 32 raw records of
       2 + G + 4 PES_PER_CORE bits plus three lanes of padding
   * - Rate
     - One record a cycle while the packer keeps up, otherwise one store word
       a cycle with the lane array held back

When a block would not fit or the index is full, the store stops writing,
flushes the complete words it holds and raises tb_overflow until the next job
starts. It takes and drops the records that follow, so the lane array is not
held back after an overflow. A score-only job writes nothing.

Because the store stops at the first block that does not fit, the blocks it
loses are that block and every later one, and the lost row is the smallest row
of a computed cell from that block's first step on. A small unit
(msw_tb_lost) takes the pass and PE of each step's first cell from the active
set, which holds the step's smallest row, and forms the row as
p·N + c·PES_PER_CORE + k with shifts and ORs. For each of the last eight blocks
it keeps the smallest row from the block's first step on. The packer lags the
active set by the encoder, the assembly and at most a full record queue, fewer
than 100 steps, so when the packer finds block b full, the entry of block b is
still held. The store then keeps that entry and lowers it with every later
step. lost_row leaves a flop and is set in the cycle in which tb_overflow
rises. Every later step passes the active set before its record reaches the
packer, so lost_row is final once tb_overflow can no longer change.

Every walker read of the store and the block index is checked by SECDED on
each 32-bit lane. The response carries the corrected data and one flag per
lane that was uncorrectable (word_rsp_lane_error), and a walk that needs a
flagged lane of its own segment ends with a poisoned error event. A lane that
was corrected is written back with the corrected data two cycles after the
read, and the read port is not ready in that cycle. A corrected upset is
therefore reported once however often a walk reads the word, because the only
read that can see the word before its write-back is the one taken in the cycle
before, and that read is neither reported nor written back again. A cell that
fails again after its write-back is reported again, so a hard fault still
reaches the corrected-error threshold. Uncorrectable lanes are never written
back, and an uncorrectable word is reported once per job run (the store keeps
the address of the last one it reported until the next job starts). The block
index behaves in the same way. A write-back that meets a write of the packer is
dropped, which does not happen in operation because the store is written only
while the job is scored, before its walk.

Walker decode
-------------

The walker reads the store through its own port of msw_tb_store. A request is
taken when its ready is high and the response follows two cycles later.

.. list-table:: Walker read port of msw_tb_store
   :header-rows: 1
   :widths: 30 15 55

   * - Signal
     - Direction
     - Meaning
   * - index_req_valid, index_req_addr
     - in
     - Read of one block index entry
   * - index_req_ready
     - out
     - Low while the index is written, in reset, and for one cycle two cycles
       after a read that corrected a lane
   * - index_rsp_valid, index_rsp_data, index_rsp_error
     - out
     - Corrected entry, error set when it was uncorrectable
   * - word_req_valid, word_req_addr
     - in
     - Read of one store word
   * - word_req_ready
     - out
     - Low while the store is written, in reset, and for one cycle two cycles
       after a read that corrected a lane
   * - word_rsp_valid, word_rsp_data, word_rsp_lane_error
     - out
     - Corrected word, with one flag for each uncorrectable 32-bit lane
   * - info_first_step
     - out
     - First step written in the job, the origin of block numbers
   * - info_blocks, info_end_lane
     - out
     - Blocks indexed and the lane after the last record
   * - info_done
     - out
     - Stream written completely, or up to the block that overflowed

Decoded steps are held in RAMs, never in flops. Three segment decoders
(msw_tb_seg_dec) each take one segment of any block at a time and write its
rows, one full pointer row of PES_PER_CORE × 4 bits a cycle, into their own
two-port RAM. Each RAM holds four segment slots of 16 rows. A table of the
twelve slots gives, for each resident segment, its block and segment number,
the rows written so far, and whether the decoder is still writing it, whether
it is poisoned and whether the current walk has read from it. A row is read
only once its decoder has written it in the current job, and a job start or
abort empties the table.

.. list-table:: Walker decode parameters
   :header-rows: 1
   :widths: 50 50

   * - Parameter
     - Value
   * - Segment decoders, one RAM each
     - 3
   * - RAM size
     - 64 rows × PES_PER_CORE × 4 bits, four slots of 16 rows
   * - Segments looked up ahead of the walk
     - 8, or 11 with 16 PEs, over at most three pass landings
   * - Segments of the walk's own pass looked up in an E run, at least
     - 4
   * - Index entries held
     - 16

The fetcher asks for segments in walk order. First comes the segment of a
move that waits for its row, then the segment of the walker's cell, then the
segments down the run that the walker's state predicts, and last those of the
three cells that its next move can reach. In a one-core group the run goes
down the walker's pass to the step where the diagonal from the walker's cell
meets PE 0, and then continues at the landings in the previous passes. The
landings follow the walker's state:

- In the H state each landing is that of a diagonal run (a diagonal move
  from PE 0 at step t lands at t - 2 + 2 PES_PER_CORE - T), and its run goes
  down to where the diagonal from it meets PE 0 again.
- In the F state each landing is that of an up run (an up move from PE 0 at
  step t lands at t - 1 + 2 PES_PER_CORE - T), which lies up to
  PES_PER_CORE steps above the diagonal's. Each further landing is where an
  up run from the one before lands, T - PES_PER_CORE steps lower. Each run
  still goes down to where a diagonal from its landing meets PE 0.
- In the E state the run covers at least four segments of the walker's pass,
  and only the first landing is kept, because a left run moves the landings
  down one step a move and would keep the decoders busy with landings it
  never reaches.

The state reaches the fetcher five cycles late, so the first segments of a new
run can wait. The cells of the next move come last because the run already
holds them, except at PE 0, where a left move that stays in the pass is
rare. The first wanted segment that is not resident is given to a decoder
that takes it at once, else to the least loaded one. A segment fetched ahead takes a free slot, or a slot
whose segment is no longer wanted. A segment that a waiting move needs may also
take the oldest slot of its decoder's RAM that is not pinned. Only the
segment of the walker's cell and the segments that a decoder is still writing
are pinned, so a waiting move always finds a slot. Rows above the walker's
cell are never needed, so the segment that holds the cell is decoded only up
to it. This also keeps the decoder inside a job's last block, which is cut
short at a record that the index does not give. The decoder is given the
segment's record count (11, 11 or 10) besides the records to decode, because
only the last record of a segment has no group flags.

A decoder parses one record a cycle, and the offsets of the next record's miss
field and literal mask depend on the record's length, which depends on the
number of misses in its miss field and on the literal bits that its mask
covers. This loop is the decoder's latest path. The record parser
(msw_tb_rec_parse) forms, for every miss count from 0 to PES_PER_CORE, the
two next offsets with that count's literal count added, and the miss count
then picks one by a tree of two-way choices that takes its lowest bit first,
which its adder tree gives first, so that no add follows the counts.

A segment's lanes come from its block's index entry, and the last segment of a
block ends at the next block's entry (or the store's end lane for the last
block). Index entries are read into a cache ahead of use, for the next two
segments to fetch, for the coming pass landings and for the block below the
run, and entries are replaced in turn. The three decoders share the store's word port through a
round-robin arbiter. Each accepted request leaves a tag of two cycles that
routes its response to its decoder, and a job start or abort clears the tags,
so a late response of an old job is dropped.

A walk starts only once the store reports its stream written (info_done),
because the last block's index entry and the store's end lane are final only
then, and the walk start can arrive earlier. A dropped job whose lost row lies
after B walks a store that overflowed, because every block its walk reads
holds a cell at or above B's row and was therefore kept. info_done is
therefore also set once the blocks before an overflow are written.

Pass offsets
~~~~~~~~~~~~

A core keeps the offsets of its job's passes once, in the band table of its
band controller (see Adaptive band in the architecture). The entry of pass p
holds lo_p and lo_(p-1) and is written as pass p is announced. The walker's
offset unit (msw_tb_offsets) reads the table through a port of its own
(``msw_band_rd_if``) only after the job has announced every pass and reduced
its result, so its reads never meet a write or the result's read. A core is
not given a new job before its group's walk has completed, and a retry or
abort announces every pass again from pass 0, so the table always belongs to
the job that the walker walks, and one table a core is enough.

The offset unit reads the entry of a cell's pass when a walk starts or a pass
jump is taken. In the cycles that these reads leave free, it copies the
offsets of the passes around the walk into a ring of 16 flop entries indexed
by pass number. An arrival of the walked job starts the copy three passes
above its own pass and takes it down to five passes below, and every pass
jump takes the copy one pass lower. An entry is therefore rewritten only with
the offset it already holds, or once its pass lies far above the walk, so a
decoder that still decodes a segment of an earlier visit finds its offsets
unchanged. The ring is wired to the three decoders, and each decoder looks up
its two offsets in it by pass number and registers them, as the store does
from its recent offsets. The walker's checker asserts that every lookup of an
adaptive job finds both of its passes in the ring.

.. list-table:: Pass offsets of the walk
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Value
   * - Band table entries
     - ceil(16,384 / PES_PER_CORE), one per pass (1,024 at 16 PEs, 256 at
       64 PEs)
   * - Band table entry
     - lo_p and lo_(p-1), 18 bits each, with lo_(-1) = lo_0
   * - Band table memory
     - ``msw_ram_sp`` in the band controller, one a core
   * - Offset ring
     - 16 entries of lo_p, in flops of the offset unit
   * - Lookup of a pass at or past P
     - Entry P - 1, whose lo_(P-1) stands for both offsets

.. list-table:: ``msw_band_rd_if``
   :header-rows: 1
   :widths: 20 20 60

   * - Signal
     - From
     - Meaning
   * - ``read``
     - Walker
     - Read the entry of ``pass``
   * - ``pass``
     - Walker
     - Pass of the entry, below P
   * - ``lo``, ``prev``
     - Band controller
     - lo_p and lo_(p-1) of the entry read in the cycle before, held
       until the next read

A static job reads no table. Its decoders and walker take ctx.band_lo.

A walk start or handoff gives the walker a cell (i, j). The walker reads the
entry of the cell's pass in the cycle it takes the flit and forms the cell's
band step m = j - i - lo_p from it in the next cycle, so a start costs no
cycle more than in a static band. A handoff across the wrap therefore lands at
the band step of the previous pass's own offset. In a one-core group the path
crosses to the previous pass itself. A move from PE 0 of pass p lands at step
t - 1 + 2 PES_PER_CORE - T + Δ_p for an up move and t - 2 + 2 PES_PER_CORE -
T + Δ_p for a diagonal one, where Δ_p = lo_p - lo_(p-1). The walker holds Δ
for its own pass and the two passes below it in registers, reads the next one
whenever the path takes a pass jump, and adds Δ_p to the jump register that
the path's cells two moves ahead already use. The landings of the fetcher
add the sum of the shifts of the passes that they cross. A pass lasts at least
16 moves, so the next jump always finds its shift in place, and the pass jump
keeps its cost of no extra cycle.

The offset unit is the walker's own module for the pass offsets, and its
ports are the boundary between it and the rest of the walker.

.. list-table:: msw_tb_offsets ports
   :header-rows: 1
   :widths: 25 12 63

   * - Port
     - Direction
     - Meaning
   * - ``arrive``, ``arrive_row``
     - In
     - A walk start or flit received while the walker waits, and the row
       it carries
   * - ``arrive_match``
     - In
     - The arrival carries the walked job's slot and epoch
   * - ``enter``, ``row``
     - In
     - First cycle of a walk on the core, and the row of its cell
   * - ``wrapped``
     - In
     - The path takes a pass jump
   * - ``jump``
     - In
     - Pass jump of a static band, 2 PES_PER_CORE - T
   * - ``first_lo``
     - Out
     - Offset of the pass of the walk's first cell
   * - ``walk_jump``
     - Out
     - The path's pass jump, with the shift of the pass it leaves
   * - ``land_shift``
     - Out
     - Shifts of the passes each landing crosses, summed
   * - ``walk_table``
     - Client
     - Reads of the band table
   * - ``ring``
     - Out
     - The offset ring, entry p mod 16 holding lo_p, to every decoder

The walk reads one row a cycle from the RAM that holds its next cell and takes
its PE's nibble. Its loop is the row read, the nibble select, the affine state
update, the choice among the three registered next cells, and the next read
address. The cells two moves ahead are formed from registers before the move
is known, so no adder follows the move decision. A walk leaves its first cell
only once the segment of that cell and the next segment down the run are
decoded.

The path loads its first cell while the walker stages the end clip, and it
moves and finishes only once the walker has entered WALK_RUN. The walker bench
counts the cycles from a walk start or handoff taken by the owning core to the
path's first move. Most of them are the segment decode (the index read, the
word reads, the active set of the segment's first step and the parse of its
records up to the walker's row).

.. list-table:: Cycles to the first move, mean over the test's walks
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build (make target)
     - Store
     - After a walk start
     - After a handoff
   * - 64 PEs (``make build/test/walk_rate/result``, ``walk_group2_64``)
     - 128 KiB
     - 38
     - 39
   * - 16 PEs (``make build/test/walk_rate_16/result``, ``walk_group4``)
     - 128 KiB
     - 38
     - 39

A decoder reports a segment poisoned when an uncorrectable lane lies inside
the segment's own lanes or a record runs past its end. A segment whose index
entry was uncorrectable is entered as poisoned without a decode. A walk ends
with a poisoned error event when its next cell lies in a poisoned segment, or
when a segment it read from turns out poisoned. A walk waits at its end for
every segment it read from to be complete. A poisoned segment that was only
fetched ahead, or an error in another segment's lanes of a shared word, does
not end the walk.

One move a cycle needs two decoded steps a cycle on a diagonal run. The
walker bench measures the rate over 600-move diagonal runs, with a band of 32
and of 200 columns, in one-core groups, with the segment decoder of the bit
code.

.. list-table:: Walk rate on diagonal runs, moves a cycle
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build (make target)
     - Store
     - Band 32
     - Band 200
   * - 64 PEs (``make build/test/walk_rate/result``)
     - 128 KiB
     - 1.000
     - 1.000
   * - 32 PEs (``make build/test/walk_rate_32/result``)
     - 128 KiB
     - 1.000
     - 1.000
   * - 16 PEs (``make build/test/walk_rate_16/result``)
     - 128 KiB
     - 1.000
     - 1.000
   * - 64 PEs (``make build/test/walk_rate_64k/result``)
     - 64 KiB
     - 1.000
     - 1.000
   * - 64 PEs (``make build/test/walk_rate_32k/result``)
     - 32 KiB
     - 1.000
     - 0.987

A narrower store word limits the rate to about the word bits over twice the
coded bits of a step. With the 200-column band at 32 KiB that limit lies near
one move a cycle, and the walk falls just short of it. The 32-column band at
32 KiB reaches one move a cycle, because most of its PEs are idle in each step
and its records are short.

Gap runs are measured on seven one-core jobs in which random bases are put
into the target and the query in turn, so the path holds long E and F runs
between its diagonal runs. Two are global jobs of 600 query bases, with 24
bases every 60 rows in a 64-column band and 80 bases every 150 rows in a
200-column band. Five are local jobs of 768 query bases in a 240-column band
(lo = -120) with o = e = 1, whose match runs of 60 to 100 bases alternate
with gap runs of 25 to 45 bases: four random draws, whose walks take 857 to
917 moves, and one fixed pair (Nt = 832), whose walk takes 860 moves from
query 11 and target 5 to query 767 and target 719. A walk's rate is counted
from its first move to its last. The fixed pair also runs alone in the whole
design (``top_walk_rate_gap`` at the default build, ``top_c4p32s128_*`` and
``top_c4p16s128_*`` at 4 cores of 32 and 16 PEs, all with 128 KiB stores).
The rate of one move a cycle is missed at every PE count. A gap run consumes
one step a move, but a change of run needs segments that the previous run did
not fetch ahead, and the three decoders are then often busy with the landings
of later passes. A segment becomes usable only once it is complete, because
the walk enters it at its last row.

The walk loses cycles at each change of run, almost all of them waiting for a
row of a segment still being decoded. The loss depends on where each change
falls against the store's blocks of 32 steps and grows at fewer PEs, so two
walks of the same shape can differ by several hundredths. The same fixed walk
shows it: the whole design's pointer stream starts with five steps of empty
words before the first cell, which the walker bench leaves out, so the
design's blocks begin five steps earlier, and the walk makes 0.857 moves a
cycle there against 0.900 in the bench at 64 PEs (0.846 against 0.844 at 32
PEs, 0.800 against 0.773 at 16 PEs). The bench's figures are therefore
samples of such walks, not bounds on them. Variants of the bench run outside
the suite (gap runs of 5 to 10 bases, match runs of 200 to 300 bases, bands
of 120 and 480 columns, each at 16 and 64 PEs), whose figures are not given
here, lost less on short gap runs and about as much on other band widths.

.. list-table:: Walk rate on gap runs, moves a cycle (known issue)
   :header-rows: 1
   :widths: 24 10 12 12 22 10 10

   * - Build (make target)
     - Store
     - Band 64, gaps of 24
     - Band 200, gaps of 80
     - Local, band 240, gaps of 25 to 45, random draws
     - Fixed pair, bench
     - Fixed pair, whole design
   * - 64 PEs (``make build/test/walk_rate_gap/result``,
       ``top_walk_rate_gap``)
     - 128 KiB
     - 0.962
     - 0.989
     - 0.936, 0.964, 0.906, 0.941
     - 0.900
     - 0.857
   * - 32 PEs (``make build/test/walk_rate_gap_32/result``,
       ``top_c4p32s128_walk_rate_gap``)
     - 128 KiB
     - 0.917
     - 0.973
     - 0.868, 0.928, 0.890, 0.895
     - 0.844
     - 0.846
   * - 16 PEs (``make build/test/walk_rate_gap_16/result``,
       ``top_c4p16s128_walk_rate_gap``)
     - 128 KiB
     - 0.806
     - 0.878
     - 0.788, 0.856, 0.799, 0.789
     - 0.773
     - 0.800

Synthesis of the walker alone at the slow corner (``make synth-unit
UNIT=msw_tb_walk UNIT_PARAMS="PES=64 TB_STORE_KIB=128 NUM_CORES=16"``, and the
same with ``PES=16``) misses the 2.78 ns clock by 66 ps at 64 PEs by the
synthesis estimate, with 171,210 cells and 12 macros, on a segment decoder's
record parse from the offset of the miss mask to the next record's offset. At
16 PEs it meets the clock with 61 ps to spare and 139,809 cells, on a
decoder's parse from its cell counts to the next offset. The record parse has
little margin at 64 PEs, and its figure moves with changes elsewhere in the
design. The same run missed by 93 ps on the tree before the Z-drop changes
and by 16 ps with an earlier form of them, an earlier release met with 59 ps,
and with the active set's division written with explicit borrows in place of
compares it missed by 141 ps. The store alone (``make synth-unit
UNIT=msw_tb_store UNIT_PARAMS="PES=64 TB_STORE_KIB=128"``, and the same with
``PES=16``) meets the clock with 20 ps to spare and 108,230 cells at 64 PEs,
on a path of the encoder's record choice, and with 64 ps and 33,136 cells at
16 PEs, on the packer's write data. Both sizes hold 17 macros. Before the
lost row and the kept sources of Z-drop, the same runs gave 24 ps and 107,155
cells, and 100 ps and 32,247 cells.

Walker messages
---------------

Walker messages travel counter-clockwise with the job's slot and epoch in the
flit header, and a walker drops a message of another slot or epoch. Payload
fields are packed from bit 0 in the reverse order of the tables, and the
unused high payload bits are zero.

.. list-table:: FLIT_WALK_START payload
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Content
   * - dropped
     - 52
     - Set when the job dropped and the end cell is B
   * - score
     - 51:32
     - Best score
   * - end_row
     - 31:16
     - Row of the end cell
   * - end_col
     - 15:0
     - Column of the end cell

.. list-table:: FLIT_HANDOFF payload
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Content
   * - score
     - 119:100
     - Best score
   * - query_end
     - 99:84
     - End row plus one
   * - target_end
     - 83:68
     - End column plus one
   * - row
     - 67:52
     - Row of the next cell, the first below the receiver's top row
   * - col
     - 51:36
     - Column of the next cell
   * - state
     - 35:34
     - 0 H, 2 F (a walk leaves a core's rows only by an up or diagonal move,
       so it never leaves in state E)
   * - run_op
     - 33:32
     - Open CIGAR run, 0 none, 1 M, 2 I, 3 D
   * - run_len
     - 31:16
     - Length of the open run
   * - staged
     - 15:0
     - CIGAR words written and acknowledged so far in the job

The walk start reaches the core that holds the end row. That core emits the
trailing soft clip of Nq - ``query_end`` bases before any run, in local mode
and for a dropped job in every mode. A handoff goes to the
core that holds the next row, which is the previous core of the group, or the
group's last core when the walk leaves the first core for the previous pass.
In a one-core group the walker jumps to the previous pass itself. A walker
sends a handoff only once all of its staging writes are acknowledged, so the
largest staged count of the group counts the words in the staging ring. The
receiver merges the open run with its first moves.

Measured compression
--------------------

``make tbcode`` runs the compression bench. It feeds pointer streams of the
reference model through the store of one core with a 128 KiB store, checks every
written lane and index entry against the reference encoder, and compares the
lanes written, segment padding included, with 4 bits per computed cell. Each
case uses two pairs of queries with 5% substitutions and 1% indels, a 100-base
target flank in local and semi-global mode, a band centred on the diagonal,
match 2, mismatch -4, N -1, gap open 4 and gap extend 2. The queries have 1,000
bases. A 1,024-column window on one core is measured with 500-base and with
300-base queries (the shape of the one-core jobs), and a 1,024-column band of
1,000-base queries, which does not fit one core's store, on both cores of a
two-core group.

.. list-table:: Store bits against raw pointer bits
   :header-rows: 1
   :widths: 34 22 22 22

   * - Band, PEs
     - Local
     - Global
     - Semi-global
   * - 128, 16
     - 45.1%
     - 33.1%
     - 33.3%
   * - 128, 32
     - 42.9%
     - 28.8%
     - 30.0%
   * - 128, 64
     - 43.7%
     - 29.1%
     - 29.4%
   * - 256, 16
     - 43.4%
     - 31.5%
     - 32.7%
   * - 256, 32
     - 40.9%
     - 27.4%
     - 28.5%
   * - 256, 64
     - 39.6%
     - 23.6%
     - 25.7%
   * - 1,024, 16, one core, 500 bases
     - 44.0%
     - 31.0%
     - 43.8%
   * - 1,024, 32, one core, 500 bases
     - 39.2%
     - 26.3%
     - 39.7%
   * - 1,024, 64, one core, 500 bases
     - 37.2%
     - 24.7%
     - 37.5%
   * - 1,024, 16, one core, 300 bases
     - 44.1%
     - 30.8%
     - 44.2%
   * - 1,024, 32, one core, 300 bases
     - 40.5%
     - 27.0%
     - 42.8%
   * - 1,024, 64, one core, 300 bases
     - 37.8%
     - 25.5%
     - 40.0%
   * - 1,024, 16, two cores
     - 43.7%
     - 30.1%
     - 36.6%
   * - 1,024, 32, two cores
     - 39.9%
     - 26.6%
     - 32.7%
   * - 1,024, 64, two cores
     - 37.5%
     - 23.9%
     - 29.9%

Every case stays at or under 45.1%, which local mode reaches with a 128-column
band at 16 PEs.

Adaptive bands are measured on pairs drawn as for every static case above,
with 5% substitutions and 1% indels, at a shift S of 16 and of 32
(``tbcode_shift16_*`` and ``tbcode_shift32_*``), and on one drifting pair for
each of nine cases with S = 16 (``tbcode_band_*``). The drifting pair is that of the top-level band
tests: 3% substitutions and a net drift of deletions that moves the path by
half the step D a pass (500 D / N per thousand bases, at most 250). The drift
is heavier where a pass holds fewer rows. The store holds every pass at its
own offset, and the bench announces each pass before its first pointer word
and checks the written lanes against the reference encoder as for a static
band.

.. list-table:: Store bits against raw pointer bits, adaptive band (``make tbcode``)
   :header-rows: 1
   :widths: 34 8 10 16 16 16

   * - Band, PEs, cores
     - S
     - Drift
     - Local
     - Global
     - Semi-global
   * - 128, 16, one core
     - 16
     - None
     - 45.2%
     - 33.1%
     - 33.4%
   * - 128, 16, one core
     - 32
     - None
     - 45.2%
     - 33.1%
     - 33.4%
   * - 128, 32, one core
     - 16
     - None
     - 42.8%
     - 28.7%
     - 30.0%
   * - 128, 32, one core
     - 32
     - None
     - 43.5%
     - 30.7%
     - 31.3%
   * - 128, 64, one core
     - 16
     - None
     - 44.4%
     - 30.1%
     - 30.0%
   * - 128, 64, one core
     - 32
     - None
     - 45.4%
     - 30.4%
     - 31.0%
   * - 256, 16, one core
     - 16
     - None
     - 43.4%
     - 31.5%
     - 32.7%
   * - 256, 16, one core
     - 32
     - None
     - 43.4%
     - 31.5%
     - 32.7%
   * - 256, 32, one core
     - 16
     - None
     - 40.8%
     - 27.4%
     - 28.5%
   * - 256, 32, one core
     - 32
     - None
     - 40.8%
     - 27.4%
     - 28.5%
   * - 256, 64, one core
     - 16
     - None
     - 39.6%
     - 23.6%
     - 25.7%
   * - 256, 64, one core
     - 32
     - None
     - 39.6%
     - 23.6%
     - 25.7%
   * - 1,024, 16, one core, 500 bases
     - 16
     - None
     - 44.0%
     - 31.0%
     - 43.7%
   * - 1,024, 16, one core, 500 bases
     - 32
     - None
     - 44.0%
     - 31.0%
     - 43.7%
   * - 1,024, 32, one core, 500 bases
     - 16
     - None
     - 39.2%
     - 26.3%
     - 39.7%
   * - 1,024, 32, one core, 500 bases
     - 32
     - None
     - 39.2%
     - 26.3%
     - 39.7%
   * - 1,024, 64, one core, 500 bases
     - 16
     - None
     - 37.2%
     - 24.8%
     - 37.5%
   * - 1,024, 64, one core, 500 bases
     - 32
     - None
     - 37.2%
     - 24.8%
     - 37.5%
   * - 1,024, 16, one core, 300 bases
     - 16
     - None
     - 44.1%
     - 30.9%
     - 44.2%
   * - 1,024, 16, one core, 300 bases
     - 32
     - None
     - 44.1%
     - 30.9%
     - 44.2%
   * - 1,024, 32, one core, 300 bases
     - 16
     - None
     - 40.6%
     - 27.1%
     - 42.8%
   * - 1,024, 32, one core, 300 bases
     - 32
     - None
     - 40.6%
     - 27.1%
     - 42.8%
   * - 1,024, 64, one core, 300 bases
     - 16
     - None
     - 37.8%
     - 25.5%
     - 40.1%
   * - 1,024, 64, one core, 300 bases
     - 32
     - None
     - 37.8%
     - 25.5%
     - 40.1%
   * - 1,024, 16, two cores
     - 16
     - None
     - 43.7%
     - 30.0%
     - 36.6%
   * - 1,024, 16, two cores
     - 32
     - None
     - 43.7%
     - 30.0%
     - 36.6%
   * - 1,024, 32, two cores
     - 16
     - None
     - 39.8%
     - 26.5%
     - 32.7%
   * - 1,024, 32, two cores
     - 32
     - None
     - 39.8%
     - 26.5%
     - 32.7%
   * - 1,024, 64, two cores
     - 16
     - None
     - 37.5%
     - 23.9%
     - 29.9%
   * - 1,024, 64, two cores
     - 32
     - None
     - 37.5%
     - 23.9%
     - 29.9%
   * - 1,024, 16, one core, 500 bases
     - 16
     - 25%
     - 49.0%
     - 50.4%
     - 63.0%
   * - 1,024, 32, one core, 500 bases
     - 16
     - 25%
     - 43.9%
     - 45.1%
     - 59.4%
   * - 1,024, 64, one core, 500 bases
     - 16
     - 12.5%
     - 40.9%
     - 37.3%
     - 43.7%
   * - 128, 16, four cores
     - 16
     - 12.5%
     - 57.5%
     - 44.9%
     - 47.0%
   * - 128, 32, four cores
     - 16
     - 6.2%
     - 49.6%
     - 35.6%
     - 38.4%
   * - 128, 64, four cores
     - 16
     - 3.1%
     - 47.3%
     - 34.7%
     - 34.1%
   * - 256, 16, two cores
     - 16
     - 25%
     - 60.8%
     - 50.7%
     - 52.1%
   * - 256, 32, two cores
     - 16
     - 12.5%
     - 49.2%
     - 36.0%
     - 37.2%
   * - 256, 64, two cores
     - 16
     - 6.2%
     - 44.6%
     - 30.8%
     - 30.8%

All 90 figures of the simulated pairs meet the target of at most 50% of the
raw pointer bits. The highest is 45.4% (local, 128 columns, one core of 64
PEs, S = 32). The band follows a path near the diagonal there, and no pass
moved it by more than 4 columns, so S = 16 and S = 32 give the same offsets.
Their figures differ only at 128 columns with 32 and 64 PEs, where the larger
step lengthens the period. The same cells are then spread over more steps and
records, and every record carries its kind and G group flags. The first local
pair of the 128-column case at 64 PEs takes 3,262 records with S = 32, 3,022
with S = 16 and 2,782 with the static band.

On the drifting pairs the target is missed by seven of the 27 figures, all
with a drift of 12.5% or more at 16 or 32 PEs. The highest is 63.0%
(semi-global, 1,024 columns, one core of 16 PEs). An earlier draw with 5%
substitutions and a drift of 10% measured two of the cases, which missed at
50.5% (semi-global, 1,024 columns, one core of 16 PEs) and 61.5% (local, 128
columns, four cores of 64 PEs).

Jobs with a Z-drop threshold above 0 are measured on the pairs of the static
cases above with Z = 20 (``tbcode_zdrop_*``, part of ``make tbcode``), and the
bench marks the cells of row 0 and column 0 for the reference encoder. Local
mode gives the figures of the static table, because its stored pointers do
not depend on Z. In global and semi-global mode the kept sources change the
share by -0.1 to +1.1 points, and the highest share is 45.1% (semi-global,
1,024 columns, one core of 16 PEs, 300 bases).

.. list-table:: Store bits against raw pointer bits, Z = 20
   :header-rows: 1
   :widths: 40 30 30

   * - Band, PEs
     - Global
     - Semi-global
   * - 128, 16
     - 33.4%
     - 33.6%
   * - 128, 32
     - 28.8%
     - 30.0%
   * - 128, 64
     - 29.0%
     - 29.3%
   * - 256, 16
     - 32.3%
     - 33.3%
   * - 256, 32
     - 27.8%
     - 28.7%
   * - 256, 64
     - 23.7%
     - 25.8%
   * - 1,024, 16, one core, 500 bases
     - 32.0%
     - 44.7%
   * - 1,024, 32, one core, 500 bases
     - 26.9%
     - 40.1%
   * - 1,024, 64, one core, 500 bases
     - 25.0%
     - 37.7%
   * - 1,024, 16, one core, 300 bases
     - 31.9%
     - 45.1%
   * - 1,024, 32, one core, 300 bases
     - 27.7%
     - 43.2%
   * - 1,024, 64, one core, 300 bases
     - 25.7%
     - 40.2%

The code was chosen by measuring candidates on pointer matrices of other pairs
of the same shapes and modes (``make tbcode-candidates``, which writes the
matrices with the reference model and codes them in a model of the store's
records, blocks, segments and lane padding). The table gives each candidate's
highest share of the raw pointer bits over the fifteen shapes and modes at 16,
32 and 64 PEs.

.. list-table:: Candidate codes, highest share of raw pointer bits
   :header-rows: 1
   :widths: 55 15 30

   * - Candidate
     - Highest
     - Case (1,024 columns)
   * - Code of the earlier release
     - 60.5%
     - semi-global, 300 bases, 16 PEs
   * - Palette 2 predicts the PE's previous pointer
     - 60.3%
     - semi-global, 300 bases, 16 PEs
   * - Two-level miss mask, a flag per group of four cells
     - 60.9%
     - semi-global, 300 bases, 16 PEs
   * - Third palette region
     - 61.5%
     - semi-global, 300 bases, 16 PEs
   * - Palette 2 predicts from the row before
     - 65.7%
     - local, 300 bases, 16 PEs
   * - Bits that no walk reads replaced
     - 55.4%
     - semi-global, 300 bases, 16 PEs
   * - Replaced bits, palette 2 from the PE's previous pointer
     - 54.8%
     - semi-global, 300 bases, 16 PEs
   * - Replaced bits, palette 2 from the row before
     - 50.2%
     - semi-global, 300 bases, 16 PEs
   * - Replaced bits, row before, two-level miss mask
     - 45.1%
     - local, 300 bases, 16 PEs
   * - Replaced bits, row before, group flags in the record before (chosen)
     - 45.8%
     - semi-global, 300 bases, 16 PEs

With the code of the earlier release, 300-base semi-global queries at 16 PEs
take 60.5% of the raw bits. The cells right of the path in the upper half of
the rows, 40% of the cells, cost 3.1 bits each in masks, literals and raw
records, against 1.4 left of the path and 1.5 right of it further down. There
the free leading gap keeps the scores near zero, and the pointers form short
runs of every kind, so most steps fall back to raw records (17% of the raw bits
go to raw records). Kind bits, splits, palettes and lane padding add another
7%. The chosen code brings these cells to 2.1 bits and those left of the path
to 0.65. Replacing the bits that no walk reads removes most diagonal sources
from the E and F regions and most extension bits under the free gap, the
palette that predicts from the row before follows the short runs, and the
group flags take the miss bits out of the groups without a miss. Flags in the
record itself would save 0.7% more, but would put a second prefix-count select
into the decoder's parse loop. Carried in the record before, they leave the
length of the miss mask known before the record is reached, as the loop needs.
