Registers, masks and monitor
----------------------------

Software reaches the block through 256 registers of 16 bits. A REG_WRITE
command writes one register and a REG_READ command reads one. Every read
that finds room in the response queue answers with one register-read word in
the output stream, and reads answer in the order the commands arrived. The
configuration itself sits in two banks, one per epoch index, and each bank
is held three times with a bitwise vote every cycle. Writes to epoch fields
always land in the shadow bank (the bank of the epoch index that is not
current), so the active bank never changes under running data. An epoch
switch makes the shadow active at a commanded timestamp.

Commands reach the configuration unit at most once per command frame (16
cycles), so every access sees the result of all earlier commands. The cycle
numbers below count from the cycle ``n`` in which the decoded request reaches
the configuration unit, which is ``k + 5`` when bit 0 of the command's last
frame has tick ``k`` (see Command line and timebase).

Register map
~~~~~~~~~~~~

Epoch fields at 0x10 to 0x17 and 0x20 address the shadow bank. The same
fields of the active bank are read at 0x18 to 0x1F and 0x28. Bits not
listed read as zero and ignore writes. Reset values are the same for both
banks.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 10 8 10 40

   * - Address
     - Name
     - Bits
     - Reset
     - Access
     - Scope
     - Content
   * - 0x00
     - ID
     - 15:0
     - 0x4D52
     - RO
     - global
     - Block identifier
   * - 0x01
     - STATUS
     - 15:0
     - 0x0000
     - RO
     - global
     - Command line and epoch state
   * - 0x02
     - COMP_GAMMA
     - 9:0
     - 0
     - RW
     - global
     - Path-delay compensation of gamma-array VALIDATEs, in ticks
   * - 0x03
     - COMP_FOCAL
     - 9:0
     - 0
     - RW
     - global
     - Path-delay compensation of focal-plane VALIDATEs, in ticks
   * - 0x04
     - SVC_INTERVAL
     - 15:0
     - 0
     - RW
     - global
     - Ticks between service frames, 0 turns them off
   * - 0x05
     - SVC_MAX_DEFER
     - 15:0
     - 0x1000
     - RW
     - global
     - Ticks a service frame may wait behind events
   * - 0x06
     - L2_HOLD
     - 11:0
     - 0
     - RW
     - global
     - Hold of every VALIDATE slot before its broadcast, in ticks, 0 turns
       it off
   * - 0x07
     - HOT_LIMIT
     - 3:0
     - 0
     - RW
     - global
     - Largest number of counted hits of a pixel in one rate interval, 0
       turns automatic masking off
   * - 0x08
     - MASK_ADDR
     - 14:8, 7, 6, 5, 3:0
     - 0
     - RW
     - global
     - Source, readback bank, hot bank, offset bank and word or region of
       the mask access
   * - 0x09
     - MASK_DATA
     - 15:0
     - 0
     - RW
     - shadow
     - Mask word at MASK_ADDR, with MASK_ADDR bit 6 set the hot word, or
       with bit 5 set the region offset
   * - 0x0A
     - MON_SEL
     - 9:0
     - 0
     - RW
     - global
     - Counter shown in MON_DATA
   * - 0x0B
     - MON_DATA_LO
     - 15:0
     - 0
     - RO
     - global
     - Bits 15:0 of the selected counter, whose 24 bits are kept as the snapshot
   * - 0x0C
     - MON_DATA_HI
     - 7:0
     - 0
     - RO
     - global
     - Bits 23:16 of the snapshot
   * - 0x0D
     - HOT_INTERVAL
     - 3:0
     - 0
     - RW
     - global
     - Rate interval of ``2^(10 + HOT_INTERVAL)`` cycles, 0 to 10
   * - 0x10
     - LATENCY
     - 11:0
     - 0xFFF
     - RW
     - shadow
     - Latency ``L`` in ticks
   * - 0x11
     - WINDOW
     - 9:0
     - 0x14C
     - RW
     - shadow
     - Window ``W``, the window is ``W + 1`` ticks
   * - 0x12
     - MODE
     - 1:0
     - 0
     - RW
     - shadow
     - 0 validated, 1 triggerless, 2 self-validation, 3 off
   * - 0x13
     - LANES
     - 1:0
     - 0
     - RW
     - shadow
     - Number of output lanes minus one
   * - 0x14
     - DFE
     - 9:0
     - 0x140
     - RW
     - shadow
     - Front-end delay bound ``D_fe`` in ticks
   * - 0x15
     - SLICE_LEN
     - 10:0
     - 0x200
     - RW
     - shadow
     - Triggerless slice length in ticks, 256 to 1,024
   * - 0x16
     - SELF_DELAY
     - 12:0
     - 0x1068
     - RW
     - shadow
     - Self-validation delay from the strip OR to ``V``
   * - 0x17
     - SELF_HOLDOFF
     - 9:0
     - 0x40
     - RW
     - shadow
     - Hold-off between strip-OR validations
   * - 0x18 to 0x1F
     - ACT_LATENCY to ACT_SELF_HOLDOFF
     - as 0x10 to 0x17
     - as 0x10 to 0x17
     - RO
     - active
     - Fields of the active bank
   * - 0x20
     - FINE_EN
     - 0
     - 0
     - RW
     - shadow
     - Fine-time correction and margins on (see Fine time and region
       offsets)
   * - 0x28
     - ACT_FINE_EN
     - 0
     - 0
     - RO
     - active
     - FINE_EN of the active bank

