Ring link protocol
==================

Every core has one ring stop (msw_ring_stop). A stop has a clockwise and a
counter-clockwise link to each neighbour, and each link carries exactly one
flit per cycle, idle flits included. Clockwise links carry row, summary and
reduction flits, counter-clockwise links carry walk-start and handoff flits. A stop
delivers a flit whose destination is its own core and forwards every other
flit. Each link direction runs its own go-back-N protocol with a 16-entry
replay buffer, and each direction has two virtual channels (VC0 and VC1) with
credits per hop.

The stop registers every link output, so there is no combinational path from
a link input to a link output and a ring of stops has no loop.

Stop structure
--------------

Each direction of a stop contains a link receiver, a router and a link
transmitter. The receiver of one direction is paired with the transmitter of
the opposite direction, because a flit that arrives on the clockwise input
comes from the neighbour that receives the counter-clockwise output. The
receiver hands the acknowledgement, replay request and credit fields of every
good flit to its paired transmitter, and the transmitter sends the
receiver's own acknowledgement, replay request and freed counts back.

Because each link carries the acknowledgements and credits of the other, the
two links between neighbouring cores form a link pair. Pair k joins core k and
core k+1 (modulo NUM_CORES), so pair NUM_CORES-1 is the dateline pair. A stop
holds one end of two pairs. Its clockwise end belongs to pair core_id and
contains the clockwise transmitter and the counter-clockwise receiver. Its
counter-clockwise end belongs to pair core_id-1 and contains the
counter-clockwise transmitter and the clockwise receiver.

.. list-table:: Stop ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - core_id
     - in
     - index of the core, which sets the dateline links
   * - isolated
     - in
     - the stop forwards only, with no delivery and no injection
   * - run_start, run_slot, run_epoch
     - in
     - the core starts a run of that slot and epoch, which unblocks it (Blocked runs)
   * - cw_in, ccw_in
     - in
     - flit from the previous core (clockwise) or the next core (counter-clockwise)
   * - cw_out, ccw_out
     - out
     - registered flit to the next or the previous core
   * - cw_tx, ccw_tx
     - sink
     - local injection, valid and ready
   * - cw_rx, ccw_rx
     - source
     - local delivery, valid and ready, from a register
   * - link_down
     - out
     - registered, bit 0 (LINK_DIR_CW) set while the clockwise end is down, bit 1 (LINK_DIR_CCW) while the counter-clockwise end is down
   * - link_fail
     - out
     - registered, slot and epoch of a discarded data flit (link_fail_t), at most one a cycle
   * - ras
     - out
     - link events

Flit format
-----------

A flit (flit_t) is a 167-bit body followed by a CRC-16-CCITT over the body
(polynomial 0x1021, initial value 0xFFFF, most significant bit first, no
reflection and no final inversion). The body fields are listed from the most
significant bit.

.. list-table:: Flit body
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - data
     - 1
     - 1 for a data flit, 0 for an idle flit or a reset flit
   * - gen
     - 1
     - link generation of the sending end
   * - rst
     - 1
     - 1 for a reset flit of the link handshake
   * - seen
     - 1
     - in a reset flit, the sender has received a reset flit of this generation
   * - hdr
     - 14
     - type, VC, destination core, job slot and epoch
   * - seq
     - 5
     - sequence number of a data flit, or the sender's next sequence number in an idle flit
   * - ack
     - 5
     - next sequence number the sender's receiver expects on the opposite link
   * - nak
     - 1
     - replay request for the opposite link, starting at ack
   * - credit0, credit1
     - 5 each
     - flits freed from the VC0 and VC1 buffers of the opposite link since reset, modulo 32
   * - payload
     - 128
     - message contents

The header and payload of an idle flit are zero, and its rst and seen bits are
0. The vc bit of the header is
rewritten at every hop to the VC the flit uses on that link. After reset a
transmitter sends an idle flit with an all-zero body and its correct CRC, which
matches the reset state of the receiver, so leaving reset raises no CRC error.

Flit types
----------

