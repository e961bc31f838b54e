Traceback code
==============

Every step the lane array of a core hands the traceback store one pointer word
of PES_PER_CORE 4-bit pointers and a mask of the PEs that computed a cell. The
store codes each word into a step record as it arrives, one record a cycle,
and packs the records into blocks of 32 consecutive steps. A block is decoded
without any other block, so the walker can read the store backward.

Most pointers of a step repeat one of a few values. Cells to the right of the
alignment's diagonal mostly carry an E source with E extension, cells to the
left an F source with F extension, and each region is sprinkled with diagonal
sources wherever a match wins. A PE's pointer is therefore predicted from a
palette of a primary and a secondary value, chosen separately for the PEs
below and above a split point in the step. Two masks mark the PEs that miss
the primary value and, among those, the PEs that also miss the secondary
value. Only these last PEs carry a literal pointer.

Step records
------------

A record is a whole number of nibbles. Nibble 0 holds the low bits of the
header byte, and fields follow in the order of the table, each starting at
bit 0 of its first nibble.

.. list-table:: Record of a coded step
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Nibbles
     - Content
   * - Split
     - 2
     - PEs below the split take the low palette, the others the high palette
       (0 to PES_PER_CORE)
   * - Palettes
     - 1
     - Bits 1:0 low palette, bits 3:2 high palette
   * - Miss mask
     - PES_PER_CORE / 4
     - Bit k is set when PE k misses its primary value
   * - Literal mask
     - ceil(n1 / 4)
     - One bit for each of the n1 missing PEs in PE order, set when the PE
       also misses its secondary value, padded with zeros
   * - Literals
     - n2
     - The pointers of the n2 PEs with a literal bit, in PE order

Two header values replace the masks.

.. list-table:: Record kinds
   :header-rows: 1
   :widths: 25 20 55

   * - Header byte
     - Nibbles
     - Meaning
   * - 0x00 to PES_PER_CORE
     - as above
     - Coded step
   * - 0x80 plus split
     - 3
     - Uniform step, every PE takes its primary value (no miss)
   * - 0xFF
     - 3 + PES_PER_CORE
     - Raw step, nibble 2 is zero and PE k's pointer is nibble 3 + k

The encoder writes a uniform record when no PE misses and a raw record when
the coded record would be longer than the raw one. Masked PEs count as hits,
so an idle PE costs one miss-mask bit and a step without any computed cell is
a uniform record. A masked pointer reads back as its primary value, or as zero
in a raw record.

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
     - 0
     - 1
     - Local mode outside the alignment
   * - 3
     - 1
     - 5
     - Near the alignment's diagonal

The split and the two palettes are chosen per step for the fewest coded bits,
counting a secondary hit as 1 bit and a literal as 5 bits. For every split the
encoder takes the cheapest palette on each side from prefix sums of these
costs, then the cheapest split, ties to the lowest split and palette. The
choice needs six pipeline stages and never stalls the lane array.

Blocks and the block index
--------------------------

Block b holds steps 32b to 32b + 31 counted from the first step that the core
wrote in the job. Its records form three segments of 11, 11 and 10 steps, and
each segment starts on a 32-bit lane of the store, so that three decoders can
work on one block at once. The block index holds one entry per block.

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

A PE's pointer in a decoded step needs no serial parse. With m1 the miss mask
and m2 the literal mask spread back onto the PEs, PE k takes

* its primary value when bit k of m1 is clear,
* its secondary value when bit k of m2 is clear,
* otherwise the literal whose rank is the number of set bits of m2 below k.

Store
-----

The store is TB_STORE_KIB built from 2048-word macros side by side, one per
32-bit lane with SECDED on each lane, so its word is TB_STORE_KIB / 8 lanes wide
(512 data bits at 128 KiB). The block index is one 2048-entry macro with SECDED.
Records are packed in lane-address order, lane L holding nibbles 8L to 8L + 7
of the stream, and a store word is written whenever it is complete. The
partial last word is written when the stream ends.

.. list-table:: Store limits
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Rule
   * - Blocks a job
     - 2048, so 65,536 steps
   * - Room for a block
     - Checked when a block starts, against a block of 32 raw records plus
       three lanes of padding
   * - Rate
     - One record a cycle. A store narrower than a raw record (32 KiB with 64
       PEs) can fall behind on a run of raw steps, and the backlog is bounded
       by an accumulator of two store words and two records

