Output lanes
------------

The framer turns the word stream into 64b/66b blocks and stripes them over
one to four lanes. Every four 48-bit words fill three 64-bit payloads. The
payloads are scrambled per lane and handed to the serializer of the lane,
which takes one 66-bit block on each strobe. One lane carries 64 bits every
16 cycles, which is one word every 12 cycles, and four lanes carry one word
every three cycles. The framer keeps up with four lanes at that rate.

Blocks and bit order
~~~~~~~~~~~~~~~~~~~~

``lane_block[l]`` is one 66-bit block. The serializer sends bit 0 first, so
the two sync header bits go out ahead of the payload, and payload bit 0
ahead of payload bit 63.

.. list-table:: Block layout
   :header-rows: 1

   * - Bits of ``lane_block[l]``
     - Field
   * - 1:0
     - Sync header: ``SYNC_HDR_DATA`` (``01``, bit 0 is 1) for a data block,
       ``SYNC_HDR_CTRL`` (``10``) for a control block
   * - 65:2
     - Scrambled payload, payload bit ``i`` in block bit ``i + 2``

Below, "payload" means the 64 bits before scrambling.

A data block carries 64 bits of the word stream. A control block carries
its type in payload bits 7:0. There are two control blocks.

.. list-table:: Control block payloads
   :header-rows: 1

   * - Payload bits
     - Idle block
     - Alignment block
   * - 7:0
     - ``BT_IDLE`` (0x1E)
     - ``BT_ALIGN`` (0x4B)
   * - 15:8
     - Zero
     - Lane index, 0 to 3
   * - 23:16
     - Zero
     - Lane count minus one that the stream uses after this round, 0 to 3
   * - 39:24
     - Zero
     - Sequence number of the round
   * - 63:40
     - Zero
     - Zero

Scrambler
~~~~~~~~~

Every lane has its own self-synchronizing scrambler with the polynomial
x^58 + x^39 + 1. It runs over the payload of every block the lane sends,
data, idle and alignment alike, and never over the sync header. Taking the
payload bits of a lane in the order they are sent, with ``d[n]`` the payload
bit and ``s[n]`` the bit on the wire,

::

    s[n] = d[n] xor s[n - 39] xor s[n - 58]

where ``s[n - 39]`` and ``s[n - 58]`` reach back into earlier blocks of the
same lane. The receiver recovers ``d[n] = s[n] xor s[n - 39] xor s[n - 58]``
from the bits it received.

The scrambler state is the last 58 payload bits sent on the lane. In the
RTL it is held as ``S[57:0]`` with ``S[0]`` the most recent bit, so after a
block ``S[j]`` is payload bit ``63 - j`` of that block on the wire. Each bit
is scrambled as ``s = d xor S[38] xor S[57]`` and then shifted in at
``S[0]``. The state is all zeros after reset, which is also the history
that the unscrambled ``IDLE_BLOCK`` of the reset leaves behind, because its
payload is zero in bits 63:6.

For example, the first block that the framer forms after reset is the
alignment block of lane 0 with lane count 1 and sequence number 0 (payload
``0x0000_0000_0000_004B``). It is formed in the second cycle after the
release and shown from the fourth, after two scrambled idle blocks. When no
strobe takes either of those idle blocks, the alignment block is scrambled
from the zero state, its payload on the wire is ``0x2C00_2580_0000_004B``
and ``lane_block[0]`` is ``0x0_B000_9600_0000_012E`` (66 bits). The
scrambled idle blocks that lane 1 sends meanwhile start with payload
``0x7800_0F00_0000_001E``.

Packing words into blocks
~~~~~~~~~~~~~~~~~~~~~~~~~

Words are packed back to back in groups of four. The 192-bit group
``{w3, w2, w1, w0}`` holds the first word ``w0`` in its low bits, and
block ``k`` of the group (0 to 2) carries group bits ``[64 k + 63 : 64 k]``
as its payload. Words therefore cross block boundaries.

.. list-table:: Packing example
   :header-rows: 1

   * - Block
     - Contents
     - Payload for words 0x1234_5678_9ABC, 0xDEF0_1234_5678, 0x0F1E_2D3C_4B5A, 0x9988_7766_5544
   * - 0
     - ``{w1[15:0], w0}``
     - ``0x5678_1234_5678_9ABC``
   * - 1
     - ``{w2[31:0], w1[47:16]}``
     - ``0x2D3C_4B5A_DEF0_1234``
   * - 2
     - ``{w3, w2[47:32]}``
     - ``0x9988_7766_5544_0F1E``