The type field of the header takes the values below. Every type uses the same
CRC, sequence numbers, credits, replay and discard rules.

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Direction
     - Message
   * - 0
     - FLIT_ROW
     - clockwise
     - two cells of the last row of a core's pass
   * - 1
     - FLIT_REDUCE
     - clockwise
     - the group's best-cell reduction at the end of a job
   * - 2
     - FLIT_WALK_START
     - counter-clockwise
     - the start of the walk
   * - 3
     - FLIT_HANDOFF
     - counter-clockwise, or clockwise for the wrap handoff of a smaller group
     - a walk handed to another core
   * - 4
     - FLIT_SUMMARY
     - clockwise
     - the Z-drop summary of a pass, from a core to the next core of its group

In a job with a Z-drop threshold above 0, every core but the group's last
sends one summary flit for each pass that it runs to the next core of the
group, on the clockwise link and after the row flits of its last row of the
pass. The receiving core takes every summary flit from its delivery port
in the cycle it is offered, because it holds room for the two that can be
outstanding. The payload is the package's ``summary_flit_t``.

.. list-table:: Summary flit payload
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - best_col
     - column j\ :sub:`B` of the running best
   * - 31:16
     - best_row
     - row i\ :sub:`B` of the running best
   * - 51:32
     - best_h
     - H\ :sub:`B`
   * - 52
     - best_found
     - a row that was not skipped has set the running best
   * - 68:53
     - drop_row
     - the drop row, 0 while the job has not dropped
   * - 69
     - dropped
     - the job has dropped
   * - 85:70
     - end_col
     - column of the end entry, the best cell of row Nq-1 in semi-global mode
       and Nt-1 in global mode
   * - 105:86
     - end_h
     - H of the end entry
   * - 106
     - end_found
     - row Nq-1 has been taken into the summary
   * - 117:107
     - pass
     - the pass whose rows the summary ends
   * - 127:118
     - reserved
     - 0

Transmitter
-----------

The router writes a new flit into the replay buffer entry of the next sequence
number. It may do so when fewer than 16 flits are outstanding (sent and not
acknowledged) and the flit's VC has a credit, and the write takes one credit.
The transmit stage sends the entry at the replay pointer while the pointer is
behind the next sequence number, so new flits leave in sequence order behind
any replay, and otherwise sends an idle flit. Replayed flits take no further
credit.

The transmitter takes every flit with a good CRC from its paired receiver,
in sequence or not, and applies these rules in one cycle:

* The acknowledgement must lie between the oldest outstanding sequence number
  and the next sequence number. It then becomes the oldest outstanding number.
* A replay request moves the replay pointer to the acknowledged number.
* An acknowledgement beyond the replay pointer moves the pointer to it, so a
  replay never resends flits that are already acknowledged.
* A rewind has priority over the advance of the pointer in the same cycle.
* The credit count of each VC grows by the difference between the received
  freed count and the last one received, modulo 32.

A replay timer runs while flits are outstanding. It restarts when the
acknowledgement advances, on a rewind and when nothing is outstanding. After
16 cycles without progress it moves the replay pointer back to the oldest
outstanding flit. It covers a lost replay request and a lost replayed flit.

Receiver
--------

The receiver registers its link input, checks the CRC and drops every flit
whose CRC is bad. For a good flit it forms the distance d = seq - expected,
modulo 32, where expected is the next sequence number it will accept.

.. list-table:: Receiver actions for a good flit
   :header-rows: 1

   * - Flit
     - d
     - Action
   * - data
     - 0
     - accepted into the buffer of its VC, expected advances
   * - data
     - 1 to 15
     - dropped, a flit was lost
   * - data
     - 16 to 31
     - dropped as a duplicate of an accepted flit
   * - idle
     - 0
     - nothing lost
   * - idle
     - 1 to 16
     - a flit was lost
   * - idle
     - 17 to 31
     - never occurs, and the bound checker flags it

A resent data flit can trail expected by a full window of 16, while an idle
flit can lead it by 16, so the two kinds of flit are classified differently.
When a loss is seen and no request is open, the receiver sets the nak bit in
its next reverse flit, and that one flit carries the request. It then stays
silent until the expected flit is accepted. A lost request is recovered by
the sender's replay timer.

