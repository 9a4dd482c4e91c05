Command line and timebase
-------------------------

The host controls the chip over one serial line, ``cmd_serial``, which
carries 16-bit frames at one bit per clock. The command decoder finds the
frame boundary by hunting for SYNC and IDLE frames, checks a 4-bit CRC on
every frame and turns the good frames into validations, rejects, timestamp
resets, epoch switches and register accesses. The timebase owns the tick counter and the timestamp
that the front ends see on ``time_bus``, and it turns a decoded VALIDATE into
the validation time ``V`` that the rest of the chip uses.

Ticks and bit timing
~~~~~~~~~~~~~~~~~~~~

The clock period is the timestamp tick. ``time_bus`` is ``{epoch index,
timestamp}`` from a register, and it shows timestamp 0 of epoch index 0 in
the first cycle after reset. From then on it counts up by one every cycle
and wraps at 2^16. We number ticks by the internal tick counter ``now``
(described under Timebase), which is 0 in the first cycle after reset and
wraps at 2^18, and we call the cycle that shows tick ``k`` on ``time_bus``
cycle ``k``. Sums of ticks below are taken modulo 2^18.

``cmd_serial`` is sampled at every rising edge of ``clk``. We give every
sampled bit the tick whose timestamp a flop on ``time_bus`` captures at the
same edge. A testbench monitor that samples ``cmd_serial`` and ``time_bus``
at the same edge therefore reads the tick of the bit directly. This is the
same rule by which the front-end latch stamps a hit, so a hit and a
validation bit sampled at one edge carry the same timestamp.

The line has no clock of its own and no idle state. A host that has nothing
to send keeps sending IDLE (``0x0BC9``) or SYNC (``0x173D``) frames, in any
mix. A line stuck at zero or at one gives CRC errors.

Frame format
~~~~~~~~~~~~

A frame is 16 bits, sent most significant bit first, so bit 15 has the
earliest tick and bit 0 the latest. Bit 15 selects one of two layouts.

.. list-table:: VALIDATE frame (bit 15 = 1)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15
     - marker
     - 1
   * - 14
     - source
     - 0 gamma array, 1 focal plane
   * - 13:10
     - phase
     - ticks added to the stamp, 0 to 15
   * - 9:4
     - tag
     - event tag, 0 to 63
   * - 3:0
     - CRC
     - CRC-4 of bits 15:4

.. list-table:: Opcode frame (bit 15 = 0)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15
     - marker
     - 0
   * - 14:12
     - opcode
     - see the command table
   * - 11:4
     - payload
     - one byte, meaning set by the opcode
   * - 3:0
     - CRC
     - CRC-4 of bits 15:4

The CRC uses the polynomial x^4 + x + 1 with an initial value of zero. It is
computed over bits 15:4 in the order they are sent, and the result is
inverted (XOR with ``0xF``) before it goes into bits 3:0. For example, the
SYNC frame has bits 15:4 equal to ``0x173``, whose CRC before the inversion
is ``0x2``, so the whole frame is ``0x173D``.

The inversion is there for framing. Shifting a CRC codeword left by a bit
gives another codeword, so without it every opcode frame, whose leading bits
are zero, would still pass the check when read one to three bits late.

Commands
~~~~~~~~

.. list-table:: Commands
   :header-rows: 1

   * - Opcode
     - Name
     - Payload
     - Data frames
     - Action
   * - 0
     - IDLE
     - ``0xBC``
     - none
     - frame alignment, no action while locked
   * - 1
     - SYNC
     - ``0x73``
     - none
     - frame alignment, no action while locked
   * - 2
     - TS_RESET
     - ignored
     - none
     - timestamp reset request
   * - 3
     - EPOCH_SWITCH
     - ignored
     - 2
     - epoch switch request at timestamp ``X`` (first data byte ``X[15:8]``,
       second ``X[7:0]``)
   * - 4
     - REG_WRITE
     - register address
     - 2
     - register write (first data byte ``data[15:8]``, second ``data[7:0]``)
   * - 5
     - REG_READ
     - register address
     - none
     - register read
   * - 6
     - REJECT
     - tag in bits 5:0, bits 7:6 zero
     - none
     - second-level reject of the event with this tag
   * - 7
     - DATA
     - one data byte
     - none
     - data of the open multi-frame command
   * - marker 1
     - VALIDATE
     - see its layout
     - none
     - validation request