Addresses 0x0E, 0x0F, 0x21 to 0x27 and 0x29 to 0xFF are not mapped. A write
to SLICE_LEN clamps the whole 16-bit data word to the range 256 to 1,024
before it is stored, so writing 100 stores 256 and writing 0x5A5A stores
1,024. A write to HOT_INTERVAL clamps the whole data word to at most 10 in
the same way, so writing 12 or 0x0100 stores 10.

Between the tick ``X`` of a switch and the release of the old epoch, the
bank behind 0x10 to 0x17 and 0x20 is the one that the old epoch still uses,
so a read there returns the old epoch's settings. After the release it
holds a copy of the active bank.

COMP_GAMMA and COMP_FOCAL are global and take effect at once. A VALIDATE
uses the value written by the commands that came before it on the line, so
a write never changes a VALIDATE already in flight. The expiry horizon does
not depend on either register (see Validations and events, Expiry horizon),
so both can be written while validations flow.

L2_HOLD follows the same rule. A VALIDATE slot takes the value in force at
the tick at which it is placed, and because commands are serialized, every
VALIDATE whose frame comes after the last frame of the write uses the new
value and every earlier one the old value. A slot keeps its own hold end
when the register changes later (see Validations and events, Second-level
reject). L2_HOLD is not an epoch field, so an epoch switch leaves it alone
and the shadow lock never refuses a write to it.

HOT_LIMIT and HOT_INTERVAL are global as well. The shadow lock never
refuses a write to them, and switches and releases leave them alone. Every
write to either of them restarts the rate intervals in cycle ``n + 3`` (see
Automatic hot-pixel masking, Rate intervals).

The STATUS fields are sampled in cycle ``n`` of the read. Bits 1, 3 and
15:8, and the choice of bank behind 0x10 to 0x1F, 0x20 and 0x28, follow
the epoch state of tick ``n + 1``, so a read in the last tick before a
switch already sees the new epoch.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bits
     - Content
   * - 0
     - Command line locked
   * - 1
     - Current epoch index
   * - 2
     - Shadow lock (an epoch switch or timestamp reset is in progress)
   * - 3
     - The old epoch is still live
   * - 7:4
     - Zero
   * - 15:8
     - Current epoch number

Writes and reads
~~~~~~~~~~~~~~~~

A write that is carried out changes ``cfg`` in cycle ``n + 1``. A write to
MASK_DATA drives the mask bus in cycle ``n + 1``, and the addressed source
applies the word to the hits that it accepts from cycle ``n + 2`` on.

A read samples the register in cycle ``n``, except MASK_DATA, whose mask
bus request leaves in cycle ``n + 1``. Its response word enters a four-entry
response queue in cycle ``n + 3`` and is offered to the framer from cycle
``n + 4`` when the queue was empty. The framer sends register-read words
between events and service frames, so a read can wait behind a long event.

The response is one 48-bit word:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Content
   * - 47:44
     - Word type 0xA
   * - 43:40
     - Zero
   * - 39:32
     - Register address
   * - 31:17
     - Zero
   * - 16
     - Invalid flag
   * - 15:0
     - Register data, zero when the invalid flag is set

The invalid flag is set for an address that is not mapped, for a
MASK_DATA read whose source did not answer (a source number that is not
present in this build, also with MASK_ADDR bit 6 or bit 5 set), and for a
MASK_DATA read with MASK_ADDR bits 6 and 5 both set.

Masks
~~~~~

Every source keeps two mask banks, one per epoch index. A pixel source has
256 mask bits in 16 words and a strip group has 32 bits in words 0 and 1.
A set bit masks the pixel or strip, and bit ``b`` of word ``w`` belongs to
pixel or strip ``16 w + b``. Every mask bit is clear after reset. Words 2 to
15 of a strip group ignore writes and read as zero with the invalid flag
clear. The masks are not triplicated.

Software sets MASK_ADDR first and then reads or writes MASK_DATA:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - MASK_ADDR bits
     - Content
   * - 14:8
     - Source number as in hit words (0 to 63 double columns, 64 to 71 strip groups)
   * - 7
     - Bank for readback (epoch index), ignored for the hot bank
   * - 6
     - Hot bank: MASK_DATA reads and clears hot bits instead of mask bits
   * - 5
     - Offset bank: MASK_DATA reads and writes region offsets instead of
       mask bits
   * - 3:0
     - Mask word, or the region with bit 5 set

With bits 6 and 5 clear, a MASK_DATA write goes to the shadow bank of the
addressed source, whatever MASK_ADDR bit 7 holds. A MASK_DATA read returns
the word from the bank that bit 7 selects, so software can read both the
active and the shadow masks. For example, to mask pixel 37 of double column
5 in the next epoch while the current index is 0, software writes 0x0502 to
MASK_ADDR, writes 0x0020 to MASK_DATA, and can check the result by reading
MASK_DATA (bit 7 of MASK_ADDR set, since the shadow is bank 1).