When the framer must form a block and the next word is not there, it puts
filler words (``WT_FILLER``, all 48 bits zero) in the empty word positions
that the block needs. It does so only when the lane that gets the block has
room and either the block already holds part of a real word or a control
round is waiting for the group to close. It then puts in one filler word in
every cycle in which it takes no word and no complete block is waiting to be
formed. Blocks are formed in order, at most one per cycle, each in the first
cycle in which its lane has room that follows both the cycle in which its
last word or filler goes in and the cycle in which the block before it is
formed. Fillers can therefore appear between any two words, also inside an
event, and the receiver drops them.

Control blocks are sent only on a group boundary, after block 2 of a group
and before block 0 of the next, so every group is complete. Taken in
striped order, the data blocks since reset form one continuous bit stream
that splits into 48-bit words from its first bit.

Striping and idle blocks
~~~~~~~~~~~~~~~~~~~~~~~~

Data and alignment blocks are striped round-robin over the active lanes,
lane 0 to lane ``N - 1`` and back to lane 0, where ``N`` is the lane count.
We call this the striped stream. The framer only forms a block for the next
lane in the round when that lane has room, so a stalled lane holds up the
whole stream and never loses a block.

Idle blocks are not part of the striped stream. A lane sends a scrambled
idle block at every strobe that finds nothing to send, and never otherwise.
This happens when no words are waiting, on every inactive lane, and on an
active lane that runs dry while another lane is stalled. Because idle
blocks take no place in the round, a receiver can drop them on each lane
before it destripes, and a stall on one lane costs the others nothing but
idle blocks.

Alignment rounds
~~~~~~~~~~~~~~~~

An alignment round is one alignment block on each lane of the round, all
with the same sequence number, formed on lanes 0, 1 and up in turn. Every
round resets the striping, so the data block after a round goes to lane 0.
The sequence number is 0 for the round after reset and one more for every
round after, wrapping at 2^16.

The framer sends a round:

- right after reset, on lane 0 with lane count 1 (sequence number 0);
- periodically, at the next group boundary once 1,016 rounds of data blocks
  (a round is one data block on each active lane) have been formed since the
  last alignment round;
- for a lane-count change, as described below.

Between two alignment blocks, every active lane carries at most
``ALIGN_PERIOD_BLOCKS - 1`` (1,023) data blocks. Idle blocks do not count.
A periodic round can fall inside an event, and the word stream simply
continues in the data blocks after it.

Lane-count change
~~~~~~~~~~~~~~~~~

After reset one lane is active. The lane count changes only at the start of
an event whose header word carries a lane count (``lanes_valid`` with
``sop`` at the builder) that differs from the current one. Run-only slots
and rejected slots never change it. When the framer picks such an event, it:

1. completes the current group with filler words;
2. sends an alignment round over lanes 0 to ``U - 1``, where ``U`` is the
   larger of the old and the new lane count, every block carrying the new
   lane count minus one;
3. sends the event, striped over the new lanes from lane 0.

For a change from four lanes to two, for example, lanes 0 to 3 each get an
alignment block with lane count field 1. Lanes 2 and 3 then send only idle
blocks, once their last queued blocks have gone out. A lane whose alignment
block shows a lane index above the lane count field has left the stream. A
lane that joins starts with the alignment block, after its idle blocks.

Inactive lanes send idle blocks continuously, scrambled by their own
scrambler, and their strobes take them as usual.

Strobes and holding registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The serializer of lane ``l`` takes ``lane_block[l]`` at every rising edge of
``clk`` at which ``lane_strobe[l]`` is high. Strobes normally come every
``LANE_STROBE_PERIOD`` (16) cycles on every lane, with phases that may
differ from lane to lane. The testbench may stall the strobes of any lane
for any time, and the framer accepts any strobe pattern, including strobes
on consecutive edges.

Each lane holds up to two formed blocks, and ``lane_block[l]`` shows the
oldest of them, scrambled, or an idle block when there is none. A strobe
takes the block shown and no other. Between two strobes, ``lane_block[l]``
changes at most once, from an idle block to a formed block, because an idle
block that no strobe took is not sent. A block that the framer forms for an
empty lane is shown from the second edge after it was formed.