EPOCH_SWITCH and REG_WRITE are multi-frame commands. The opcode frame opens
the command, and it is carried out when its second DATA frame arrives. The
DATA frames must follow the opcode frame directly, with no other frame in
between. For example, writing ``0x1234`` to register ``0x2A`` takes the three
frames ``0x42A`` ``0x712`` ``0x734`` (bits 15:4, each followed by its CRC).

The decoder does not judge whether a request is allowed. The reconfiguration
unit accepts or refuses timestamp resets and epoch switches, and the
configuration unit accepts or refuses register writes. Their rules and the
counters of refused requests are specified with those units.

Alignment and lock
~~~~~~~~~~~~~~~~~~

After reset the decoder is unlocked and hunts for the frame boundary. It
keeps a candidate boundary and, once every 16 cycles, looks at the 16 bits
that end there:

- If they form an alignment frame, which is the SYNC frame ``0x173D`` or the
  IDLE frame ``0x0BC9``, a count of consecutive alignment frames goes up.
  When it reaches ``LOCK_SYNCS`` (4), the decoder is locked at that
  boundary.
- Any other value clears the count and moves the boundary one bit later, so
  the next check comes 17 cycles after this one. Sixteen such slips try every
  offset in turn.

The first check after reset looks at the 16 bits that end at tick 12, and
bits before tick 0 read as zero. A reference model that starts from reset
therefore follows the decoder exactly.

Frames are decoded only while the decoder is locked. The alignment frame
that completes lock is not decoded, and the frame after it is the first one
decoded. While locked the boundary stays fixed, and SYNC and IDLE frames are
no-ops.

The decoder loses lock when ``UNLOCK_ERRORS`` (4) consecutive frames have a
CRC error. Any frame with a good CRC clears that count. On the fourth error
the frame is counted as a CRC error as usual, ``lock_loss`` is counted once,
and hunting resumes one bit later than the old boundary (the first check
comes 17 cycles after the failing frame).

A host that sends SYNC or IDLE frames without a break to a hunting decoder
(for example after reset) gets lock at the latest by the last bit of the
20th frame. We recommend sending 24 SYNC frames before the first command.

Slips
~~~~~

The SYNC and IDLE codes are chosen so that reading two consecutive
alignment frames at a wrong offset never gives a good frame. This covers the
15 rotations of each frame and every read across a SYNC/IDLE, IDLE/SYNC,
SYNC/SYNC or IDLE/IDLE boundary, 60 reads in all, and each of them differs
from both SYNC and IDLE in at least six bits. When the line drops or repeats
1 to 15 bits while the host sends any mix of SYNC and IDLE frames, every
frame check after the slip is therefore a CRC error, except the one or two
checks whose window holds the slipped bits.

We call the first bit that arrives out of place (the first repeated bit, or
the bit after the dropped ones) the first slipped bit. The decoder loses lock
at the latest at the sixth frame check whose window ends at or after it. The
last bit of that window comes at most 93 ticks after the first slipped bit,
and ``lock_loss`` is counted once. The decoder then hunts and locks again on
the SYNC and IDLE frames that follow. The window that completes the new lock
ends at most 303 ticks after the one that lost it. The host takes no part in
either step.

A frame other than SYNC and IDLE can form a good frame when it is read at a
wrong offset. Commands sent in the six frames after a slip can therefore be
misread, and a VALIDATE sent while the decoder hunts is lost. Its tag shows
up as ``lost_cnt`` of the next decoded VALIDATE, as for a VALIDATE with a
CRC error.