A release copies the active configuration bank into the shadow. In the
same cycle every source copies its active mask bank into its shadow mask
bank, and every double column its active offset bank into its shadow offset
bank (see Region offsets). After a release the shadow therefore starts from
the configuration, masks and offsets in force, and software writes only
what it wants to change.

Hot bits
~~~~~~~~

With MASK_ADDR bit 6 set, MASK_DATA reaches the hot bits of a double column
(see Automatic hot-pixel masking). Source number and word address work as
for the masks, so bit ``b`` of word ``w`` belongs to pixel ``16 w + b``. A
MASK_DATA read returns the 16 hot bits of the word, in the same response
word and with the same timing as a mask read. A MASK_DATA write clears every
hot bit written as 1, together with the count of that pixel, and leaves the
other bits of the word as they are (write one to clear). A hot clear is
never refused (see Refusals). The cycles in which a read or a clear meets
the hits of the column are given under Requests that meet.

For example, to clear pixel 37 of double column 5, software writes 0x0542
to MASK_ADDR and 0x0020 to MASK_DATA. A clear of 0xFFFF clears the whole
word, and a clear of 0 changes nothing.

Strip groups have no hot bits, and a hot access never reaches their
configured masks. For a strip group (source numbers 64 to 71) the
configuration unit decodes bit 6 itself and puts nothing on the mask bus. A
hot write to a strip group has no effect, and a hot read of a strip group
present in the build answers data 0 with the invalid flag clear. A hot access
to a source number that is not present in this build behaves as a mask
access to it, so a read answers with the invalid flag set and a write has
no effect.

Region offsets
~~~~~~~~~~~~~~

With MASK_ADDR bit 5 set and bit 6 clear, MASK_DATA reaches the region
offsets of a double column (see Fine time and region offsets). Bits 14:8
name the source as for the masks, and bits 3:0 name the region, so region
``r`` covers the pixels of mask word ``r``. Every double column keeps two
offset banks, one per epoch index, beside its mask banks. Every offset is 0
after reset, and the offsets are not triplicated.

An offset access has the timing and the refusal rule of a mask access:

- A MASK_DATA write stores data bits 7:0 in the shadow offset bank of the
  addressed region, whatever MASK_ADDR bit 7 holds, and ignores data bits
  15:8. It drives the mask bus in cycle ``n + 1``, and the region's hits
  accepted from cycle ``n + 2`` on see it. While the shadow is locked it is
  refused like a mask write and stands in global counter 11 from cycle
  ``n + 6`` (see Refusals).
- A MASK_DATA read returns the offset of the addressed region in the bank
  that MASK_ADDR bit 7 names, in bits 7:0 of the register data with bits
  15:8 zero. It uses the response word and the timing of a mask read. A
  negative offset therefore reads back as 0x0080 to 0x00FF.

For example, to move the hits of region 2 of double column 5 (pixels 32 to
47) three ticks later in the next epoch while the current index is 0,
software writes 0x0522 to MASK_ADDR and 0x00D0 (-48 in 1/16 tick) to
MASK_DATA. A read of MASK_DATA with MASK_ADDR at 0x05A2 then returns 0x00D0,
and with 0x0522 it returns the region's offset in the active bank. Once the
next epoch is current, and with FINE_EN set in its bank, a hit of pixel 40
at ``T`` = 500 with ``F`` = 6 leaves with ``T_c`` = 503 and ``F_c`` = 6.

Strip groups have no offsets. For a strip group number present in the
build, the configuration unit puts nothing on the mask bus, so an offset
access never reaches a strip group's mask banks. An offset write to it has
no effect, and an offset read answers data 0 with the invalid flag clear.
Such a write is still a MASK_DATA write with bit 6 clear, so it is refused
and counted while the shadow is locked. An offset access to a source number
that is not present in this build behaves as a mask access to it, so a read
answers with the invalid flag set and a write has no effect.

MASK_ADDR bits 6 and 5 set together address no bank, for every source
number. Nothing goes on the mask bus. A MASK_DATA write has no effect and,
like every write with bit 6 set, is never refused or counted, and a read
answers data 0 with the invalid flag set.

Monitor counters
~~~~~~~~~~~~~~~~

Every counter is 24 bits wide and saturates at 0xFFFFFF. A counter is cleared
only when a service frame reports it, never by a register read. Each source
has four counters, numbered 0 to 3 in the table below. The block has
eighteen global counters.

.. list-table:: Per-source counters
   :header-rows: 1
   :widths: 10 90

   * - Counter
     - Counts
   * - 0
     - A double column counts each hit stored in its 32-entry buffer, and a
       hit that finds the buffer full is counted only as overflow. A strip
       group counts each cluster stored in its 64-entry buffer once, however
       many strips it merged, and a strip or cluster lost to overflow is not
       counted here.
   * - 1
     - Hits lost to overflow. A strip group counts each cluster that finds
       its buffer full and each strip that finds its cluster table full.
   * - 2
     - Hits or clusters that expired without being claimed, including those
       that a release drops
   * - 3
     - Hits matched but not sent because an event passed 255 hits (truncated)