Reset
~~~~~

Lane behavior in reset is given under Reset at the top of this
specification: every lane carries ``IDLE_BLOCK`` unscrambled until the
first clock edge after the synchronized release. A strobe at that edge or
earlier takes ``IDLE_BLOCK`` and leaves the scrambler state at zero. From
the next cycle on the lane shows scrambled blocks, and the first of them can
never equal ``IDLE_BLOCK``. At the release the scrambler state is zero on
every lane, every holding register is empty, the lane count is one and the
alignment round of sequence number 0 is waiting. A reset in mid-traffic
drops the blocks held in the lanes and the part of a group not yet sent.

Word sources and priority
~~~~~~~~~~~~~~~~~~~~~~~~~

The framer takes words from three sources: the event builder, the monitor's
service frames and register-read responses. It switches source only at a
boundary, which is outside an event (after the trailer or last run word)
and outside a service frame. The framer is at a boundary from the cycle
after it takes the last word of an event or a frame, or a register-read
word. It takes at most one word per cycle, and only when its group has a
free position and no alignment round holds it back. In every cycle in which
it is at a boundary and can take a word, it takes the first of these that
applies:

1. a register-read word, if one is offered;
2. a service frame that is overdue;
3. an event, if its first word is offered;
4. a service frame, if no event is waiting.

Once picked, an event or service frame is sent to its end before anything
else, and a register-read word is a source of its own, one word long.

An event counts as waiting from the time its slot is ready in the validation
table, well before the builder offers its first word. We say a slot with an
event is ready from tick ``r = max(c, p + 4, h)``, where ``p`` is the tick
at which it is placed, ``c`` the first tick at which its windows are
complete and ``h`` its hold end (see Validations and events, Broadcast and
completeness and Second-level reject). A run-only slot is ready from the
tick after the refusal that opens it is decided, ``r = p + 1``. A slot whose
REJECT is taken in tick ``a`` is ready from tick ``min(r, a + 1)``, so a
slot rejected before its broadcast is ready from the tick after the reject,
as a run-only slot is. A slot that is ready stays ready.

The event of a slot (the run words of a run-only or rejected slot) is then
waiting from tick ``R + 2`` up to and including tick ``e + 3``, where ``R``
is the latest ready tick of that slot and of every older slot, and ``e`` is
the tick in which the framer takes the slot's last word (its trailer or its
last run word). Ticks here are clock cycles. Because ``R`` takes in the
older slots, a slot that is complete behind an older one that is not starts
to wait only when the older one is ready, just as its broadcast waits for
the older broadcast. A slot waits whether or not it has been broadcast, so a
broadcast held back by match-queue credits, or one whose nonempty bits are
still on their way, holds a frame back all the same.

The rule covers every kind of slot in the same way: VALIDATE events,
self-validation events, triggerless slices (placed on the tick after they
are complete, so ready at ``p + 4``), rejected slots and run-only slots. A
refused or lost validation makes nothing wait by itself. Its number goes
into a run of the youngest slot and leaves with that slot's event, or into
a run-only slot, which waits like any other slot.

For example, take a VALIDATE placed at tick 5,000 whose windows are
complete at tick 5,100, with L2_HOLD at 0 and no older slot left. Its event
is waiting from tick 5,102. When the framer takes its trailer in cycle 5,900
and no younger slot is ready, a service frame that is not overdue can be
taken from cycle 5,904 on. With L2_HOLD at 1,667 the same slot is ready
from 6,667 and waiting from 6,669, and a REJECT taken at 6,000 makes it
ready from 6,001 and waiting from 6,003.

A service frame whose head word is first offered in cycle ``n`` is overdue
from cycle ``n + SVC_MAX_DEFER + 1`` on, where ``n`` is the cycle after the
frame is built (see Registers, masks and monitor, Service frames). The wait
is counted in every cycle in which the head is offered, whatever the framer
is doing, in 16 bits that stop at 0xFFFF. A frame that is not overdue
therefore goes in the first cycle at a boundary in which the framer can take
a word and no event is waiting and no register-read word is offered. Once
overdue it goes in the next cycle at a boundary in which the framer can take
a word and no register-read word is offered, ahead of any waiting event, and
never inside one. With SVC_MAX_DEFER at 0 a frame is overdue from the cycle
after its head is offered. With SVC_MAX_DEFER at 0xFFFF a frame is never
overdue and waits for a boundary at which no event is waiting, however long
the events keep coming.