Command timing
~~~~~~~~~~~~~~

Every decoder output is a one-cycle pulse a fixed number of cycles after the
tick ``k`` of bit 0 of the frame that completes the command (the VALIDATE
frame, the single opcode frame, or the second DATA frame). The delays below
count from ``k`` to the cycle in which the pulse is high, and they do not
depend on the line or on other traffic.

.. list-table:: Fixed delays
   :header-rows: 1

   * - Event
     - Cycle, tick of bit 0 = ``k``
   * - decoder outputs (``val_o``, ``epoch_o``, ``reg_o``, ``rej_o``,
       ``err_o``)
     - ``k + 5``
   * - ``locked_o`` rises after the locking alignment frame
     - ``k + 5``
   * - ``locked_o`` falls after the fourth CRC-error frame
     - ``k + 5``
   * - ``val_req_o`` from the timebase after a VALIDATE
     - ``k + 8``
   * - REJECT applied in the validation table (tick ``a``)
     - ``k + 7``
   * - first tick of the new timeline after a TS_RESET
     - ``k + TS_RESET_DELAY``, with ``TS_RESET_DELAY`` = 8

``TS_RESET_DELAY`` is the decode delay (5), the registration of the request
in the reconfiguration unit (1), and two more ticks because the timebase
keeps its time state one tick ahead and registers the toggle into it. The
new epoch shows timestamp 0 on ``time_bus`` at tick ``k + 8``. For example,
if bit 0 of a TS_RESET has timestamp 500, ``time_bus`` shows 506, 507, then
0 of the new epoch index, then 1.

An EPOCH_SWITCH names a timestamp ``X`` in the current timeline. Once the
reconfiguration unit accepts it, the new epoch index first appears on
``time_bus`` on the tick whose timestamp in the old timeline is ``X``, and
the timestamp continues without a jump.

VALIDATE
~~~~~~~~

A VALIDATE is carried as soon as its own frame arrives, so its latency is
counted from its bit 0. The decoder records the stamp, which is the
internal tick count ``now`` of the tick of bit 15. The timebase then forms
the validation time on the internal 18-bit timeline and its 16-bit
timestamp for the event header:

.. code-block:: text

   V_x  = (stamp + phase - comp) mod 2^18
   v_ts = (V_x - base) mod 2^16

``comp`` is ``comp_gamma`` or ``comp_focal`` from the global configuration,
chosen by the source bit, and ``base`` is the base of the epoch that is
current on the tick in which ``val_req_o`` is valid. In timestamp terms, if
bit 15 has timestamp ``T15`` and no timestamp reset falls between bit 15 and
``val_req_o``, then ``v_ts = (T15 + phase - comp) mod 2^16``. For example,
with ``comp_gamma`` = 20, a gamma VALIDATE with phase 3 whose bit 15 has
timestamp 1000 gives ``v_ts`` = 983.

When a timestamp reset takes effect between bit 15 and ``val_req_o``,
``V_x`` is unchanged, and ``v_ts`` is given in the new timeline. It is then
a small negative number modulo 2^16 (for example 0xFFF5), because the
validation lies before the new timeline started.

The decoder tracks the tag that it expects next, which is 0 after reset.
Every VALIDATE with a good CRC is reported with ``lost_cnt = (tag -
expected) mod 64``, and ``expected`` becomes ``tag + 1``. The tags from the
old ``expected`` up to ``tag - 1`` are the validations lost on the line. For
example, if ``expected`` is 5 and the next good VALIDATE has tag 8, it
carries ``lost_cnt`` = 3 (tags 5, 6 and 7) and ``expected`` becomes 9. Lock
loss does not change ``expected``. Note that a run of exactly 64 lost
VALIDATEs cannot be seen, because it looks like no loss.