.. list-table:: Global counters
   :header-rows: 1
   :widths: 10 90

   * - Index
     - Counts
   * - 0
     - Validations of every kind that took a slot
   * - 1
     - Validations of every kind refused because the table was full (busy)
   * - 2
     - Validations lost on the command line (tags missing from the sequence)
   * - 3
     - Late hits, summed over all sources
   * - 4
     - Masked hits, summed over all sources
   * - 5
     - Hits whose epoch index named no live epoch, summed over all sources
   * - 6
     - Command frames with a CRC error
   * - 7
     - Command frames with a bad opcode
   * - 8
     - Broken multi-frame commands
   * - 9
     - Losses of command line lock
   * - 10
     - Refused epoch switches and timestamp resets
   * - 11
     - Refused register accesses
   * - 12
     - Configuration bits corrected by the vote
   * - 13
     - REJECTs taken
   * - 14
     - REJECTs late
   * - 15
     - REJECTs unmatched
   * - 16
     - Pixels that became hot, summed over all double columns
   * - 17
     - Hot discards, summed over all double columns

A VALIDATE refused with the no-epoch reason is counted by no counter. It
appears only in its run word. Every REJECT that reaches the validation table
counts in exactly one of the counters 13 to 15. A REJECT discarded by the
decoder (CRC error, or payload bits 7:6 set) reaches no slot and counts only
as the frame error.

MON_SEL chooses the counter that MON_DATA_LO and MON_DATA_HI show. With bit 9
set, bits 4:0 give the global index, bits 8:5 are ignored, and indices 18 to
31 read zero. With bit 9 clear, bits 8:2 give the source number as in hit
words and bits 1:0 the per-source counter. An index that names no counter
reads zero.

A MON_DATA_LO read in cycle ``n`` returns bits 15:0 of the selected counter
as it stood in cycle ``n``, and it copies all 24 bits of that value into a
snapshot register. MON_DATA_HI returns bits 23:16 of the snapshot and leaves
the snapshot as it is. Software reads LO and then HI and gets one 24-bit
value, even when the counter carries into bit 16 between the two commands.
For example, if the counter holds 0x02FFFE when LO is read and 0x030004 when
HI is read, LO returns 0xFFFE and HI returns 0x02.

Only a MON_DATA_LO read changes the snapshot. It holds zero after reset, so
a HI read before the first LO read returns zero. A HI read returns the same
snapshot as often as it is repeated. A MON_SEL write between LO and HI does
not touch the snapshot, and HI still returns the counter that was selected
when LO was read (see also Requests that meet).

An event reaches its counter two cycles after the unit that saw it reports
it at the monitor. The late, masked, no-epoch and hot sums (global counters
3, 4, 5, 16 and 17) pass an adder tree and reach their counters four cycles
after the report. A double column reports a hit accepted in cycle ``a`` in
cycle ``a + 3`` when it is stored, late, masked, hot or a no-epoch discard,
and in ``a + 4`` when it is lost to overflow. The hot set of the hit that
makes a pixel hot is reported with that hit. A strip group reports a late,
masked or no-epoch strip in ``a + 3`` as well. It reports a cluster as
stored in the cycle after the cluster leaves the cluster table, or as
overflow one cycle later, and a strip that found the cluster table full as
overflow in the cycle after its queue passes it on. The outcome of a
REJECT applied in tick ``a`` is reported in ``a + 1`` and stands in its
counter from ``a + 3``.

Service frames
~~~~~~~~~~~~~~

When SVC_INTERVAL is not zero, a service frame falls due every SVC_INTERVAL
cycles. After a write that turns the frames on, the first one falls due in
cycle ``n + SVC_INTERVAL``. A write that changes one nonzero interval to
another does not restart the count, and the next frame falls due once the
cycles since the last due time reach the new interval, at once if they
already have. The monitor builds the next frame in rotation one cycle after
it falls due, or in the cycle after the last word of the previous frame has
been accepted if that is later. The head word of a frame built in cycle
``b`` is offered to the framer from cycle ``b + 1`` until the framer takes
it. In the build cycle the monitor captures the reported counters and clears
them, and events arriving at the counters in that same cycle count toward
the next report. A due time that comes while a frame is still waiting is
merged with it, so at most one frame is pending. A due time in the very
cycle that a frame is built counts for the next frame. Writing zero stops
further frames, and a frame that is already due is still sent.

The rotation runs through the source groups and then the global frame. Group
``g`` holds the sources at internal positions ``8 g`` to ``8 g + 7``, where the
internal order is the double columns present, then the strip groups present.
The last group is partial when the number of sources is not a multiple of
eight. After the last source group comes the global frame (group 15), then
group 0 again. The first frame after reset reports group 0. In the build
with 8 double columns and 2 strip groups the rotation is group 0 (double
columns 0 to 7), group 1 (strip groups 64 and 65), group 15.

A frame is one head word followed by data words:

.. list-table:: Service head word
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Content
   * - 47:44
     - Word type 0x8
   * - 43:40
     - Group (15 for the global frame)
   * - 39:32
     - Number of data words that follow
   * - 31:16
     - Zero
   * - 15:0
     - Sequence number, zero for the first frame after reset and one more for each frame

.. list-table:: Service data word
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Content
   * - 47:44
     - Word type 0x9
   * - 43:0
     - Bits ``44 j + 43`` to ``44 j`` of the counter stream for data word ``j``

The counters of a frame are concatenated into one bit stream, counter ``k``
at stream bits ``24 k + 23`` to ``24 k``, and stream bits past the last
counter are zero. In a source group, ``k = 4 p + c`` for the source at
position ``p`` of the group and per-source counter ``c``. In the global frame
``k`` is the global index. A full group therefore has 32 counters in 18 data
words, a partial group of ``s`` sources has ``ceil(96 s / 44)`` data words
(5 for two sources), and the global frame has 18 counters in 10 data
words. For example, the overflow count of the source at position 2 is
counter 9 at stream bits 239 to 216, so
its four low bits are bits 43:40 of data word 4 and its upper twenty bits
are bits 19:0 of data word 5.

The framer sends a frame only between events. A frame yields to every event
whose slot is ready in the validation table, also while the builder has not
yet offered the event's first word, until it has waited SVC_MAX_DEFER
cycles. It then goes at the next boundary, ahead of the next event. For
example, with SVC_MAX_DEFER at 100, a frame that falls due in cycle 2,000 is
built in cycle 2,001, offered from cycle 2,002 and overdue from cycle 2,103.
SVC_MAX_DEFER at 0 sends a frame at the first boundary from the cycle after
its head is offered, and 0xFFFF lets it wait as long as events are waiting.
The exact rule is given under Output lanes, Word sources and priority.

Epoch switches and the shadow lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An epoch switch command names a timestamp ``X`` of the current timeline. It
is accepted when no handover is in progress and ``(X - t) mod 2^16`` lies
between 64 and 32,767, where ``t`` is the timestamp of the cycle in which the
command reaches the reconfiguration unit. A timestamp reset is accepted
whenever no handover is in progress.

The shadow lock is set in the cycle after acceptance. The new epoch starts
at tick ``X``, or for a timestamp reset three ticks after the cycle in which
the command reaches the reconfiguration unit (``TS_RESET_DELAY`` after bit 0
of its frame). The old bank is released in tick ``r``, the first tick at
which no pending or future validation can claim an old-epoch hit any more
and both of these hold:

- ``r >= X + D_fe + M_IN``, with the old bank's ``D_fe``, so every
  old-epoch hit has arrived. This wait is in raw time and does not depend
  on FINE_EN, because the late check uses the raw ``T``.
- ``r >= X + m_old + B + 9``, where ``m_old`` is the old epoch's
  fine-time margin (see Fine time and region offsets, Margins) and ``B`` is
  the age of the mode's bound in the Expiry horizon
  table (``L + W + 1,055`` in validated mode, ``L + W + 8`` in
  self-validation mode and 0 otherwise). An old-epoch hit can carry a
  corrected time up to ``X - 1 + m_old``, and the nine ticks are the time
  the block takes to see that the bound has passed that tick and to decide
  the release. A release on the bound's own tick could miss a slot written in
  the ticks just before it, which reaches the horizon only seven ticks
  later.

An old-epoch hit accepted from ``r`` on is a no-epoch discard, and STATUS
bit 3 reads zero from a read in ``r - 1``. The lock stays set through the
release cycle ``r`` and clears in the cycle after it. The release copies
the active configuration bank into the shadow bank, so software starts
every new set of epoch writes from the configuration in force.

**Requests and the release tick.** Every request whose outcome depends on
the release is decided against ``r`` with a fixed cut. The tick of a request
is ``n`` for a command, the cycle in which it reaches the reconfiguration or
configuration unit (``k + 5``), ``p`` for a VALIDATE, the tick at which it is
placed in the validation table, ``t`` for a strip pulse, its pin tick, and
``a`` for a hit, its acceptance tick.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Request
     - Old epoch still held
     - Old epoch released
   * - EPOCH_SWITCH, TS_RESET
     - ``n <= r``: refused and counted in global counter 10, ``time_bus``
       runs on
     - ``n >= r + 1``: accepted as usual, the lead of a switch is still
       checked
   * - Write to 0x10 to 0x17 or 0x20
     - ``n <= r``: refused and counted in global counter 11, no bank changes
     - ``n >= r + 1``: stored in the shadow bank (the released index) in
       cycle ``n + 1``, and at ``n = r + 1`` on top of the release copy
   * - MASK_DATA write, MASK_ADDR bit 6 clear (mask or offset)
     - ``n <= r``: refused and counted in global counter 11, no mask bus
       cycle
     - ``n >= r + 1``: stored in the shadow mask or offset bank of the
       addressed source and applied to hits from ``n + 2``
   * - Read of 0x10 to 0x17 or 0x20
     - ``n <= r - 1``: the old epoch's value
     - ``n >= r``: the active bank's value, or the value written since
   * - MASK_DATA read, MASK_ADDR bit 6 clear and bit 7 naming the old index
     - ``n <= r - 1``: the old epoch's mask word or offset
     - ``n >= r``: the active mask word or offset, or the value written
       since
   * - STATUS bit 3
     - ``n <= r - 2``: 1
     - ``n >= r - 1``: 0
   * - STATUS bit 2
     - ``n <= r``: 1
     - ``n >= r + 1``: 0, until a request accepted since sets the lock again
   * - VALIDATE
     - ``p <= r + 1``: claims the old epoch when it is in validated mode
     - ``p >= r + 2``: claims the new epoch only
   * - Strip pulse
     - ``t <= r - 4``: claims the old epoch when it is in self-validation
       mode
     - ``t >= r - 3``: claims the new epoch only
   * - Old-epoch hit
     - ``a <= r - 1``: masked (global counter 4), hot (global counter 17)
       or late (global counter 3)
     - ``a >= r``: no-epoch discard (global counter 5)