Words at the lanes
~~~~~~~~~~~~~~~~~~

The ports show when a strobe takes a block, not when the framer takes a
word. Number the blocks of the striped stream (data and alignment blocks,
not idle blocks) in the order of the strobes that take them, blocks taken
in one cycle in any order, and let ``s_j`` be the cycle of the strobe that
takes block ``j``. When the framer takes a word in cycle ``w`` and block
``k`` carries the word's last bit, then ``w <= s_k - 3``, the formation and
holding-register delay of an empty lane.

The blocks numbered before ``k`` give no lower bound on ``w``, and
``s_(k - c) < w`` does not hold for every strobe pattern, whatever ``c``.
While block ``k``'s lane is stalled, blocks that come after block ``k`` in
the striped stream can be taken on the other lanes, and once the lane count
drops below block ``k``'s lane they are not limited at all: that lane
receives no further block until an alignment round that includes it.

The lower bound comes from the blocks that come before block ``k`` in the
striped stream. In cycle ``w`` each of them that has not been taken is held
in a lane, two at most per lane, or is one of at most two blocks of the
group ahead of block ``k`` that are still being filled. No alignment block
ahead of block ``k`` is still to be formed, because a round starts only
when the group is empty and the framer writes no word into an empty group
while a round is due or running. So at most ``2U + 2`` of these blocks are
taken in cycle ``w`` or later, where ``U`` is the number of lanes that hold
blocks of the striped stream in cycle ``w``. ``U`` is at most the lane
count while every lane above it has sent its last block, and never more
than four. Number the blocks that come before block ``k`` in the striped
stream alone, in the order of their strobes from the last one taken back,
blocks taken in one cycle in any order, and let ``t_i`` be the cycle of the
strobe that takes number ``i``. Then

::

    t_(2U + 3) < w <= s_k - 3

so ``t_11 < w`` holds in every case in which eleven or more blocks come
before block ``k``. The strobe of the block eleven places before block
``k`` in the striped stream is no such bound: after the lane count drops, a
lane above the new count can still hold blocks from far back in the striped
stream in cycle ``w``.

Requests that meet
~~~~~~~~~~~~~~~~~~

**Service frame and event at one boundary.** The event goes first unless
the frame is overdue. An overdue frame goes before the event, and the event
follows it.

**Service frame between two events.** The builder offers the first word of
an event some cycles after the framer took the last word of the one before,
and a frame that falls due meanwhile still waits if the next slot is ready.
For example, with SVC_MAX_DEFER at 0xFFFF and sixteen slots ready, the frame
leaves only after the last of the sixteen events, or later if more slots
become ready first.

**Register-read response and event.** At a boundary the register-read word
goes first, also ahead of an overdue service frame. A response that arrives
during an event waits for the event's last word. A register-read word never
counts as an event, so a frame that waits behind events still waits after
it.

**Strobe in the cycle of a lane-count change.** A strobe is never affected
by the change. It takes what its lane shows, which is a block of the old
stream, an alignment block of the round or an idle block. The lane count
only decides which lanes the framer forms the next blocks for.

**Alignment round inside an event.** A periodic round waits for the group
boundary and is then sent ahead of any waiting word. The event continues
after it without a break in the word stream.

**Lane-count change and a due periodic round.** The round of the change
also counts as the periodic round, and the period restarts after it.

Receiving the lanes
~~~~~~~~~~~~~~~~~~~

A receiver that follows these steps recovers the word stream exactly:

1. At reset, clear the descrambler history of every lane and set the lane
   count to one. Skip the blocks equal to ``IDLE_BLOCK`` that a lane sends
   before its first scrambled block, and descramble the payload of every
   block after them.
2. Drop idle blocks, lane by lane.
3. Take the remaining blocks in striped order from lane 0 of the current
   lane set.
4. When the block taken is an alignment block, take the next block of
   every other lane up to ``U - 1``, with ``U`` the larger of the current
   lane count and the lane count field plus one. Each must be an alignment
   block with its own lane index and the same sequence number. Then set the
   lane count from the field and continue with lane 0.
5. Split the payloads of the data blocks, in order, into 48-bit words and
   drop filler words.