A data flit in sequence that finds its VC buffer full is dropped and not
acknowledged, so it is replayed later. The credit rules prevent this, and the
bound checker flags it.

Credits and virtual channels
----------------------------

Each receiver has a buffer of 8 flits per VC, and each transmitter starts with
8 credits per VC. Credits are returned as cumulative freed counts in every
reverse flit, so a corrupted flit never loses a credit and the next good flit
carries the full count. For every VC of a link the sum of the sender's credits,
the flits sent once and not yet accepted, the flits held in the receiver's
buffer and the freed flits not yet seen by the sender is always 8.

A flit is injected on VC0 and moves to VC1 when it crosses the dateline link.
The dateline links are the clockwise link out of core NUM_CORES-1 and the
counter-clockwise link out of core 0. A flit injected at a dateline stop in
the dateline direction therefore leaves on VC1.

Router
------

The router delivers the head of a VC buffer when its destination is the stop's
own core and the stop is not isolated. The two VC heads share the delivery
register by round-robin, and the register is loaded when it is empty or its
contents are taken.

The link output has three requesters: the VC0 head, the VC1 head and the
local injection port. A requester takes part only when the replay buffer has
room and its outgoing VC has a credit. The three are served round-robin, so
through traffic and local traffic share the link equally. A blocked VC never
holds up the other VC.

A VC1 flit that reaches the dateline output again has passed every stop
without being delivered. It is dropped, so that a flit addressed to an
isolated or missing core cannot hold VC1 indefinitely, and the stop reports
the drop as a RAS event. While no core changes its isolation, a flit whose
destination is a healthy core of the ring is never dropped.

Routing within a group
----------------------

No flit leaves its group, so a link carries the traffic of at most one job, and
a link between two groups or next to an isolated core carries none. Row,
summary and reduction flits go clockwise to the next core of the group. Walk-start and
handoff flits go counter-clockwise to a core of lower position, except the
handoff from the group's first core to its last core (previous pass). That
handoff crosses the dateline counter-clockwise only when the group is the whole
ring. In a smaller group the first core injects it clockwise, it passes through
the other cores of the group, and the last core takes it from its clockwise
delivery port to its walker. The group's clockwise traffic has ended by then,
because the reduction has passed. In a one-core group the handoff stays inside
the core. The core picks the direction from the group size and position in the
job context, and the stop forwards both directions alike.

Bypass
------

The stop of an isolated core forwards in both directions, delivers nothing
locally and holds the ready of both injection ports low. Its links keep
running the full protocol. A flit already in the delivery register when the
core is isolated stays there until it is taken.

Link failure
------------

Each end of a link pair is either up or down and has a one-bit link
generation. Out of reset both ends are up in generation 0. While an end is up
its transmitter sends the generation in every flit, with rst and seen at 0.

Going down
~~~~~~~~~~

An end goes down when its transmitter has counted REPLAY_FAIL_LIMIT (8)
consecutive replay timeouts with no acknowledgement progress, and then targets
the other generation with its peer-seen bit clear. An up end also goes down
when it receives a good reset flit of the other generation, and then targets
the generation of that flit with peer-seen set. The acknowledgement of a pair
rides on the opposite link, so when one direction fails the other end is
brought down by the reset flits.

Going down discards everything the end holds for the pair:

* the flits of its replay buffer that are not acknowledged, oldest first, one
  a cycle,
* then the flits of its receiver's VC0 buffer and then of its VC1 buffer, one a
  cycle, while the heads of these buffers are hidden from the router,
* and every flit that the stop's router passes to the end's transmitter while
  the end is down, a local injection or a flit of the other receiver that was
  bound for the pair.

A down transmitter shows an open window and a credit on both VCs, so the flits
waiting in the stop to enter the pair drain and the injection port stays
ready. A data flit that arrives from the wire at a down end is dropped without
a report, because its sender still holds it in a replay buffer and discards it
when its own end goes down, or resends it after the restart.