Nothing else depends on the release. Reads of 0x18 to 0x1F, STATUS bits 0, 1
and 15:8, writes to the global registers and whether a strip pulse is taken
follow the current epoch only, and hot reads and clears depend on no epoch.
The last slice of an old triggerless epoch holds the old horizon until it is
placed and its nonempty bits are back, so every slice is placed before the
release.

**The release gap.** The release tick is fixed at the ports only when the
``D_fe`` wait or the bound is the last condition to hold, and every cut
above is then fixed too. When a slot that claims an old-epoch window
starting before ``X + m_old`` holds the horizon instead, the release comes
after that slot is complete and before its trailer has left the lanes, at a
cycle that depends on broadcast credits and queues inside the block. We call
that interval the release gap. It opens at the later of two ticks: the
first tick at which the last such slot and every slot older than it are
complete, because slots are broadcast in slot order, and the first tick at
which the old epoch's own bounds allow the release. It closes with the lane
strobe that takes the block holding that slot's trailer. Each row of the table gives the held
outcome exactly when ``r`` reaches the request's own threshold: ``r >= n``
for a switch, a reset, a write and STATUS bit 2, ``r >= n + 1`` for a read
of 0x10 to 0x17, of 0x20, of a mask word or of an offset, ``r >= n + 2`` for
STATUS bit 3, ``r >= p - 1`` for a VALIDATE, ``r >= t + 4`` for a strip
pulse and ``r >= a + 1`` for a hit. The block may release in any tick of the
gap, so a request whose threshold lies inside the gap has both outcomes of
its row. One whose threshold lies at or before the gap's first tick finds
the old epoch held, and one whose threshold lies after the gap has closed
finds it released.

A rejected slot (see Validations and events, Second-level reject) moves
both ends of the gap. A skip takes the slot out of the horizon without
waiting for its windows, so in the opening the slot counts from the earlier
of the tick at which it is complete and the tick after its REJECT is
applied. It has no trailer, and the gap closes with the strobe that takes
the block holding its last word, which is its Run word or, when the slot
carries runs of its own, the last of them.

The ports show the two outcomes as follows.

- EPOCH_SWITCH or TS_RESET accepted: the epoch index on ``time_bus`` toggles
  at ``X`` (for a timestamp reset at ``n + 3``, with timestamp 0), the epoch
  number goes up by one, and global counter 10 does not count it. Refused:
  it is counted in global counter 10 from cycle ``n + 3`` (see Refusals),
  and ``time_bus`` runs on without a toggle. Software tells the two apart
  from ``time_bus`` at ``X``, from STATUS bits 1 and 15:8 after ``X``, or
  from counter 10. A STATUS read between the request and ``X - 2`` tells as
  well, except in two ticks. After an acceptance it shows bit 2 set and bit
  3 clear. After a refusal it shows both bits set up to ``r - 2``, bit 2
  set and bit 3 clear in ``r - 1`` and ``r``, and both bits clear from
  ``r + 1``.
- Write to 0x10 to 0x17, to 0x20, to a configured mask or to an offset: a
  refused write is counted in global counter 11 from cycle ``n + 6`` and
  changes nothing, so a readback after the gap returns the active bank's
  value that the release copied there.
  A write that is carried out reads back as written (SLICE_LEN clamped).
  Counter 11 tells the two apart, and so does the readback whenever the
  written value differs from the active one.
- Read of 0x10 to 0x17 or 0x20, or MASK_DATA readback of the old index: the
  reply carries the old epoch's value or the active one, which tells the two
  apart whenever they differ.
- STATUS: bits 2 and 3 show the column of the table that applied in tick
  ``n``, with the two ticks ``r - 1`` and ``r`` where bit 3 is already clear
  and bit 2 still set.
- VALIDATE while the old epoch is the only live epoch in validated mode: a
  VALIDATE placed in ``p <= r + 1`` takes a slot and gets an event, whose
  header gives the current epoch's number and lane count. Its old window
  starts after ``X + m_old``, because the validated bound (1,055 ticks)
  covers every VALIDATE on its way to the table and the gap opens no
  earlier than ``X + m_old + L + W + 1,064``. No old-epoch hit has a
  corrected time after ``X - 1 + m_old``, so the event has no hit word and
  no loss word, and its trailer counts zero hits with both flags clear. It
  is counted in global counter 0.
  When all 16 slots are in use it is refused as full instead, into a run
  with the full reason, and counted in global counter 1. A VALIDATE placed
  in ``p >= r + 2`` is refused with the no-epoch reason and counted by no
  counter. The stream tells the two apart: the tag appears either as an
  event (or inside a full run) or inside a run with the no-epoch reason.