REJECT
~~~~~~

A REJECT tells the block that the event of an earlier VALIDATE is not
wanted. It is a single opcode frame whose payload carries the tag in bits
5:0, which are frame bits 9:4 just as in a VALIDATE, and payload bits 7:6
must be zero. For example, a REJECT of tag 37 has bits 15:4 equal to
``0x625``. The decoder emits ``rej_o`` (a ``cmd_rej_t`` with the tag) at
``k + 5``. The validation table registers it, looks the tag up in tick
``k + 6`` and applies the result to its slots in tick ``a = k + 7``. What the
reject does there is specified under Validations and events, Second-level
reject.

A REJECT does not take part in the tag tracking of VALIDATEs. It leaves
``expected`` alone and reports no lost tags, and a REJECT lost to a CRC error
or to lock loss is simply gone.

Because command frames are 16 ticks apart, a REJECT meets VALIDATEs only in
their order on the line. Every VALIDATE whose frame comes before the REJECT
frame has been placed or refused before the lookup in tick ``k + 6``, and
every VALIDATE whose frame comes after it is decided after tick ``a``. For
example, a VALIDATE in the frame just before the REJECT (bit 0 at
``k - 16``) is decided at ``k - 6``, or at ``k - 5`` when it carries lost
tags, and one in the frame just after it is decided at ``k + 26`` or
``k + 27``.

Errors
~~~~~~

Errors are judged only while the decoder is locked. Frames seen while
hunting are not decoded and not counted. Each counter kind is a one-cycle
pulse in ``err_o`` (a ``cmd_err_t``), and the monitor counts the pulses.

.. list-table:: Command errors
   :header-rows: 1

   * - Case
     - Effect
     - Counter
   * - CRC mismatch
     - frame discarded
     - ``crc``
   * - REJECT with payload bits 7:6 not zero
     - frame ignored
     - ``bad_opcode``
   * - DATA frame while no command is open
     - frame ignored
     - ``bad_opcode``
   * - SYNC frame with a payload other than ``0x73``
     - frame ignored
     - ``bad_opcode``
   * - IDLE frame with a payload other than ``0xBC``
     - frame ignored
     - ``bad_opcode``
   * - non-DATA frame (REJECT included) or CRC-error frame while a command
       is open
     - open command discarded, then the frame is handled on its own
     - ``broken``
   * - fourth consecutive CRC-error frame
     - lock lost, hunting resumes
     - ``crc`` and ``lock_loss``

A VALIDATE with a CRC error is discarded like any other frame, and the tag
it carried shows up later as ``lost_cnt`` of the next good VALIDATE.

Requests that meet
~~~~~~~~~~~~~~~~~~

At most one command completes per frame, so ``val_o``, ``epoch_o``,
``reg_o`` and ``rej_o`` never pulse in the same cycle. Error pulses can coincide with each
other and with a command output, and each pulse counts once.

- A VALIDATE that arrives while EPOCH_SWITCH or REG_WRITE waits for data
  breaks that command (``broken``) and is then carried out normally, with
  the usual decode delay.
- Any other opcode frame that interrupts an open command does the same. A
  REG_READ after the first DATA frame of a REG_WRITE, for example, gives one
  ``broken`` pulse and then the read.
- A CRC-error frame that interrupts an open command gives ``crc`` and
  ``broken`` in the same cycle. It is always the first error in a row,
  because the frame before it had a good CRC.
- A lock loss never finds a command open. Lock is lost only on the fourth
  CRC-error frame in a row, and the first of them has already broken the
  command.
- A VALIDATE in flight when a timestamp reset takes effect keeps its
  ``V_x``, as described above.

Timebase
~~~~~~~~