Each end keeps the slot and epoch of the last data flit it reported since it
went down. A discarded data flit of another slot or epoch is reported, and the
end then takes no flit of yet another slot and epoch until that report has
left the stop. It holds its buffer discards and closes its transmitter's window
meanwhile. The stop sends one report a cycle, taking its two ends in turn when
both hold one, as a link_fail output and a RAS_LINK_FAIL event in the same
cycle. The core of the stop turns a link_fail with its run's slot and epoch
into an error event with link_error set, once per run.

Blocked runs
~~~~~~~~~~~~

A flit of a failed run can still wait in the stop when the handshake ends,
for example in a VC buffer behind a flit for the stop's own core that the core
has not taken. Every slot and epoch that an end reports is therefore blocked
at that end, and nothing of a blocked run enters the pair, whether the end is
up or down. The router takes a flit of a blocked run from its VC buffer head
or from the injection port when it wins the link output, as it would any flit
bound for the pair, but does not pass it to the transmitter. It takes no
replay entry, sequence number or credit, and raises no event, because its run
has been reported already.

A run stays blocked until the core starts a run with the same slot and epoch,
which the stop sees as run_start with run_slot and run_epoch, and a report in
the same cycle keeps the run blocked. The retry of a failed run and every
later run of its slot run under other epochs until the slot's two-bit epoch
has come round, so flits of the failed run that wait in the stop are
discarded at the entry while the retry runs, and the retry's own flits pass.

Reset flits
~~~~~~~~~~~

A down end sends a reset flit every cycle. Its body has data 0, gen set to the
target generation, rst 1, seen set to the end's peer-seen bit, and every other
field 0. Its CRC is correct.

Handshake
~~~~~~~~~

An end acts on every good flit by its own state and the flit's rst and gen
bits. A flit with a bad CRC changes nothing but raises the CRC event.

.. list-table:: Actions on a good flit
   :header-rows: 1

   * - End
     - Flit
     - Action
   * - up in generation g
     - not a reset, generation g
     - the transmitter and receiver rules above
   * - up in g
     - not a reset, other generation
     - dropped
   * - up in g
     - reset of g, seen 0
     - dropped, and answered by one reset flit of g with seen 1
   * - up in g
     - reset of g, seen 1
     - dropped
   * - up in g
     - reset of the other generation
     - the end goes down, targets the flit's generation, peer-seen set
   * - down, target t
     - reset of t
     - peer-seen set, and the end restarts if the flit's seen bit is 1 and its discards are finished
   * - down, target t
     - not a reset, generation t
     - the end restarts if its discards are finished
   * - down, target t
     - reset of the other generation, seen 0
     - the target becomes the flit's generation and peer-seen is set
   * - down, target t
     - reset of the other generation, seen 1
     - dropped
   * - down, target t
     - not a reset, other generation
     - dropped

A restart brings the end up in its target generation. The sequence numbers,
acknowledged sequence, replay pointer, expected sequence, replay request state,
replay timer, failure count and freed counts return to zero and each VC has 8
credits again. The buffers are already empty. The flit that causes a restart
is not processed further, so a data flit that restarts an end is resent later
by the replay timer. The answer to a reset flit replaces the flit that the
transmitter would have sent in that cycle, and the replay pointer holds for
that cycle. An up end never starts a handshake on a reset flit of its own
generation.

Acknowledgement, replay request and credit fields are taken only from
non-reset flits of the end's current generation while it is up. Reset flits
carry no counts, and the counts restart at zero at both ends, so once both ends
are up the credit sum of each VC is 8 again and no replay entry is freed by a
count of the earlier generation. A flit of the earlier generation that is still
on the wire is dropped.

Two down ends can target different generations when an end fails again
before its peer has restarted. The fresh reset flits of the new handshake, with
seen 0, bring the other end to the new target. A late reset flit of the
handshake just finished carries seen 1 and is ignored, because an end that
followed it could restart in the generation its peer is still up in, with
counts that do not match.

Timing
~~~~~~