- VALIDATE while both live epochs are in validated mode, and a strip pulse
  while both are in self-validation mode: the old claim holds no hit and
  overlaps no drop record, so the event has the same words with or without
  it. The claim can only move the tick from which the event waits (see
  Validations and events, Broadcast and completeness), and a checker that
  does not know ``r`` accepts either tick. A strip pulse cannot claim the
  old epoch alone, because it is taken only while the current epoch is in
  self-validation mode.
- Old-epoch hit: such a hit is always more than ``D_fe`` late inside the
  gap, so it counts in counter 3 (4 when masked, 17 when its pixel is hot)
  before ``r`` and in counter 5 from ``r``. The sum of counters 3, 4, 5 and
  17 is fixed, and a checker compares the sum for the hits accepted in the
  gap. Neither outcome counts toward the rate of the pixel, so the release
  tick never decides whether a pixel becomes hot.

For example, after a switch at ``X`` = 1,200 out of an epoch with ``L`` =
4,095 and ``W`` = 332, the epoch's own bounds allow the release from tick
6,691 (6,699 with FINE_EN set in the old bank). A focal-plane VALIDATE with
compensation 1,023, framed at tick 6,624, still claims hits stamped up to
1,199, and its 40-hit event leaves one lane several hundred ticks later, so
a switch that reaches the unit at tick 6,772 may be taken or refused. A read
of LATENCY (0x10) in that tick returns 4,095 or the latency of the active
bank, and a VALIDATE placed then gets an event or a no-epoch run when the
new epoch is not in validated mode.

Refusals
~~~~~~~~

A refused request has no effect and is counted:

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Request
     - Refused when
     - Counter
   * - Epoch switch
     - lock set, or ``X`` outside the lead window
     - global 10
   * - Timestamp reset
     - lock set
     - global 10
   * - Write to 0x10 to 0x17 or 0x20, or to MASK_DATA with MASK_ADDR bit 6
       clear (a mask or offset write, for every source number)
     - lock set
     - global 11
   * - MASK_DATA write with MASK_ADDR bit 6 set (a hot clear, or with bit 5
       also set a write to no bank)
     - never
     - none
   * - Write to a read-only or unmapped address
     - always
     - global 11
   * - Read
     - response queue full in cycle ``n + 3`` and no word taken from it in
       that cycle
     - global 11

A refused read gives no response word, so software sees a gap in its replies
and the counter tells it why.

Every refusal is counted once, when the request is decided, and a request
refused for two reasons counts one. A refused EPOCH_SWITCH or TS_RESET that
reaches the reconfiguration unit in cycle ``n`` is reported to the monitor in
cycle ``n + 1`` and stands in global counter 10 from cycle ``n + 3``. A
refused register access of cycle ``n`` is reported in cycle ``n + 4`` and
stands in global counter 11 from cycle ``n + 6``. A MON_DATA_LO read or a
service frame built in the cycle from which the count stands includes it,
and one in an earlier cycle does not. For example, a switch refused in cycle
2,000 is missing from a global frame built in cycle 2,002, which clears the
counter and leaves the refusal for the next global frame, and is included in
a frame built in cycle 2,003.

An accepted switch or timestamp reset is never counted, neither when it is
accepted, nor while it waits for its tick, nor at the toggle. While it
waits the lock is set, so every further switch or reset is refused and
counted from its own ``n + 3``. Note that a refusal inside the release gap
stands in counter 10 from ``n + 3``, although ``time_bus`` shows the outcome
only at ``X``. A checker that learns the outcome at ``X`` therefore counts
the refusal from ``n + 3`` and must hold back its check of counter 10 in any
service frame built or MON_DATA_LO read taken from ``n + 3`` to ``X - 1``.

Requests that meet
~~~~~~~~~~~~~~~~~~

**Counter read and service report in one cycle.** A MON_DATA_LO read in
cycle ``n`` takes the counter of cycle ``n``. When the frame that reports the
counter is built in that same cycle, the read and its snapshot hold the value
that the frame carries. A read one cycle later returns the count gathered
since. A frame that clears the counter between the LO and the HI read does
not reach the snapshot, so HI returns the high bits of the value before the
clear.

**Mask or offset write and hit lookup.** A configured-mask or offset write
lands in the shadow bank, and such writes are refused while the lock is set.
The shadow bank is therefore never the bank of a live epoch when a write
reaches it, and no hit is judged by a mask or corrected by an offset that is
being written. A readback after a write returns the written word, or for an
offset the written bits 7:0 with bits 15:8 zero.