The timebase has an 18-bit tick counter ``now``, which is zero in the first
cycle after reset and counts every cycle. A timestamp reset never touches
it. Two epoch records, one per epoch index, each hold a live bit, an 8-bit
epoch number and a 16-bit ``base``. The timestamp of index ``e`` is
``ts[e] = (now - base[e]) mod 2^16``, and ``time_bus`` shows
``{cur_idx, ts[cur_idx]}``.

.. list-table:: Timebase state after reset
   :header-rows: 1

   * - Field
     - Value
   * - ``now``
     - 0
   * - ``cur_idx``
     - 0
   * - ``live``
     - ``2'b01``
   * - epoch number of both indices
     - 0
   * - ``base`` of both indices
     - 0

The reconfiguration unit drives ``epoch_ctl``. When ``toggle`` is high in
cycle ``c``, tick ``c + 2`` is the first tick of the new epoch.
``time_info_o`` shows the new epoch from cycle ``c + 1`` and ``time_bus``
from cycle ``c + 2``. On the toggle the other index becomes current and
live, and its epoch number is the old one plus one (mod 256). Its ``base``
is copied from the old current index, so the timestamp runs on without a
jump, unless ``ts_reset`` is high with ``toggle``. Then ``base`` is set so
that the new epoch has timestamp 0 at tick ``c + 2``. The old index keeps
its ``base`` and stays live until ``release_valid`` names it. For a switch
at ``X`` the reconfiguration unit raises ``toggle`` in the cycle in which
``time_info_o`` shows timestamp ``X - 1``.

A ``release_valid`` in cycle ``c`` clears the live bit of ``release_idx``
in ``time_info_o`` from cycle ``c + 1``. A toggle is refused by the
reconfiguration unit while the other index is still live, so the timebase
never sees one. A release of the current index is an error and is ignored.

``time_info_o`` leads ``time_bus`` by ``TIME_LEAD`` (one) tick, so in cycle
``c`` it carries ``now = c + 1`` and the epoch fields of tick ``c + 1``. In
the first cycle after reset it shows ``now`` = 1 and ``ts`` = 1 for both
indices.

Unit ports
~~~~~~~~~~

These ports are internal, and they are given so that each unit can be
tested alone. Every output is driven from a register.

.. list-table:: ``mel_cmd_decoder``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cmd_serial``
     - in
     - 1 bit
     - command line, through a two-stage synchronizer
   * - ``time_info_i``
     - in
     - ``time_info_t``
     - only ``now`` is used, for the stamp
   * - ``val_o``
     - out
     - ``cmd_val_t``
     - VALIDATE with stamp, phase, tag and ``lost_cnt``
   * - ``epoch_o``
     - out
     - ``cmd_epoch_t``
     - ``switch_valid`` with ``switch_at``, or ``ts_reset``
   * - ``reg_o``
     - out
     - ``reg_req_t``
     - register write or read (``data`` is 0 for a read)
   * - ``rej_o``
     - out
     - ``cmd_rej_t``
     - REJECT with its tag
   * - ``err_o``
     - out
     - ``cmd_err_t``
     - error pulses
   * - ``locked_o``
     - out
     - 1 bit
     - frame lock

.. list-table:: ``mel_timebase``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``cfg_t``
     - only ``glb.comp_gamma`` and ``glb.comp_focal`` are used
   * - ``epoch_ctl_i``
     - in
     - ``epoch_ctl_t``
     - ``toggle``, ``ts_reset``, ``release_valid``, ``release_idx``
   * - ``cmd_val_i``
     - in
     - ``cmd_val_t``
     - VALIDATE from the decoder
   * - ``time_bus_o``
     - out
     - 17 bits
     - ``{cur_idx, ts[cur_idx]}`` of the current tick
   * - ``time_info_o``
     - out
     - ``time_info_t``
     - all time fields, one tick ahead of ``time_bus_o``
   * - ``val_req_o``
     - out
     - ``val_req_t``
     - validation with ``V_x`` and ``v_ts``, three cycles after ``cmd_val_i``