When a block would not fit, the index is full or the backlog would overflow,
the store stops writing, flushes the complete words it holds and raises
tb_overflow until the next job starts. A score-only job writes nothing. A
corrected error on a walker read is corrected and reported. An uncorrectable
error is reported and marks the block that was being fetched. A walk that then
needs a cell of that block ends with a poisoned error event, while a marked
block that was only prefetched and never used does not end the walk.

Walker decode
-------------

The walker reads the store through its own port of msw_tb_store. A request is
taken when its ready is high, which is every cycle the store does not write
that array, and the response follows two cycles later.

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
     - Low while the index is written or in reset
   * - index_rsp_valid, index_rsp_data, index_rsp_error
     - out
     - Corrected entry, error set when it was uncorrectable
   * - word_req_valid, word_req_addr
     - in
     - Read of one store word
   * - word_req_ready
     - out
     - Low while the store is written or in reset
   * - word_rsp_valid, word_rsp_data, word_rsp_error
     - out
     - Corrected word, error set when a lane was uncorrectable
   * - info_first_step
     - out
     - First step written in the job, the origin of block numbers
   * - info_blocks, info_end_lane
     - out
     - Blocks indexed and the lane after the last record
   * - info_done
     - out
     - Stream written completely without overflow


The walker keeps four decoded blocks. A block is fetched in three stages that
overlap with the previous block's stages: the index entries (the next block's
entry is reused from the previous fetch where it can), the store words, read
in turn from the three segments, and the decode. Each segment decoder finds
one record a cycle with 64 PEs and two with up to 32 PEs, and the record's
fields are decoded in the following cycle. Only the record length is in the
decoder's loop, because the length of a 64-PE record is too deep to chain two
of them in a cycle at 360 MHz. The decoded rows keep the split, the palettes, the miss mask and the
spread literal mask of each step, with the literals left in the block's
words.

The state machine moves one cell a cycle. It holds the pointers of the three
cells it can move to and looks up the six cells two moves ahead, so each move
only selects among values that are already registered. The fetcher serves, in
this order, a missing cell of the chosen move, the block of the lowest step
being looked up, and the next three blocks along a diagonal run, including the
blocks past the jump to the previous pass in a one-core group. A walk leaves
its start only when the block after the first one is decoded too.

Moves between block changes take one cycle each. On a diagonal run a block
lasts only 16 moves, and the decode of a block takes about 14 cycles with 64
PEs, so the jumps to the previous pass, which need two new blocks at once,
cost a few cycles. The walk bench measures 0.93 moves a cycle on 600-move
diagonal runs with 64 PEs. With 16 PEs a pass holds only 16 rows, a diagonal
run needs about two new blocks every 16 moves, and the walk reaches 0.85 moves
a cycle.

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

The walk start reaches the core that holds the end row. A handoff goes to the
core that holds the next row, which is the previous core of the group, or the
group's last core when the walk leaves the first core for the previous pass.
In a one-core group the walker jumps to the previous pass itself. A walker
sends a handoff only once all of its staging writes are acknowledged, so the
largest staged count of the group counts the words in the staging ring. The
receiver merges the open run with its first moves.

Measured compression
--------------------

``make tbcode`` runs the compression bench, which feeds pointer streams from
the reference model through the store of a 64-PE core with a 128 KiB store and
compares the bits written, block padding included, with 4 bits per computed
cell. Each mode uses two pairs of 1,000-base queries with 5% substitutions and
1% indels, with a 100-base target flank in local and semi-global mode, a band
of 256 columns, match 2, mismatch -4, N -1, gap open 4 and gap extend 2.

.. list-table:: Store bits against raw pointer bits
   :header-rows: 1
   :widths: 40 20 20 20

   * - Band (columns)
     - Local
     - Global
     - Semi-global
   * - 256 (``make tbcode``)
     - 46.2%
     - 43.5%
     - 45.1%
   * - 512
     - 47.0%
     - 43.9%
     - 47.0%
   * - 128
     - 59.0%
     - 56.8%
     - 57.8%

A band narrower than the pass period leaves PEs idle in part of every pass,
and each idle PE still costs a miss-mask bit. With 64 PEs the period is at
least 176 steps, so a 128-column band exceeds half the raw pointer bits.