**Offset write and a hit of the same region.** Take an offset write to
region 2 of double column 5 that reaches the configuration unit in cycle
``n`` while only index 0 is live, so it changes bank 1. A hit of pixel 40
with index 0 accepted in ``n + 2``, or in any other cycle, is corrected with
the region's offset in bank 0, which the write does not touch. A hit of
pixel 40 with index 1 accepted then is a no-epoch discard and is not
corrected at all.

**Offset write and a switch.** An offset write that comes before an
EPOCH_SWITCH or TS_RESET on the line is part of the new epoch. It is in the
bank before the new epoch's first tick, because it applies from its own
``n + 2``, the switch command reaches the reconfiguration unit at least 16
cycles after it, and the new epoch starts at least 64 ticks after that (3
ticks for a timestamp reset). Every hit of the new epoch is therefore
corrected with the written offset. An offset write that comes after an
accepted switch or reset is refused up to and including the release cycle,
like a mask write.

**Offset write and a release.** The first offset write that can be carried
out after a release reaches the configuration unit in ``n = r + 1``. It
lands in the source after the release copy, so the addressed region of the
released bank holds the written offset, and every other region holds the
copy of the active bank.

**Write and read of one register.** Every command is its own frame, so a
write and a read never reach the configuration unit in the same cycle. A
read that follows a write on the line returns the value stored by the write
(for SLICE_LEN and HOT_INTERVAL the clamped value), and a read that comes
before it returns the old value.

**Register write and shadow lock.** The lock is tested in cycle ``n`` of the
write. A write to an epoch field, a configured mask or an offset that lands
just before an EPOCH_SWITCH or TS_RESET on the line becomes part of the new
epoch. One that comes after an accepted switch or reset is refused up to and
including the release cycle, because the lock is set from the cycle after
the acceptance and the release copy would overwrite it.

**Switch and timestamp reset.** EPOCH_SWITCH and TS_RESET are separate
frames, so they never reach the reconfiguration unit in the same cycle.
When the first one is accepted, the other is refused while the lock is set
and counted in global counter 10.

**Read and a full response queue.** A read is dropped only in cycle ``n +
3``, when its word finds the queue full and the framer takes no word from it
in that cycle. Until then it does all that a read does, so a dropped
MON_DATA_LO read still takes its snapshot and a dropped MASK_DATA read still
goes out on the mask bus, unless it is a hot or offset read of a source
number from 64 up, or a read with MASK_ADDR bits 6 and 5 both set. Reads
that follow are answered normally once the queue has room.

**Mask write to a missing source.** A MASK_DATA write whose MASK_ADDR names a
source number that is not present in this build is carried out on the mask
bus and has no effect. It is not counted as refused. An offset write to
such a source has no effect and is not counted either, while the shadow is
unlocked. A hot clear to such a source has no effect either, and it is
never refused.

**Hot read and a hot set in flight.** A hot read that reaches the
configuration unit in cycle ``n`` returns the hot bits set by hits accepted
up to ``n - 1``, less those cleared by earlier commands. A pixel that a hit
accepted in ``n`` or later makes hot is not in the reply.

**Hot clear and an automatic set.** A hot clear that reaches the
configuration unit in cycle ``n`` acts on the hits of the cleared pixels as
follows:

- The clear removes a hot bit set by a hit accepted up to ``n - 1``, and
  the count of every hit accepted up to ``n + 1``.
- A hit accepted in ``n`` or ``n + 1`` is still judged with the hot bit and
  the count that its pixel had before the clear. A hot set that it makes
  stays after the clear, so a clear and an automatic set that meet leave
  the pixel hot.
- Hits accepted from ``n + 2`` on see the cleared bit and count from zero
  in the current interval.

**Hot clear and a boundary.** A hot clear and an interval boundary or
restart act independently, in whatever cycles they fall. Every hit counts in
the interval of its acceptance cycle, and the rule above decides whether it
still sees its pixel's hot bit and count from before the clear, so a count
never carries across either of them.

**Hot clear while the shadow is locked.** A hot clear is carried out with
the same timing whether the shadow is locked or not, also inside the
release gap, and it touches no configured mask bank.

**Write and vote.** A write replaces all three copies of the configuration
in the same cycle. An upset in a copy in that cycle is overwritten with the
rest of the copy, but it is still counted in global counter 12, because the
count is taken from the copies before the edge.

Configuration voting
~~~~~~~~~~~~~~~~~~~~

The three copies are compared bit by bit every cycle. The majority drives
``cfg``, and every copy is rewritten with it, so one upset bit lasts a single
cycle. The number of bits that disagreed in a cycle (at most 255) reaches
the monitor two cycles later and is added to global counter 12 like any other
event. The registers MASK_ADDR and MON_SEL and the read path are not
triplicated. HOT_LIMIT and HOT_INTERVAL are voted with the rest of the
global fields, and only a register write restarts the rate intervals, never
a correction by the vote.

A testbench injects an upset by depositing into
``u_config.u_tmr.copy_q[k]`` (``k`` from 0 to 2) of the top level. Each copy
is a packed ``cfg_t``, so the bit positions are those of the configuration
struct. The next clock edge rewrites the copy with the vote. Because all
three copies load the same value, synthesis must be told to keep their
flops, and the synthesis script sets ``keep`` on them.