The figures below follow from the pipeline and count clock edges. They hold
for an end with nothing to discard. Each data flit held by an end when it goes
down adds at most one cycle before it can restart, at most 32 in all, and a
report of a new slot and epoch that waits for the stop's event port adds the
wait.

.. list-table:: Handshake timing
   :header-rows: 1

   * - Step
     - Cycles
   * - rewind by the last replay timeout of the limit to the end being down
     - 1
   * - end going down to its first reset flit on the wire
     - 1
   * - flit on the wire to the receiving end's state change (down, peer-seen or restart)
     - 2
   * - reset flit on the wire to the first flit of the receiving end's reaction on the wire
     - 3
   * - failing end going down to both ends up, one reset flit exchanged each way
     - 9

Dead pairs
~~~~~~~~~~

The system takes pair k as down while either of its ends is down (link_down
bit 0 of core k or bit 1 of core k+1). A pair that stays down for
LINK_DEAD_CYCLES (16,384) consecutive cycles is dead. The RAS manager keeps the
count and the dead flag for each pair. The flag stays set until the host clears
it through the link clear register, which also restarts the count. The stops
keep running the handshake whether or not the pair is dead.

Errors and events
-----------------

The stop reports link events and dropped flits on its ras port with source
RAS_SRC_RING and its own core index. Bit 0 of info is 0 for the clockwise
direction and 1 for the counter-clockwise direction, or for a RAS_LINK_FAIL
event the clockwise or the counter-clockwise end. A RAS_LINK_FAIL event also
carries the slot of the discarded flit in info bits 7:4, its epoch in bits 9:8
and the pair index in bits 15:12, and the other bits are 0. A RAS_FLIT_DROP event
also carries the destination core of the dropped flit in info bits 7:4 and
its type in bits 10:8, and the other bits are 0. The RAS log therefore shows
the entry as kind 7, source 3, the dateline core (NUM_CORES-1 for clockwise
flits, 0 for counter-clockwise ones) and that info word.

.. list-table:: Link events
   :header-rows: 1

   * - Kind
     - Raised when
   * - RAS_LINK_CRC
     - a receiver drops a flit with a bad CRC after a good flit, or as the first flit after reset, while its end is up
   * - RAS_LINK_FAIL
     - a down end discards a data flit of a slot and epoch it has not reported since it went down
   * - RAS_FLIT_DROP
     - a router drops a VC1 flit at the dateline because it circled the ring

A run of consecutive flits with a bad CRC on one link raises one
RAS_LINK_CRC event, and a receiver whose end is down raises none. A wire that
stays corrupted therefore fills neither the stop's event port nor the RAS log,
and the RAS_LINK_FAIL events of the failure it causes are logged. Every bad
flit is still dropped.

One event leaves per cycle, link failures first, then drops, then CRC
errors. An event that repeats while the same event is still waiting is
counted once, and a waiting drop keeps the fields of the first flit.

Latency and throughput
----------------------

The hop latency, the replay costs and the throughput below were measured in
the ring-stop testbench, and the other figures follow from the pipeline. A
count from one event to another is the number of clock edges between them.

.. list-table:: Link timing
   :header-rows: 1

   * - Quantity
     - Cycles
   * - hop latency Lh, injection handshake to delivery handshake at the next stop
     - 5
   * - through hop, wire to wire
     - 4
   * - acknowledgement round trip, flit on the wire to the acknowledgement taking effect
     - 5
   * - credit loop, credit taken to credit usable again
     - 8
   * - replay cost, bad flit on the wire to the resent flit on the wire
     - 7
   * - recovery after a lost replay request, bad flit to resent flit (worst seen)
     - 21

Lh is within HOP_LATENCY_MAX (9). The replay cost is within the bound of 18
cycles, and the round trip is well under 32 cycles, so the 16-entry window
never throttles a link. The credit loop equals the buffer depth, so one VC
alone can use every cycle of a link. With row traffic offered at half a flit
per cycle from every core to the next, each link carried 0.496 flits per cycle,
the offered load, with and without forced errors.
