Unukalhai-LUMI interface
========================

Unukalhai-LUMI counts empty and hit crossings in 32 channel groups for every bunch slot of the orbit,
turns the counts of each luminosity nibble into a per-bunch pile-up estimate, and sends one CRC-checked
record per nibble on a 32-bit AXI4-Stream. It runs on one clock of 480 MHz, twelve cycles per bunch
crossing. A serial command line carries the fast commands and register access.

The constants named here (``NUM_SLOTS``, ``MIN_ORBIT``, ``OPC_*``, ``REG_*``, ``RFC_*``, ``EV_*``) are
those of the package ``ulm_pkg`` and of the software header ``sw/ulm_regs.h``. ``NUM_SLOTS`` is 4096 in
the product and 256 in the layout build. L is the orbit length, n the nibble size exponent, N = 2^n the
number of orbits in a nibble and K the afterglow depth.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Core clock, 480 MHz. Every input is sampled on its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``bx_strobe``
     - in
     - 1
     - High for one cycle every twelve, in the first cycle of a bunch crossing.
   * - ``chip_id``
     - in
     - 5
     - Chip address for register access and the record header. Must be static.
   * - ``cmd_in``
     - in
     - 1
     - Serial command line, idle low, one bit per crossing.
   * - ``rdbk_out``
     - out
     - 1
     - Read-back data, one bit per crossing. Low when ``rdbk_oe`` is low.
   * - ``rdbk_oe``
     - out
     - 1
     - High while this chip drives the shared read-back line.
   * - ``port_hits[p]``
     - in
     - 8 x 128
     - Hit word of port p. Bit 8*ch + bin for channel 0..15 and bin 0..7 (bin 0 earliest).
   * - ``port_tag[p]``
     - in
     - 8 x 12
     - Bunch number of the data on port p, as counted by the digitizer.
   * - ``port_parity[p]``
     - in
     - 8 x 1
     - Even parity of port p over hits, tag and this bit.
   * - ``m_axis_tdata``
     - out
     - 32
     - Record word, undefined while ``m_axis_tvalid`` is low.
   * - ``m_axis_tvalid``
     - out
     - 1
     - Record word valid.
   * - ``m_axis_tready``
     - in
     - 1
     - Sink ready.
   * - ``m_axis_tlast``
     - out
     - 1
     - High with the CRC word, the last word of a record.

Every output comes from a flip-flop. No output depends combinationally on an input.

Clocking and sampling
---------------------

The block keeps a phase counter (0 to 11) locked to ``bx_strobe``. When it is locked, phase 0 is the
cycle in which ``bx_strobe`` is high. The first cycle of phase 0 is the crossing's sampling cycle:
``port_hits``, ``port_tag``, ``port_parity`` and ``cmd_in`` are sampled on the clock edge that ends
it, and nowhere else. The driver should hold these inputs stable for the whole crossing, from the
strobe cycle to the cycle before the next strobe, so the sampling point inside the crossing does not
matter. While a strobe shift is being relocked the block keeps sampling at its own phase 0, so one
command bit or port word can be sampled twice or lost in the crossings of the shift, as with any other
single fault.

``rdbk_out`` and ``rdbk_oe`` change only on the clock edge that ends a sampling cycle, so the value for
crossing X is present from the second cycle of X until the sampling cycle of X+1 included.

Strobe check and relock
~~~~~~~~~~~~~~~~~~~~~~~

The strobe is checked in every crossing. A crossing mismatches when the strobe is not high in its
phase-0 cycle or is high in any other cycle. The first mismatching crossing since the strobe was last
aligned raises one ``EV_STROBE`` when it lies in a run, and marks its nibble all invalid. Later
mismatches raise nothing until a strobe falls in phase 0 again outside a relock. While the mismatch
lasts the block keeps sampling at its own phase 0.

When two consecutive strobes fall in the same phase p (1 to 11), the counter relocks without losing
or repeating a crossing:

- When every strobe so far has had its crossing, the strobe is late. Phase 11 of the current crossing
  is held for p more cycles, so that one crossing lasts 12 + p cycles.
- When one strobe is still without its crossing, the strobe is early by 12 - p cycles. Phase 11 is
  skipped, giving crossings of 11 cycles, until the strobe falls in phase 0 again.
- The phase decides only where the count of strobes and crossings does not: p = 1 to 6 is late and
  p = 7 to 11 is early.

Every strobe period maps to exactly one crossing before, during and after a relock. A single missing
or stray strobe does not relock the counter. No mismatch is checked while phase 11 is held or skipped,
so a relock raises one ``EV_STROBE``, charged to the nibble of its first mismatch.

Reset
-----

Hardware reset
~~~~~~~~~~~~~~

``rst_n`` is synchronous and one low cycle is enough. From the cycle after the first low ``rst_n`` to
the cycle after it rises, every output except ``m_axis_tdata`` is low. No input is sampled while it is
low. In the cycle after it rises only ``bx_strobe`` is sampled, and a strobe there locks the phase
counter. The reset clears the registers to the values of the register tables, every counter, the
phase, bunch, orbit and nibble counters, the error maps, the stray mask and both record slots. It cuts
a record being sent, and the sink must discard the words it holds of that record.

The coefficient store is cleared in hardware once the reset ends. From the cycle after ``rst_n`` rises
it writes 0 to one word of all three copies per cycle, in address order. The store holds
``COEF_WORDS`` = ``NUM_SLOTS``/32 + 272 words (four templates of 64, 16 gain words and the filling
mask), 400 words at 4096 slots and 280 at 256, so the clear ends within ``NUM_SLOTS``/32 + 288 cycles
(416 at 4096 slots, 296 at 256). While ``rst_n`` is low the store writes 0 to word 0. While it runs,
STATUS bit 5 (``coef_init``) is high, the block is not idle, a coefficient read returns 0, and CFG
writes, a run enable and a self-test start are refused and counted as outside idle (see `Access
rules`_). In normal operation no register access
can meet the clear, because the decoder first needs 8 idle crossings and the shortest frame lasts 32
crossings.

The other RAMs and register arrays are not cleared. Their contents never reach control, a status bit, a
counter or a record before they are written after reset, because:

- The histogram and auxiliary words of a run are first written by its discard restart, which reads
  none of them.
- A port stays in error until its delay line is refilled, and no parity or tag check is made during the
  refill.
- A record slot's words, auxiliary words, header fields, integrals and map copy are written for its
  nibble before the afterglow unit or the sender reads them. The afterglow unit's class RAM is read
  only by the correction of the nibble whose readout wrote every word below L.
- The mu unit's input FIFO and event queue and the sender's FIFO are read only at entries written since
  reset, because their pointers are reset.
- The afterglow unit clears its history window, coefficient rings and pedestal sums at every job
  start, and the mu unit loads its working copy of the gains from the cleared store before a readout
  uses it.
- The remaining registers without reset are pipeline and working registers that are read only with a
  valid flag or state that the reset clears.

After ``rst_n`` rises the first strobe locks the phase counter. That strobe's crossing is not sampled.
The crossing of the next strobe is the first crossing after reset, with bunch 0 and orbit 0, and the run
is off. The first nibble started after a hardware reset is numbered 0.

Soft reset
~~~~~~~~~~

The soft reset is a fast command. It acts at the first orbit start after the command that does not lie
inside a restart orbit (see `Orbit and nibble`_). At that orbit start the processing path (histogram
pipelines, mu unit, afterglow unit, error maps, stray mask and strike counters, skip counter) returns
to its idle state, and a record slot that is not being sent is freed without being sent. The record
being sent goes out to its end. The command receiver, the read-back line, the registers, the counters
and the port receivers are not affected, and the bunch and orbit counters keep counting. If the run is
on, the nibble in progress is abandoned without a record and a new nibble starts with a discard restart
at that orbit start. A soft reset that waited for a restart orbit acts at the orbit start right after
it, while the last words of that readout can still be on their way to the mu unit. They are discarded
with the rest of the processing path, and their events are not counted.

A record counts as being sent when its first word is presented on ``m_axis_tvalid`` no later than the
eighth cycle (phase 7) of the orbit-start crossing where the soft reset acts. It goes out whole, with
the map handed over at its start, which the soft reset does not clear. Every other record held in a
slot is freed then and never sent, and no record of a slot freed this way starts later.

First crossing after each reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Port
     - After hardware reset
     - After soft reset
   * - ``port_*``
     - Sampled and written into the delay lines. Every port is in error (hits taken as zero) until it
       rejoins.
     - Sampled as usual. A port keeps its error state. The crossing is the first of the new nibble if
       the run is on.
   * - ``cmd_in``
     - Sampled. The decoder first needs 8 idle crossings, as after a flushed frame.
     - Sampled as usual. A frame in progress is completed.
   * - ``rdbk_out``, ``rdbk_oe``
     - Low. No read-back is pending.
     - A read-back in progress continues.
   * - AXI4-Stream
     - ``m_axis_tvalid`` low until the first record.
     - A record being sent continues without a gap.

Orbit and nibble
----------------

Bunch and orbit counters
~~~~~~~~~~~~~~~~~~~~~~~~

Once locked, the bunch and orbit counters run in every crossing whether or not a run is active. The
bunch counter counts 0 to L-1, and an orbit starts in the crossing with bunch 0, where the orbit
counter advances. A new orbit length applies at once: the counter wraps to 0 after the first crossing
whose bunch is at least min(L, ``NUM_SLOTS``) - 1. The wrap after the crossing in which the write's
last bit is sampled already uses the new L. An ECR sets the orbit number of the orbit start where it
acts to 0.

A nibble is N orbits, starting at an orbit start. The nibble number advances by one at every nibble
start: a nibble boundary, a nibble-start command, a scan step during a run (see `Scan mode`_), a run
start and a soft reset during a run. Outside a
run there are no nibbles and the nibble number stays. The nibble tag is the nibble number modulo 4.

The first orbit of every nibble is its restart orbit. In its crossings the histogram words of the
previous nibble are read out and restarted with the current crossing. After a run start, a nibble-start
command, a scan step or a soft reset the restart orbit is a discard restart, in which the old words are
overwritten and not read out. A nibble counts every crossing of its N orbits, restart orbit included, so
each group sees exactly N crossings per bunch.

Marked crossings
~~~~~~~~~~~~~~~~

A crossing C of a run is marked when a BCR adopted in it makes a jump (see `Bunch-counter reset`_) or
when it holds the first strobe mismatch since the strobe was last aligned (see `Strobe check and
relock`_). Its nibble is then all invalid. When C+1 is an orbit start, that orbit start never ends the
nibble and no command acts there. The nibble containing C goes on to the next orbit start, so it lasts
one orbit more than N for each such orbit start where it would have ended, and the next nibble opens
clean there. Inside a nibble such an orbit start counts as one of its N orbits. The orbit counter
advances as at any other orbit start. A nibble that ran one orbit long can show excluded words,
because a zero count of N + 1 fails the plausibility check.

Commands acting at an orbit start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ECR, soft reset, nibble start, run enable and run disable act at the first orbit start after the
command that does not begin a restart orbit or lie inside one, and that does not follow a marked
crossing (see `Marked crossings`_). A command that arrives during the last orbit of a nibble or during a
restart orbit therefore waits until the restart orbit has ended, and the readout of the previous nibble
always completes. A scan step pending at the end of a nibble is the one exception: it abandons
the ended nibble, so there is no readout to protect, and every pending command acts with it there (see
`Scan mode`_).

- Run enable starts a run and a new nibble with a discard restart. It also clears the stray mask and
  strike counters.
- Run disable stops the run. The nibble in progress is abandoned without a record. A nibble already
  read out is processed and sent as usual.
- Nibble start abandons the nibble in progress and starts a new one with a discard restart.
- The run state at each such orbit start follows the accepted run enable bit of CONTROL at that
  moment, so an enable and disable written between two orbit starts have no effect.

When several commands are pending at the same orbit start they act together. The nibble number
advances at most once, a run disable wins over a nibble start or soft reset (no nibble starts), and an
ECR applies in every case.

A nibble-start command, a scan step at an orbit start that is not a boundary, or a run start never
reopens a tag whose error map is still held. The map of a nibble is held from the end of the nibble
until its record starts, until the nibble is dropped (no free slot, or a processing fault), or until a
soft reset clears it. The pending commands are decided in the last cycle of the crossing before the
orbit start. When together they would open a nibble (nibble-start command, scan step or run enable)
whose tag is held, none of them acts at that orbit start, ECR and run disable included. They stay
pending and act together at the first later orbit start that meets the rules above with the tag
released. A run disable pending with a nibble start opens no nibble and does not wait. The nibble in
progress goes on meanwhile, so it lasts longer than N orbits, and it still ends at its boundary. A soft
reset frees the maps of every nibble whose record has not started, so pending commands that include a
soft reset never wait for a tag.

A held tag counts as released at an orbit start when the first word of its nibble's record is presented
on ``m_axis_tvalid`` no later than the ninth cycle (phase 8) of the orbit-start crossing. The map is
handed over ten cycles before that first word, so a record presented by phase 8 had its map handed over
by the last cycle of the crossing before, where the decision falls. A nibble
dropped for lack of a slot loses its claim inside its restart orbit, so its map is never held where a
command can act. A nibble boundary never waits. A map is released within three nibbles unless the sink
holds one record for longer than that, and a boundary that opens a held tag then merges the two maps
(see `Error map`_).

Scan mode
~~~~~~~~~

Bit 0 of ``SCAN_CONTROL`` selects the beam-separation scan mode. A scan moves the beams through a
series of separations, and the command source marks each move with a ``SCAN_STEP`` frame that carries
the absolute step number (see `Scan step`_). In scan mode ``NIBBLE_SIZE`` accepts n from 4 to 12, so a
step can be as short as 16 orbits, and every record carries the scan flag, the step number and the
step-uncertain bit of its nibble in header word 17.

An accepted ``SCAN_STEP`` is pending until it acts, and a later one replaces the step number of an
earlier one still pending. It acts at the first orbit start after its last bit that does not follow a
marked crossing, as a nibble start does, with these differences:

- At an orbit start that ends a nibble (a boundary) the step acts as well. The ended nibble is
  abandoned: it is not read out and gets no record, and its restart orbit becomes a discard restart
  that opens the new step's first nibble. Every other pending command acts together with the step at
  this orbit start. This orbit start never waits for a held tag, as no boundary does.
- A step that arrives inside a restart orbit finds no orbit start before that orbit ends, so the
  readout of the previous nibble completes. The step then abandons the running nibble at the next
  orbit start and opens a new one with a discard restart.
- At any other orbit start the step abandons the running nibble and opens a new one with a discard
  restart. It waits for a held tag as a nibble start does.
- Outside a run a step opens no nibble. It only sets the step number and is counted (see below).

The step number is 0 after hardware reset and is cleared when a run start or a soft reset acts. A step
acting at the same orbit start sets its own number instead. The nibble opened when a step acts takes
the frame's step number, and every later nibble takes the same number until the next step acts. So a
recorded nibble never holds crossings from both sides of a step's orbit start.

A frame flushed while scan mode is on (``RFC_CMD_OPCODE``, ``RFC_CMD_PARITY`` or ``RFC_CMD_RELEASE``)
may have been a lost step. Each count of these three counters in scan mode counts as a flushed frame,
the releases of a line that stays busy included. The sequencer then sets a sticky step-uncertain flag,
and during a run it raises ``EV_STEP_UNCERTAIN`` with the tag of the crossing in which the flushing bit
was sampled. Every nibble opened while the flag is set starts with its step-uncertain bit set. The flag
is cleared by the last bit of an accepted ``SCAN_STEP`` and while scan mode is off. A frame lost in the
idle guard after a flush was already covered by that flush.

With scan mode off a well-formed ``SCAN_STEP`` does nothing and is counted in ``RFC_STEP_IGNORED``. The
scan word of every record is then 0, and a step still pending when scan mode is switched off is
dropped. ``SCAN_STATUS`` gives the scan mode, the step number and, during a run, the running nibble's
step-uncertain bit, or outside a run the sticky flag.

A step that acts outside a run only sets the number that ``SCAN_STATUS`` shows, and the next run start
clears that number. Such a step is therefore counted in ``RFC_STEP_IGNORED`` too, once, at the orbit
start where it acts. A step acts outside a run when the run is stopped after that orbit start, which
covers these cases:

- the run stays stopped, whether the step acts alone or with an ECR, a nibble start or a soft reset
  (the soft reset then leaves the step its own number)
- a run disable acts with the step, also at a boundary where the step abandons the ended nibble

A step that acts with a run start or during a run opens a nibble with its number and is not counted.
A step replaced by a later one before it acts and a step dropped with scan mode are not counted
either.

Bunch-counter reset
~~~~~~~~~~~~~~~~~~~

A BCR whose last bit is sampled in crossing C is on time when the bunch of crossing C is
(``bc_offset`` - 1) mod L. Adopting it sets the bunch of crossing C+1 to ``bc_offset`` mod L. The
offset absorbs the command and digitizer latency, so that after the port delays the data's bunch
equals the local bunch.

Each BCR is classified against the nearest expected position. With d = (bunch of C - expected) mod L
folded into -L/2 < d <= L/2, the BCR is early for d < 0 and late for d > 0. An expected position with no
BCR is missing when its window closes, L/2 crossings after it. Each flag is charged to the nibble of the
expected position (``EV_BCR_EARLY``, ``EV_BCR_LATE``, ``EV_BCR_MISSING``). An early BCR that is adopted
is charged to the nibble of its own crossing, and so are the early BCRs still waiting for their expected
position when a BCR is adopted. An early or late BCR raises its event when its own crossing lies in a
run, a missing BCR when its expected position does.

The counters flywheel through a single anomaly. After an anomaly the next BCR is adopted whatever its
position, and it is classified like any other BCR, so an adopted BCR off its expected position also
raises ``EV_BCR_EARLY`` or ``EV_BCR_LATE``. An on-time BCR ends a pending adoption wherever it falls,
because adopting it would not move the count. An adoption that moves the count is a jump, which raises
``EV_BCR_JUMP`` and makes the nibble containing crossing C all invalid. A jump is never taken when
crossing C or crossing C+1 lies inside a restart orbit by the count before the adoption. Such a BCR is
classified but not adopted, and the first BCR after the restart orbit is adopted instead, so every
restart orbit sweeps bunches 0 to L-1 once. Outside a run the same rules apply but no
event is raised.

When ``bc_offset`` mod L is 0, the jump makes crossing C+1 an orbit start, which follows a marked
crossing (see `Marked crossings`_).

Command line
------------

The line is idle low and carries one bit per crossing, most significant bit first. The decoder follows
the structure of the previous generation's command decoder (The ATLAS TRT Electronics, section 2.4.4):
a table of valid codes, triplicated fast-command decoding, a surveillance counter and read-back with a
``101`` preamble.

Frames
~~~~~~

Every frame opens with an 8-bit opcode whose first bit is 1. A ready decoder starts a frame at the first
1 it samples. Frames may follow each other with no idle crossing between them.

======== ======= ============= =========================================
Opcode   Value   Frame length  Meaning
======== ======= ============= =========================================
BCR      0xC7    8             Bunch-counter reset
ECR      0xAD    8             Event (orbit) counter reset
SRESET   0xF8    8             Soft reset
NSTART   0xEE    8             Nibble start
WRITE    0xDB    64            Register write, 7 groups
READ     0x94    32            Register read, 3 groups
STEP     0xB3    32            Scan step, 3 groups
======== ======= ============= =========================================

Any two opcodes differ in at least 3 bits, and no opcode is seen by a ready decoder in a window that
one flipped bit shifts against a valid frame with idle around it. After the opcode, a write, read or
step carries groups of 8 bits,
each a 1 marker followed by 7 payload bits, so no frame holds more than 7 zeros in a row. The payload
bits, in order, are:

- write (49 bits): ``chip_id[4:0]``, ``addr[9:0]``, ``data[31:0]``, parity, one 0 pad
- read (21 bits): ``chip_id[4:0]``, ``addr[9:0]``, parity, five 0 pads
- step (21 bits): ``step[15:0]``, parity, four 0 pads

Parity is even: the parity bit equals the XOR of ``chip_id``, ``addr`` and, for a write, ``data``, or
for a step the XOR of ``step``. Fast commands and steps need no chip id and act in every chip. A write
or read acts only in the chip whose ``chip_id`` pin equals the frame's field. There is no broadcast id.

Errors, flush and idle guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder checks a frame bit by bit and flushes it at the first of these checks that fails:

- an opcode that is not in the table, at its eighth bit (``RFC_CMD_OPCODE``)
- a marker that is 0, at that bit (``RFC_CMD_PARITY``)
- a pad that is 1 or a wrong parity, at the frame's last bit (``RFC_CMD_PARITY``)
- a frame still open after its 171st bit, counted from its first, which only an upset can cause
  (``RFC_CMD_RELEASE``, after the release of The ATLAS TRT Electronics, section 2.4.4)

Every chip checks every frame and counts these errors. After a flush the decoder accepts nothing until
it has sampled ``IDLE_GUARD`` = 8 consecutive idle (0) crossings, counting from the crossing after the
flush. Because a frame never holds 8 zeros in a row, the guard always ends in a real idle gap. Every 1
sampled during the wait whose previous sample was 0 counts once in ``RFC_CMD_GUARD``. The decoder
leaves a hardware reset in this wait, with the sample before the first crossing taken as 0. A 1 in the
crossing after the eighth idle crossing starts a frame.

The surveillance count goes on through the idle guard. A line that stays busy is therefore released
again every 171 crossings, counted from the first bit of the flushed frame, and each release counts in
``RFC_CMD_RELEASE`` and restarts the guard.

Fast commands
~~~~~~~~~~~~~

A fast command acts when its eighth bit is sampled in crossing C. A BCR follows `Bunch-counter reset`_.
ECR, soft reset and nibble start act at an orbit start as given in `Commands acting at an orbit start`_.

Scan step
~~~~~~~~~

A step whose last bit is sampled in crossing S is accepted at that bit and acts as given in
`Scan mode`_. A step on the last crossing before an orbit start acts at that orbit start.

Register write
~~~~~~~~~~~~~~

A write whose last bit is sampled in crossing W is applied within 8 cycles of that sampling cycle, so
it is seen by every crossing from W+1 on. A write may be refused by the access rules of `Registers`_.

Register read and read-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read whose last bit is sampled in crossing E captures the register within 8 cycles of that sampling
cycle. The addressed chip drives ``1``, ``0``, ``1`` in crossings E+3 to E+5 and then data bits 31 down
to 0 in crossings E+6 to E+37, with ``rdbk_oe`` high in exactly these 35 crossings. A later write does
not change the bits being shifted out.

Every chip, whatever its chip id, counts the line busy in crossings E+1 to E+38 after a well-formed
read. A read whose read-back would start inside a busy window (E2 + 3 <= E + 38) is refused by every
chip and counted in ``RFC_READ_BUSY``. A refused read opens no busy window. Two reads must therefore be
at least 36 crossings apart, counted between their last bits. Write and fast-command frames may be sent
during a read-back.

Minimum orbit length
~~~~~~~~~~~~~~~~~~~~

A run cannot start with L below ``MIN_ORBIT`` = 80. An orbit of 80 crossings holds a BCR (8 bits), a
write frame (64 bits) and the 8-crossing idle guard. So when the command source leaves at least 8 idle
crossings in every orbit, one flipped bit costs at most the frame it hits and one BCR, and the decoder
finds its guard within the same orbit.

Port receiver
-------------

Each port is sampled once per crossing and written into its own delay line of 0 to 63 crossings
(``PORT_DELAY``). The word sampled in crossing X is checked and used in crossing X + delay. A delay of 0
bypasses the line.

- Parity is good when the XOR of all 141 bits (hits, tag and parity) is 0.
- The tag is good when it equals the local bunch of the crossing in which the word is used.
- Channel masks (``CHAN_MASK``, bit set = channel used) clear the hits of unused channels.

A port is in error after hardware reset and after a change of its delay. It leaves
error once both conditions hold: its delay line has been refilled (delay crossings written since the
change), and a crossing with bunch 0 has good parity and tag 0. It rejoins on that crossing, whose hits
are used. A parity or tag error puts a port in error at once, the failing crossing included. While a
port is in error its hits are taken as zero and its groups count that crossing as empty, so every
crossing still counts. No parity or tag check is made during a refill.

For every run crossing with a parity error on any port, one ``EV_PORT_PARITY`` is raised with the mask
of failing ports. Tag errors raise ``EV_PORT_TAG`` in the same way. Both are raised whether or not the
port is already in error. A port that was in error in any run crossing of a nibble is flagged for that
nibble, and its four groups are left out of the nibble's valid-group mask.

The group reducer checks each port's data again where it reads it (see `Accumulation path checks`_).
A port that fails there is treated exactly as a port with a parity error in that crossing: its hits are
taken as zero, it stays in error until it rejoins, and it is flagged for the nibble. The failure raises
an ``EV_PORT_PARITY`` of its own for that crossing, with the mask of the ports that failed in the
reducer, so a crossing with a parity error at the port and another in the reducer raises two events.

Group reducer
-------------

Each port has four groups. Group g = 4p + j of port p counts the channels of p selected by
``GROUP_MASK`` word g.

- A leading edge lies at bin k when bin k is set and the bin before it is clear. Before bin 0 comes
  bin 7 of the same port in the previous crossing, after masking and error forcing.
- Bin 7 of the previous crossing is taken as zero in the first crossing after hardware reset and in
  the first crossing of every nibble (restart orbit, bunch 0), so no nibble depends on the data of the
  one before.
- A channel counts once when any of its leading edges lies in the window [``le_first``,
  ``le_last``] of its port, both inclusive. The window is empty when ``le_first`` > ``le_last``.
- The group's hit count is the number of counting channels in the group (0 to 16). The crossing is
  empty for the group when the count is 0.

For the auxiliary histogram the reducer forms three more values per crossing from the same masked hits
and the same held bin 7. A port in error, or one that fails its check in the reducer, gives zero hits
and adds nothing to them.

- The first leading edge of a channel in a crossing is its lowest bin k with a leading edge at k.
  ``le_count[k]`` (k = 0 to 7, each 0 to 128) is the number of channels whose first leading edge lies at
  bin k, over the used channels of the ports selected by ``LE_SCAN_PORTS`` (bit p for port p). A channel
  without a leading edge adds nothing, so the eight counts add up to at most 128. The in-time window
  does not apply.
- ``coinc[j]`` (j = 0 to 3) is set when both groups of pair j (``COINC_PAIR0``, ``COINC_PAIR1``) have a
  hit count above 0 in the crossing, under their in-time windows. A pair that names one group twice
  gives that group's non-empty flag. ``GROUP_ENABLE`` does not apply.
- ``oot_count`` (0 to 128) is the number of channels, over all ports, with any leading edge in their
  port's out-of-time window [``oot_first``, ``oot_last``] (``OOT_WINDOW0``, ``OOT_WINDOW1``), both
  inclusive. The window is empty when ``oot_first`` > ``oot_last``, as after reset.

For the background counters the reducer gives ``oot[g]`` (0 to 16) for every group g = 4p + j: the
number of used channels of port p selected by ``GROUP_MASK`` word g with any leading edge in the
port's out-of-time window. A channel in several groups counts in each. ``GROUP_ENABLE`` does not apply,
and a port in error gives 0 for its four groups. Each ``oot[g]`` travels with one even-parity bit.

Histogram
---------

For every bunch and group the histogram holds a 13-bit zero count (crossings in which the group was
empty) and a 17-bit hit sum (sum of hit counts). Only run crossings count. The four groups of one
port and bunch form one word, protected by SECDED.

- In a normal crossing the word is read, a single-bit error is corrected (``EV_HIST_SBE``), the
  crossing's counts are added and the word is written back.
- In a crossing of a restart orbit the word is sent to the mu unit with its status and the crossing's
  counts alone are written.
- In a discard restart the counts alone are written and nothing is sent.
- A double-bit error in a normal crossing poisons the word (``EV_HIST_POISON``). Its zero counts
  become 8191 and its hit sums 131071, and they stay there because every addition saturates.
- A word whose crossing counts or old value fail their check in the read-modify-write is written with
  check bits that decode as a double-bit error (see `Accumulation path checks`_).

Each word read out has one of four statuses. An uncorrectable word read in a restart crossing has
status ECC_UNCORR, a word with any zero count equal to 8191 has ECC_POISON, a corrected word
ECC_CORR and any other ECC_OK. Each ECC_UNCORR or ECC_POISON word raises one ``EV_HIST_DBE`` and each
ECC_CORR word one ``EV_HIST_SBE``. The data of
an uncorrectable word is used as stored. Events of a readout carry the tag of the nibble being read.

Auxiliary histogram
-------------------

The auxiliary histogram runs while bit 0 (``aux``) of ``RECORD_SECTIONS`` is set. It keeps one word per
bunch with three fields, summed over the run crossings of the nibble:

- ``bin[k]``, k = 0 to 7, 20 bits: the sum of ``le_count[k]``;
- ``coinc[j]``, j = 0 to 3, 13 bits: the number of crossings with ``coinc[j]`` set;
- ``oot``, 20 bits: the sum of ``oot_count``.

A bin or out-of-time sum is at most 128 x 4097 < 2^20 and a coincidence count at most 4097 < 2^13, so
no field reaches its maximum in normal running. The word is 256 bits wide and holds three SECDED
codewords of the histogram's code (``ulm_aux_word_t`` in the package): bins 0 to 3 (80 data bits),
bins 4 to 7 (80) and the four coincidence counts with the out-of-time sum (72), each with 8 check
bits.

The word follows the rules of the histogram:

- In a normal crossing the word is read, a codeword with one error is corrected (``EV_AUX_SBE``, one per
  word), the crossing's values are added and the word is written back. Every addition saturates at the
  field's maximum.
- In a crossing of a restart orbit the word goes to the formatter as read, and the crossing's values
  alone are written.
- In a discard restart the values alone are written and nothing is sent.
- A codeword that is uncorrectable in a normal crossing poisons the word: every field is set to its
  maximum and written with valid check bits. This raises no event in that crossing.
- A word whose crossing values or old value fail their check in the read-modify-write is written with
  check bits 0 and 1 of each of its three codewords flipped, so that its next read finds them
  uncorrectable (see `Accumulation path checks`_).

The status of a word read out is ECC_UNCORR when a codeword is uncorrectable, else ECC_POISON when any
field, after correction, is at its maximum, else ECC_CORR when a codeword was corrected, else ECC_OK. A
word with status ECC_UNCORR or ECC_POISON raises one ``EV_AUX_DBE``, a word with ECC_CORR one
``EV_AUX_SBE``. The error map counts them in ``aux_dbe`` and ``aux_sbe`` and keeps the bunch of the
first ``EV_AUX_DBE`` in ``aux_first``. Events of a readout carry the tag of the nibble being read, and
``EV_AUX_SBE`` of a normal crossing the tag of that crossing, so every event concerns the nibble whose
counts the word holds.

While the section is off the unit makes no RAM access, raises no event and sends no word. The word of a
bunch is first written in the discard restart of a run, so the section can be switched on between
runs.

Background counters
-------------------

The background counters run while bit 1 (``bkg``) of ``RECORD_SECTIONS`` is set. For every group g they
sum ``oot[g]`` over the run crossings of a nibble into a 32-bit sum (at most 16 x 4096 x 4097 < 2^32).
There are two banks of 32 sums, and the crossings of a nibble go to the bank given by bit 0 of their
tag, so counts follow the tag of their crossing as the histogram's do.

- The first crossing of a nibble is the first run crossing after hardware reset, or a run crossing
  whose tag differs from that of the run crossing before it. The unit follows the tags of run crossings
  whether or not the section is on, so a bank is never continued from an earlier run. The first
  crossing writes its counts alone into its bank, and every later crossing of the nibble adds its
  counts.
- In the 32 crossings after a nibble's first crossing the other bank is handed over, one sum per
  crossing, group 0 first. Each sum goes to the formatter with its parity and the tag of the ended
  nibble (the tag of the last crossing before the new nibble), and is then cleared.
- When the first crossing is part of a discard restart, the other bank belongs to an abandoned nibble.
  It is cleared in the same 32 crossings and nothing is sent.
- Crossings still in the pipeline when a soft reset acts belong to an abandoned nibble and are dropped
  until the discard restart arrives.

The shortest orbit has 80 crossings, so a hand-over always ends inside its restart orbit, before a scan
step or soft reset can reopen the bank one orbit later.

Each sum keeps one even-parity bit, checked when the sum is read for an addition or a hand-over.

- A sum or a crossing count that fails its check in an addition makes the sum ``BKG_POISON``
  (0xFFFFFFFF, which no sum reaches), written with good parity. Further additions leave it there.
  The failure raises one ``EV_PARITY`` of unit ``UNIT_BKG`` (field 1, index of the lowest failing
  group) with the tag of the crossing.
- A sum that fails its check at hand-over is sent as ``BKG_POISON`` and raises one ``EV_PARITY`` (field
  2, index of the group) with the tag of the ended nibble.

The struck nibble's map therefore has its ``parity`` bit set and the sum reads ``BKG_POISON`` in its
record. The bank is cleared at hand-over, so the next nibble is exact. The unit's control (hand-over
state, last tag, soft-reset drop flag, pipeline valid and tag, event register) is held in three
copies, voted and written back every cycle, so one flipped bit in it changes nothing.

While the section is off the unit takes no crossing, hands over nothing and raises no event.

Mu unit
-------

With N0 the zero count, hs the hit sum and n the nibble size, every group of every bunch of a read-out
nibble yields a pile-up value. All shifts are arithmetic on non-negative integers unless stated.

Logarithm
~~~~~~~~~

For N0 >= 1:

- e = floor(log2 N0), M = N0 << (12 - e) (13 bits with the top bit set), i = M[11:4], f = M[3:0]
- T[i] = round(65536 ln(1 + i/256)) for i = 0 to 256, so T[0] = 0 and T[256] = 45426 (``LN2_Q16``)
- Lq = e * 45426 + T[i] + (((T[i+1] - T[i]) * f + 8) >> 4)
- d = n * 45426 - Lq, taken as 0 when negative
- mu = (d + 8) >> 4, unsigned Q4.12.

For N0 = 0, mu = 0xFFFF. N0 > N only occurs in implausible words. The log is within 2 LSB of
ln N - ln N0 for every N0 from 1 to N and every n from 4 to 12, and mu never rises as N0 grows.

Gain
~~~~

Each group has a gain in unsigned Q2.14 (16384 = 1.0). The gained value is mu_g = 0xFFFF for N0 = 0,
and min(0xFFFF, (mu * gain + 8192) >> 14) otherwise.

Plausibility and exclusion
~~~~~~~~~~~~~~~~~~~~~~~~~~

A word is excluded when its status is ECC_UNCORR or ECC_POISON, or when any of its four groups fails
N0 <= N and (N - N0) <= hs <= 16 (N - N0). Each excluded word raises one ``EV_EXCLUDED``.

Averaging
~~~~~~~~~

A group is nibble-valid when it is enabled (``GROUP_ENABLE``), not stray-masked, its port is not
flagged in the nibble, and the nibble is not all invalid. The nibble-valid groups form the header's
valid-group mask.

For bunch b a group is used when it is nibble-valid, its word is not excluded and N0 != 0. With c the
number of used groups:

- raw[b] = 0 when c = 0
- otherwise raw[b] = min(0xFFFF, (S * R[c] + 32768) >> 16), with S the sum of mu_g over the used
  groups and R[c] = round(65536 / c) for c = 1 to 32.

The bunch is untrusted when some nibble-valid group was left out (excluded word or N0 = 0). A group of
an excluded word counts as left out for the exclusion, not for N0 = 0. A bunch with at least one
nibble-valid group left out for N0 = 0 raises one ``EV_SATURATED``, so the map's ``saturated`` field
counts bunches.

Template classes
~~~~~~~~~~~~~~~~

Every group selects one of four afterglow templates, t = 0 to 3, in ``TEMPLATE_SELECT0`` and
``TEMPLATE_SELECT1``. The mu unit copies both registers when a readout starts and uses the copy for
the whole readout. For bunch b the used groups are split by their template into four classes, and
class t gives:

- n_t[b], the number of used groups that select t, so that n_0 + n_1 + n_2 + n_3 = c
- A_t[b] = min(0xFFFF, (S_t * R[n_t] + 32768) >> 16), with S_t the sum of mu_g over those groups and R
  the table above, when n_t[b] > 0
- A_t[b] = raw[b] when n_t[b] = 0.

A class without a used group at a bunch thus gives its series the bunch's best estimate rather than
a false zero, and its n_t[b] = 0 keeps it out of the combination (see `Afterglow and pedestal`_).
With every group on template 0 (the reset value), n_0[b] = c and A_0[b] = raw[b] at every bunch. The
raw value and the untrusted flag of a bunch do not depend on the selection.

The class values of each bunch are written into the afterglow unit's class RAM beside the bunch's
slot word. A nibble dropped for lack of a slot writes no class values.

Integrals
~~~~~~~~~

For every group g, over the bunches b < L whose word is not excluded, whatever the group's validity:

- mu integral = sum of mu_g[b] (N0 = 0 adds 0xFFFF)
- hit integral = sum of hs[b].

Both are 32 bits and cannot overflow.

Stray masking
~~~~~~~~~~~~~

At the end of each readout, including one whose nibble is dropped for lack of a slot, the stray mask
is updated. A group is clean when it is enabled, its port is not flagged, no word of its port was
excluded in this nibble and the nibble is not all invalid. With c_clean clean groups and
M = ``strikes``:

- Nothing is updated when c_clean < max(1, ``min_clean``).
- The median is the ((c_clean - 1) >> 1)-th smallest mu integral of the clean groups (counting from 0).
- A clean group is in band when abs(I - median) <= (median * ``frac``) >> 8.
- An unmasked clean group out of band adds one to its strike count s. When s reaches M the group is
  masked and s returns to 0. In band, s returns to 0.
- A masked clean group in band adds one to s. When s reaches M the group is unmasked and s returns to
  0. Out of band, s returns to 0.
- A group that is not clean keeps s and its mask bit. M = 0 disables masking and keeps every mask bit 0.

The new mask applies from the next readout. Hardware reset, soft reset and run start clear the mask
and the strike counts.

Afterglow and pedestal
----------------------

The block holds four afterglow templates h_t[k], t = 0 to 3, with coefficients k = 1 to K in unsigned
Q0.16. K = ``AFTERGLOW_K`` is the same for every template. The correction is linear, so we correct per
template class rather than per group: one series per template runs over the class values A_t of
`Template classes`_. The four series run in lock step, Q = 1 + ceil(K / L) passes over the orbit,
steps s = 0 to Q*L - 1:

- y_t[s] = sat20(A_t[s mod L] - ((acc_t + 32768) >>> 16)), with acc_t = sum over k = 1 to min(K, s)
  of h_t[k] * y_t[s-k]
- y_t is signed Q7.12 in 20 bits, sat20 clamps to [-2^19, 2^19 - 1] and >>> is an arithmetic shift
- C_t[b] = sat16((y_t[(Q-1)L + b] + 1) >>> 1), signed Q4.11, with sat16 clamping to
  [-32768, 32767].

The corrected value of bunch b combines the series by the class sizes of the bunch. With
N = n_0[b] + n_1[b] + n_2[b] + n_3[b]:

- mu_c'[b] = C_0[b] when N = 0
- mu_c'[b] = C_t[b] when class t is the only one with n_t[b] > 0
- otherwise mu_c'[b] = sat16((S * R[min(N, 32)] + 32768) >>> 16), with S the signed sum over t of
  n_t[b] * C_t[b] and R the reciprocal table of `Averaging`_.

The last shift is arithmetic too, so the weighted mean is rounded half up. N can exceed 32 only in a
class word with an uncorrectable error.

The mu unit takes the template selection when a nibble's readout starts, and the afterglow unit reads
the four templates from the coefficient store when the nibble's correction starts. Each keeps its copy
for the whole nibble, so a write of the selection or of a template acts from the next nibble that
reaches that point (see `Access rules`_).

With every group on template 0, as after reset, A_0[b] = raw[b] and mu_c'[b] = C_0[b] at every bunch,
and series 0 is the recursion of the block with a single template. The records are then bit for bit
those of that block. The templates change neither the record's layout nor its version.

The pedestal uses the bunches marked empty in the filling mask (bit 0). With C empty bunches below L and
S the sum of their mu_c', pedestal = 0 when C = 0, and otherwise
sign(S) * floor((2 abs(S) + C) / (2C)), the mean rounded half away from zero. The value sent is
corrected[b] = sat16(mu_c'[b] - pedestal), signed Q4.11.

Class RAM
~~~~~~~~~

The class values of a nibble wait for its correction in the class RAM beside the afterglow unit, one
word per bunch with n_0 to n_3 (6 bits each) and A_0 to A_3 (16 bits each), 88 data bits, and 8 SECDED
check bits. The mu unit writes the word of each bunch in the readout, and the afterglow unit reads the
word of a step's bunch once in every step of every pass. There is only one class RAM. A nibble's
readout starts at least 16 orbits after the one before, and the correction of that one has ended by
then. The tightest case is n = 4, L = 80 and K = 128, where the passes take 3 x 80 x 32 = 7,680 cycles
of a 15,360-cycle nibble.

- The RAM keeps the tag of the nibble that wrote it, taken when that nibble claims its slot. A
  correction whose tag differs from it faults the afterglow unit (``EV_ILLEGAL``).
- A readout that starts while a correction still runs ends that correction as a processing fault of
  the correction's nibble (``EV_ILLEGAL``, see `Processing faults and recovery`_), so a job never
  reads the values of another nibble. This does not happen in normal operation, where a correction
  always ends first.
- A nibble dropped for lack of a slot writes nothing, and a faulted or stopped mu unit writes
  nothing either.
- A soft reset or reinit drops a class RAM read in flight, so the next job starts with no stale read.
- A word with a single-bit error is corrected and raises ``EV_SLOT_SBE`` with a = bunch. The RAM is
  not written back, so the event comes at every read, once in each pass.
- A word with a double-bit error raises ``EV_SLOT_DBE`` with a = bunch at every read, and its values
  are used as decoded. The bunch is written untrusted in the last pass, and with K of 1 or more the
  recursion carries the error to later bunches, as the map's ``slot_dbe`` rule says (see
  `Error map`_).

Record
------

One record is sent per read-out nibble that found a free slot. Records are of version 2. A record has
L + ceil(L/32) + 85 words (4309 at L = 4096, 349 at L = 256), 8L more with the auxiliary section and 32
more with the background section (37,109 at L = 4096 and 2429 at L = 256 with both), sent in this
order.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Word
     - Content
   * - 0
     - Format: ``{0xA7[31:24], version 2 [23:20], 0[19:17], chip_id[16:12], 0[11:2], bkg[1],
       aux[0]}``. The ``aux`` and ``bkg`` bits announce the auxiliary and background sections. They
       are bits 0 and 1 of ``RECORD_SECTIONS`` when the nibble's readout started.
   * - 1
     - Nibble number.
   * - 2
     - First orbit: orbit number of the nibble's restart orbit.
   * - 3
     - Geometry: ``{K[31:24], 0[23:20], n[19:16], 0[15:13], L[12:0]}``.
   * - 4
     - Valid-group mask, bit g for group g.
   * - 5
     - Skip count.
   * - 6
     - Pedestal, signed Q4.11 sign-extended to 32 bits.
   * - 7 to 16
     - Error map, see below.
   * - 17
     - Scan word: ``{scan[31], step_uncertain[30], 0[29:16], step[15:0]}`` of the nibble, 0 when the
       nibble opened with scan mode off. See `Scan mode`_ and `Error map`_.
   * - 18 to 17 + L
     - Bunch word b: ``{corrected[31:16], raw[15:0]}``.
   * - next ceil(L/32)
     - Untrusted bitmap: bunch b is bit b mod 32 of word b/32. Bits at L and above are 0.
   * - next 64
     - Integrals: mu integral of group g, then hit integral of group g, for g = 0 to 31.
   * - next 8L
     - Auxiliary section, only when ``aux`` is set: eight words per bunch b = 0 to L-1, see
       `Auxiliary section`_.
   * - next 32
     - Background section, only when ``bkg`` is set: the out-of-time sum of group g, for g = 0 to 31
       (see `Background counters`_).
   * - next
     - Trailer 0: ``{slot DBE count[31:16], slot SBE count[15:0]}`` of the bunch words read while
       sending, saturating.
   * - next
     - Trailer 1: ``{valid[31], header_parity[30], integral_parity[29], bkg_parity[28], 0[27:12],
       bunch[11:0]}``. ``header_parity`` is set when a header field of the slot or a word of its map
       copy failed its parity check between the record's start and this word, ``integral_parity`` when
       an integral failed its check, and ``bkg_parity`` when a background sum held in the slot failed
       its check. The other fields describe the first bunch word with a double-bit
       error read while sending.
   * - last
     - CRC-32, with ``m_axis_tlast``.

The skip count is the number of nibbles dropped since the previous whole record's nibble, for lack of a
free slot, by a processing fault or by a cut record. It is copied into the header when a nibble claims a
slot and then cleared, saturates at 2^32 - 1, and is cleared by hardware and soft reset. When a nibble
that holds a slot is dropped or its record is cut, the skip count of its header comes back into the
counter with one more for the nibble itself, because the sink never sees that header. A nibble lost less
than eight cycles before a claim can be counted in the following record. Nibbles abandoned by run
disable, nibble start, scan step or soft reset are not counted. Their numbers are simply missing.

Auxiliary section
~~~~~~~~~~~~~~~~~

The eight words of bunch b give its auxiliary word as read in the bunch's restart crossing:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 0 to 4
     - The eight bins as one 160-bit value, bin k in bits 20k + 19 to 20k. Word i holds bits 32i + 31 to
       32i.
   * - 5
     - ``{0[31:29], coinc[1][28:16], 0[15:13], coinc[0][12:0]}``.
   * - 6
     - ``{0[31:29], coinc[3][28:16], 0[15:13], coinc[2][12:0]}``.
   * - 7
     - ``{status[31:30], 0[29:20], oot[19:0]}``, status coded as ``ulm_ecc_e`` (0 OK, 1 CORR, 2 UNCORR,
       3 POISON).

Each record slot keeps the three codewords of every bunch as the auxiliary histogram read them, check
bits included, in an auxiliary RAM of its own. The sender decodes them again when it sends the section:
it corrects a codeword with one error, sends an uncorrectable one as stored, and gives the status by
the rules of `Auxiliary histogram`_ from what it decoded. A slot RAM error while the record waits
therefore shows in the status as well, and it raises no event and is not counted in trailer 0. When
the read of a bunch's codewords did not return, its eight words are sent as the sender holds them with
status ECC_UNCORR (see `Formatter and error manager faults`_).

Error map
~~~~~~~~~

Words 7 to 16 carry the error map of the nibble (``ulm_map_t`` in the package). Counts saturate.
"First" means lowest bunch, then lowest port.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Word
     - Bits
     - Field
   * - 7
     - 31:24
     - ``port_flags``: port had a parity or tag error in a run crossing of the nibble.
   * - 7
     - 23:16
     - ``port_tag_flags``: port had a tag error.
   * - 7
     - 15 to 12
     - ``bcr_early``, ``bcr_late``, ``bcr_missing``, ``bcr_jump``.
   * - 7
     - 11
     - ``strobe``: strobe mismatch.
   * - 7
     - 10
     - ``all_invalid``: a jump or strobe mismatch made every group invalid.
   * - 7
     - 9
     - ``timeout``: ``EV_TIMEOUT`` or ``EV_ILLEGAL`` was raised with the nibble's tag.
   * - 7
     - 8
     - ``parity``: ``EV_PARITY`` was raised with the nibble's tag, or a word of this map failed its
       parity check at hand-over (see `Fault handling`_).
   * - 7
     - 7:0
     - ``bcr_count``: early, late and missing BCR events, saturating at 255.
   * - 8
     - 31:0
     - ``jump_pos``: ``{orbit index in the nibble[31:12], bunch[11:0]}`` of the first jump or strobe
       mismatch, 0 when neither occurred.
   * - 9
     - 31:16, 15:0
     - ``hist_dbe`` (``EV_HIST_DBE``), ``hist_sbe`` (``EV_HIST_SBE``).
   * - 10
     - 31:0
     - ``hist_first``: ``{valid[31], 0[30:16], port[15:13], 0[12], bunch[11:0]}`` of the first
       ``EV_HIST_DBE``.
   * - 11
     - 31:16, 15:0
     - ``saturated`` (``EV_SATURATED``), ``excluded`` (``EV_EXCLUDED``).
   * - 12
     - 31:0
     - ``excl_first``: same layout as word 10, first excluded word.
   * - 13
     - 31:16, 15:0
     - ``slot_dbe``, ``slot_sbe``: slot and class RAM errors seen during correction.
   * - 14
     - 31
     - ``first_slot_dbe_valid``.
   * - 14
     - 30:24
     - Reserved, 0.
   * - 14
     - 23:16
     - ``coef_events``: coefficient loads with a disagreeing copy (``EV_COEF_LOAD``), saturating.
   * - 14
     - 15:13
     - Spare, 0.
   * - 14
     - 12
     - ``ag_parity``: ``EV_PARITY`` of unit ``UNIT_AG`` with a field other than ``AG_FIELD_SERIES``
       was raised with the nibble's tag.
   * - 14
     - 11:0
     - ``first_slot_dbe_bunch``.
   * - 15
     - 31:16, 15:0
     - ``aux_dbe`` (``EV_AUX_DBE``), ``aux_sbe`` (``EV_AUX_SBE``).
   * - 16
     - 31:0
     - ``aux_first``: ``{valid[31], 0[30:12], bunch[11:0]}`` of the first ``EV_AUX_DBE``.

The map is handed over when the nibble's record starts, so events that the formatter raises while
sending reach the counters only. The record's trailer shows them.

A nibble boundary that opens a tag whose map is still held (see `Commands acting at an orbit start`_)
does not clear the map. The map keeps the held nibble's number and first orbit and adds the events of
the new nibble. When the held map is released, by its record's start or by a drop, it goes on as the map
of the new nibble, with that nibble's number and first orbit and every event gathered so far. The held
nibble's record therefore carries the events of the new nibble up to the record's start, and the new
nibble's record carries every event of both. The opening counts as a reopening when the held record's
first word is presented on ``m_axis_tvalid`` after the eleventh cycle (phase 10) of the orbit-start
crossing where the boundary falls. When a tag is reopened more than once while held, the last opening
gives the number and first orbit.

The scan word travels in the map as word 17. ``EV_SCAN_OPEN`` at the opening of a nibble in scan mode
sets it, and ``EV_STEP_UNCERTAIN`` sets its bit 30. At a reopening the scan word of the new nibble is
stored with its number and first orbit and taken at the release, with bit 30 set when the map's bit 30
was set by then.

A port still waiting to rejoin after an earlier error raises no new event, so it shows only in the
valid-group mask. A double-bit error in a slot word or a class RAM word read during correction sets
the untrusted bit of that bunch. A slot word error touches that bunch only, because the recursion
takes its inputs from the class RAM, but a class RAM error is carried by the recursion to later
bunches. The map does not tell the two apart, so a reader must treat every corrected value of a
record with ``slot_dbe`` != 0 as untrusted.

CRC
~~~

The CRC-32 is that of IEEE 802.3 (polynomial 0x04C11DB7, reflected, initial value 0xFFFFFFFF, final
XOR 0xFFFFFFFF). It covers words 0 to trailer 1, each word taken as four bytes, least significant byte
first. The CRC of the ASCII bytes ``123456789`` is 0xCBF43926.

AXI4-Stream output
------------------

- ``m_axis_tdata`` and ``m_axis_tvalid`` hold until the word is accepted with ``m_axis_tready``.
- ``m_axis_tvalid`` never depends combinationally on ``m_axis_tready``.
- While ``m_axis_tready`` stays high a record leaves at one word per cycle with no gap.
- ``m_axis_tlast`` is high with the CRC word only. Records leave in increasing nibble order.
- Only the hardware reset cuts a record. A soft reset, run disable or nibble start never does.

The sink may stall up to 90% of cycles without a nibble being dropped. With K = 128, L = 4096, every
section on and a sink that is always ready, the CRC word of a nibble's record leaves within 400,000
cycles of the end of the nibble's last crossing.

Record slots
~~~~~~~~~~~~

There are two record slots. A nibble claims the lowest-numbered free slot when its readout starts. With
no free slot the nibble is dropped whole (the derandomizer rule of The ATLAS TRT Electronics, section
2.4.2): its words, auxiliary words included, are still read out and restarted and the stray mask is
still updated, but nothing is sent and the skip count grows by one.

The claim falls in the first crossing of the readout, after the ``reinit`` pulse of a pending recovery
(one cycle after the first crossing of the restart orbit, see `Processing faults and recovery`_), which
frees every slot in FILL or CORRECT, and before the first readout word of either path is written into a
slot. Outside a strobe relock that is 14 cycles after the sampling cycle of the restart orbit's first
crossing, and a CRC word accepted in an earlier cycle leaves its slot free for the claim. The auxiliary
words of the nibble are written into the slot it claimed, one per restart crossing, while the slot is in
FILL or CORRECT. The slot's sections are those of ``RECORD_SECTIONS`` at the claim.

A claim sets the slot's 32 background sums to ``BKG_POISON`` with good parity. Each sum handed over by
the background counters with the slot's tag while the slot is in FILL or CORRECT replaces the sum of
its group, with the parity it came with, so a sum that never arrived is sent as ``BKG_POISON``. A slot
becomes free for a claim in the cycle after its CRC word is
accepted, or two cycles after it when a sender fault was raised during the record (see
`Processing faults and recovery`_).

Fault handling
--------------

The block is built to survive one flipped bit in any flip-flop or RAM word, one flipped bit on the
command line, one port crossing with bad data, tag or parity, one misplaced or missing BCR and one
strobe slip. The target is that only the struck nibble's affected groups or words are flagged and the
next nibble is exact. The few registers that fall short of it are listed in `Remaining exposures`_.

Working-state parity
~~~~~~~~~~~~~~~~~~~~

State that lives for a nibble carries one even-parity bit per word, checked at every read. A failure
raises ``EV_PARITY`` in the struck nibble's map (``parity`` bit of word 7) and marks exactly the results
that used the word:

- An integral of the mu unit or of a record slot that failed parity is sent as 0xFFFFFFFF
  (``INT_POISON``), a value that no sum can reach, and its group is not clean for the stray mask.
- A gain of the mu unit's working copy that failed parity makes untrusted every bunch that read it
  and poisons both integrals of its group (see `Mu unit faults`_).
- A parity failure inside one afterglow series (its coefficients, history window, pipeline or sum)
  marks untrusted the bunches whose corrected value took that series (see `Afterglow unit faults`_).
  A failure in the filling mask, pedestal or result words, or a marked empty bunch that enters the
  pedestal, sets ``ag_parity`` (word 14 bit 12).
  As with ``slot_dbe``, a reader must then treat every corrected value of the record as untrusted. The
  raw values stay trusted.
- With K = 0 the corrected value of bunch b is computed from the class values of b and the pedestal,
  and the pedestal from the corrected values of the bunches marked empty in the filling mask. The
  class values come from the same group values as raw[b]. A reader must then treat the corrected
  value of an untrusted bunch as untrusted, and every corrected value and the pedestal as untrusted
  when an empty bunch is untrusted.
- With K >= 1 the correction feeds back its own results over Q passes around the orbit (see
  `Afterglow and pedestal`_), so every corrected value and the pedestal depend on every class value of
  the orbit. The effect of one class value falls off with distance, but it can reach well beyond K
  bunches and it has no bound that the record lets a reader compute. A reader must therefore treat
  every corrected value and the pedestal as untrusted when any bunch of the record is untrusted. The
  raw values of the trusted bunches stay trusted.
- A record slot keeps a parity bit on each header field (skip count, geometry, valid-group mask,
  pedestal), on each word of the map copy taken at the record's start (nibble, first orbit, words 7
  to 16), on each of its 64 integrals and on each 32-bit word of its untrusted bitmap. They are checked
  while the record is sent. A header field or map word that fails is sent as stored and sets
  ``header_parity`` in trailer 1, so the reader must then treat the header and every corrected value as
  untrusted. A map copy whose nibble number modulo 4 differs from the slot's tag counts as a failing
  map word, which catches an upset in the tag of the map request. A failing integral is sent as
  ``INT_POISON`` and sets ``integral_parity``. A failing bitmap word is sent as all ones below L, so
  its 32 bunches are untrusted.
- A record slot keeps each background sum with its parity bit, checked when the sum is sent. A
  failing sum is sent as ``BKG_POISON`` and sets ``bkg_parity`` in trailer 1, with one ``EV_PARITY``
  (field 6) per failing sum.
- The skip counter keeps a parity bit that travels with the count into the header, so an upset in the
  counter shows as ``header_parity`` in the record that reports it.
- Each word of an error map in the error manager keeps a parity bit, formed from the value written
  into the word. The map is rewritten in every cycle, and a word that failed its check keeps failing
  until the map is cleared or opened. The register that holds a map's decoded events for one cycle
  keeps one parity bit too, and a failure there counts as a failure of word 7 of that map. At
  hand-over a failing word is sent as stored, the map's ``parity`` bit is set and one ``EV_PARITY`` of
  unit ``UNIT_EM`` is counted.

The formatter and the error manager give these fields in ``EV_PARITY``
(``a = {unit[31:28], field[27:24], index[23:0]}``):

========= ===== ================ ===========================================================
Unit      Field Word             Index
========= ===== ================ ===========================================================
UNIT_FMT  1     header field     slot number
UNIT_FMT  2     integral         integral number (2g mu, 2g + 1 hit)
UNIT_FMT  3     untrusted word   bitmap word number
UNIT_FMT  4     sender counter   slot number
UNIT_FMT  5     record word      slot number
UNIT_FMT  6     background sum   group number
UNIT_EM   1     map word         record word number of the lowest failing word (1, 2, 7 to 16)
========= ===== ================ ===========================================================

A header failure raises one event per record, however many fields fail. ``EV_TIMEOUT`` and
``EV_ILLEGAL`` carry the unit in ``a`` (``a = unit``).

Processing faults and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every state machine of the processing path (mu unit, afterglow unit, record slots and sender) detects
unreachable encodings and impossible combinations, and every processing unit has a progress bound,
given with the unit below. A unit that finds either stops writing any slot and raises ``fault`` on its
recovery line (``ulm_rcv_if``) with ``timeout`` and the tag of the nibble in processing. It holds them
until the error manager's ``reinit`` pulse and drops ``fault`` in the cycle after it.

- The error manager counts one ``EV_TIMEOUT`` or ``EV_ILLEGAL`` for each rising ``fault`` and sets the
  ``timeout`` bit of the map of that tag. It then holds a recovery-pending flag, triplicated with
  refresh. A ``fault`` that rises while the flag is set is neither counted nor mapped. Such a fault
  is usually a unit starved by the first one (the afterglow unit waiting on a faulted slot), and the
  reinit clears it with the others, so one upset counts one event.
- With recovery pending, ``reinit`` pulses once, to the mu unit, the afterglow unit and the formatter, in
  the cycle after the first crossing of a restart orbit (the crossing whose context has ``restart`` set
  after one without it). That crossing opens the readout of the new nibble, and the readout's first word
  reaches the mu unit later, so the readout finds the units idle and the dropped nibble's slot free.
  Outside a run the pulse comes after the next crossing with bunch 0, and a soft reset also ends a
  pending recovery, so a run that stops never leaves a unit waiting.
- While a recovery is pending, the formatter's progress bound is paused. It still starts correction
  jobs unless it holds a fault itself, so a nibble that waits in CORRECT behind a mu fault is still
  corrected and sent. The accumulation path keeps counting throughout, so the next nibble's record is
  exact.
- At ``reinit`` the formatter frees every slot in FILL or CORRECT, and every slot in SEND or with an
  unreachable state code that the sender does not own. Such a nibble is dropped and counted in the
  skip count (see `Record`_). A READY slot and a record being sent are kept and go out as usual. A
  correction still running at that boundary is dropped too, which only happens to a correction that
  has not ended within the nibble after its readout.
- The stray mask and strike counts are updated at the end of a readout unless the mu unit faulted
  during that readout, in which case they keep their values.
- A fault of the sender itself (an unreachable sender or send-control state, a sender counter that
  fails parity, or the slot being sent found in a state other than SEND) ends the record being sent at
  once. The words still inside the formatter are dropped, and after the word on the stream is accepted
  the sender adds one word with ``m_axis_tlast`` high that holds the CRC-32 over the words of the record
  that the sink has accepted. It then frees the slot and counts the nibble in the skip count. The sink
  sees a record shorter than its length that ends in a correct CRC, and must discard it
  by its length. A fault raised while the record's own CRC word waits on the stream lets the record end
  whole and counts nothing. The formatter raises ``EV_ILLEGAL`` (unreachable state) or ``EV_PARITY``
  (field 4) with the record's tag. The sender needs no reinit.
- A fault found while no nibble is in processing drops nothing and only counts the event.

Mu unit faults
~~~~~~~~~~~~~~

The mu unit protects its state as follows. The few registers left unprotected are listed under
exposures below.

.. list-table::
   :header-rows: 1
   :widths: 42 22 36

   * - State
     - Protection
     - On a failure
   * - Gain working copy, one word per group
     - even parity per gain
     - bunch untrusted, group poisoned
   * - Mu and hit integral of each group, each kept as a low part with its pending carry and a
       high part
     - even parity per part
     - integral poisoned
   * - Stray update working words: clean set with its count, rank of each group, median, the
       fraction copy of each median half, in-band flags
     - even parity per word
     - stray update skipped
   * - Stray select and compare stages (selected integrals, their clean flags, compare results)
     - sum of the clean groups' ranks
     - stray update skipped
   * - Stray products, partial sums, limit and band bounds with their carry and borrow, and the
       copies of the bounds read by their check
     - residue of the limit modulo 3, sum of the bound copies, low halves compared with their
       copies
     - stray update skipped
   * - State machines and counters: nibble state with integral index, stray state with its step,
       word counter, unpack level, drain counter, bunch order counter, pointers and level of the
       input FIFO and of the event queue
     - even parity per register
     - unit fault (illegal state)
   * - Nibble context (tag, n, port flags, all-invalid, valid-group mask, template selection), slot
       claim, gain loader, excluded-port flags, run and load flags, progress counter, fault state,
       event output register, hand-over register (fill done, its slot and valid-group mask)
     - three copies, voted and written back every cycle
     - corrected, no event
   * - Front end: readout input, checked word, input FIFO, unpack buffer, log pipelines, gain
       select, gain multipliers, lane outputs
     - two copies, compared at the lane outputs
     - bunch untrusted, group poisoned (see `Lane compare`_)
   * - Adder inputs of the integrals, with their valid bits
     - even parity per group, formed from the lane value
     - group poisoned (see `Lane compare`_)
   * - Bunch path: lane sums, bunch accumulator, closed bunch, reciprocal, average multiplier,
       rounding, and the class counts, sums and values of the four templates
     - two copies, compared at the slot write
     - bunch untrusted, or unit fault when the copies disagree on a bunch close
   * - Integral output register (write, index, value)
     - second register, compared in every cycle
     - unit fault
   * - Event queue entries
     - even parity per entry, checked when the entry is sent
     - unit fault, the entry is sent as stored
   * - Valid bits of the event sources (integral parity event, saturation event of a bunch,
       excluded word)
     - taken only while a readout is in the unit
     - at most one extra event, in the map of the nibble being read
   * - Gain load tag
     - even parity
     - unit fault

Gain and integral parity
^^^^^^^^^^^^^^^^^^^^^^^^

Every value of every word read out reads the gain of its group, excluded words and N0 = 0 included.
When that read fails parity for bunch b:

- The value is left out of raw[b]. It is not used, does not count in c and raises no
  ``EV_SATURATED``.
- Bunch b is untrusted, whether or not the group is nibble-valid.
- Both integrals of the group are sent as ``INT_POISON`` and the group is not clean.

The copy is reloaded only after the next restart orbit, so every later bunch of the readout reads
the same failing gain. The next readout uses the reloaded copy.

The integrals are checked in every cycle from the readout start until the unit is idle again. An
integral whose part fails is sent as ``INT_POISON`` for the rest of the nibble and its group is not
clean. The other integral of the group is sent as usual.

Every failing word raises one ``EV_PARITY`` per nibble, at its first failure, with the tag of the
nibble being read and ``a = {UNIT_MU, field, index}``:

====== ============================ ========= =======================================
Field  Word                         Index     b
====== ============================ ========= =======================================
0      gain                         group     bunch of the first failing read
1      mu integral                  group     0
2      hit integral                 group     0
3      stray update working word    0         0
4      lane value                   group     0
====== ============================ ========= =======================================

When words fail in the same cycle only one event is raised, for the first of gains, mu integrals,
hit integrals and lane values, lowest group first. This takes two faults.

Lane compare
^^^^^^^^^^^^

The front end is built twice. Both copies take every readout word, and the three lane outputs of
the two copies are compared in every cycle in which either copy holds a value (valid bit, mu and
sideband). Copy 0 feeds the bunch averages and the integrals. When the copies disagree on a lane:

- The bunch that the value of copy 0 falls in is untrusted. Its raw value and its ``EV_SATURATED``
  are those of copy 0, so the raw value may include the value.
- Both integrals of the group named by either copy are sent as ``INT_POISON`` and the group is not
  clean.

The value of each lane also carries an even parity bit, formed over the valid bit, mu and the hit
sum, into the adder inputs of the integrals. A group whose adder input fails this check is handled
as in the second point. Both failures raise ``EV_PARITY`` field 4 once per group and nibble.

The bunch path is also built twice, and both copies take the lane outputs of copy 0. A bunch whose
copies disagree on its number, raw value, class values or untrusted flag is written as copy 0 gives
it, marked untrusted, and its class values go to the class RAM as copy 0 gives them. Copies that
disagree on whether a bunch closes fault the unit. An excluded word or a saturated bunch seen by
either copy raises its event, so an upset in one copy can add such an event but not remove one.

An upset in copy 1, in a parity bit or in the integral check register causes the same flag as one in
the register it checks.

Stray update
^^^^^^^^^^^^

The clean set of the stray update is fixed when the readout has drained after its last bunch word,
taking poisoned groups as not clean. The new mask and strike counts are applied in the cycle in which
the unit hands the nibble over, which for a nibble without a slot is the cycle in which its fill done
would have been sent. The update of a readout is skipped, and the mask and strike counts keep their
values, when one of the following occurs before that cycle:

- a stray working word fails parity in a cycle that reads it
- a check of the ranks, the limit or the band bounds fails
- an integral of a group of the clean set fails parity
- the unit faults.

The clean groups' ranks are a permutation of 0 to n - 1, so they must add up to n(n - 1)/2. One flipped
bit in a select or compare register moves ranks in one direction only and changes the sum. The limit
must have the residue modulo 3 of median * fraction in both cycles that read it, and the low and high
band bounds must add up to twice the median. The sum is formed from copies of the bounds taken one cycle
after them, and the band test, which reads the bounds after the copies of their low halves were taken,
also requires those halves to equal their copies. One flipped bit changes a product, a partial sum or
the limit by a power of 2, which 3 never divides. Each failing check raises the stray ``EV_PARITY``
(field 3) once per readout, as a failing working word does. A flip in a check register can only skip the
update.

A fault found after the hand-over leaves the update in place.

Unit fault and progress bound
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The unit faults (``EV_ILLEGAL``) when a state machine or counter of the table above fails parity,
when a state is unreachable, or when one of these combinations occurs:

- a bunch closes out of the order 0 to L-1, or the readout drains with fewer than L bunches closed
- the integral index is not 0 outside the integral writes, or the readout is marked done while the
  unit is idle or not done while it writes the integrals
- the stray update runs while the unit is idle or still reading
- a slot is held while the claim is still pending
- the gain loader is loading while its copy is ready, aborting while not loading, or idle with a
  word index other than 0
- the two copies of the bunch path disagree on a bunch close
- the integral write differs from its check register
- an event queue entry or the gain load tag fails parity

The unit is busy from a readout start until it is idle again, and while it loads gains. It faults with
``timeout`` set (``EV_TIMEOUT``) when it has been busy for more than L + 32 crossings. A healthy unit
needs L crossings for a readout and about 100 cycles after it, and a few crossings for a gain load.
The progress counter and the fault state are held in three copies, so one flipped bit neither raises
nor hides a fault.

While the fault is raised, the unit writes no bunch word, integral or fill done, does not apply the
stray update, accepts no readout start and holds its state. It still loads gains and sends its queued
events. A claim pending when the fault is raised, one cycle after a readout start, still goes out.
A readout that starts while the fault is raised is not read, but its claim goes out in the same way,
with the tag of that readout. The nibble then either fails its claim or takes a slot that the reinit
frees, and is counted in the skip count either way. The fault, ``timeout`` and the tag (that of the
last readout started) are held until the reinit. A soft reset clears the working state but not the
fault.

A readout that starts while the gains load holds its words in the 16-word input FIFO, which a whole
load outlasts, so words are lost and the bunch order check faults the unit. With a single fault at
normal timing this cannot occur. The copy is reloaded after each restart orbit, once the unit is idle
or faulted, and a load takes a few crossings. A faulted unit still loads, and it faults at the latest
L + 32 crossings after its readout started. The next readout starts at the next restart orbit, at
least 16 orbits later, and a reinit neither clears the copy nor starts a load. Only a soft reset
clears the copy, and it comes from a command.

In the cycle after the reinit pulse the unit is idle and has cleared its working state: input FIFO,
unpack buffer, values in the lanes, bunch and integral accumulators, parity flags, counters and
event queue. The stray mask, strike counts and gain working copy are kept. The copy is kept because a
load takes longer than the gap between the reinit and the readout, and a corrupted gain is still
caught by its parity. A readout may start in the crossing after the reinit.

Exposures
^^^^^^^^^

No register of the mu unit is left in which one flipped bit changes a value of a record without a
flag. The class values have no register of their own after the compare of the two bunch path copies,
and the class RAM forms its check bits before its write register. The fields of the integral parity
and saturation events (field, group, bunch) are kept in single registers for one cycle per event,
because no record holds them. A flipped bit there changes the ``a`` or ``b`` field of one event only,
and its count and map flag stay as they are.

Orbit sequencer faults
~~~~~~~~~~~~~~~~~~~~~~

Every register of the orbit sequencer that outlives a crossing is triplicated, and each copy is
rewritten with the voted value in every cycle, so one flipped bit is outvoted at once and gone in the
next cycle:

- the phase counter with its hold and skip counts, and the relock state (candidate phase, episode
  flag, strobe balance)
- the bunch, orbit, nibble and orbit-in-nibble counters with the restart, discard, run and all-invalid
  bits of the context
- the orbit geometry (L, L/2, the expected BCR position, the position where its window closes, the last
  orbit index of a nibble), recomputed in every cycle from the voted configuration
- the ``bc_offset`` mod L division with its result
- the crossing plan, the values of the next crossing that all counter copies take when a crossing ends
- the pending ECR, soft reset and nibble start, the first-crossing flag, the BCR and strobe mismatch
  seen in the current crossing, and the soft-reset pulse of the context
- the BCR classification (found flags, expected position with its run bit and tag, the count of early
  BCRs pending against it with the position of the first, the count of their events still to raise
  with their tag, anomaly)
- the event slots (valid bit, tag and position, and the nibble number of the opening) and the event
  output register (valid and event), so one upset changes no event and charges none to another
  nibble's map

The run enable, orbit length, nibble size and offset come from the voted configuration. The code of an
event slot is fixed by the slot and is not stored. No register of the orbit sequencer is left exposed.

Command receiver faults
~~~~~~~~~~~~~~~~~~~~~~~

The command receiver triplicates its control state in the same way: the frame mode and bit count, the
sample strobe, the surveillance counter, the line-busy flag and count, the register access (write and
read pulses, address, write data), the scan step (pulse and step number) and the read-back control
(data wait, armed flag, crossings to the preamble, bits left), with the read data, the read-back
shifter and the ``rdbk_out`` and ``rdbk_oe`` flip-flops. Each fast-command decoder has its own output
register and the three are voted.

The other data registers are not triplicated. A flipped bit there costs at most the frame it hits, as
one flipped bit on the line does, because the opcodes differ in at least 3 bits and every payload bit
of a write, read or step is covered by the parity bit or is a pad checked for 0.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Register
     - Window
     - Effect of one flipped bit
   * - Sampled line bit
     - 1 cycle
     - Same as one flipped bit on the line.
   * - Opcode history (7 bits)
     - 7 crossings
     - The opcode is not in the table, so the frame is flushed and counted in ``RFC_CMD_OPCODE``. In the
       idle guard, one ``RFC_CMD_GUARD`` count more or less.
   * - Payload shift register (48 bits)
     - up to 56 crossings, to the frame's last bit
     - The frame fails its parity or pad check, is flushed and counted in ``RFC_CMD_PARITY``.
   * - Error pulses to the counters
     - 1 cycle
     - One count more or less in one of ``RFC_CMD_OPCODE`` to ``RFC_READ_BUSY``.
   * - Flush pulse to the sequencer
     - 1 cycle
     - In scan mode a false pulse sets the step-uncertain flag (see `Scan mode`_), and a lost one leaves
       it clear.

A flush leaves the decoder in the idle guard, so frames sent before the next 8 idle crossings are lost
as after a flipped line bit (see `Minimum orbit length`_).

Afterglow unit faults
~~~~~~~~~~~~~~~~~~~~~

A job of the afterglow unit runs Q = 1 + ceil(K / L) passes of L steps, each P = max(ceil(K / 4), 8)
cycles long, after the reload of the four templates and before the drain and the pedestal division.
The reload reads ceil(K / 2) voted words of each template, 256 words at K = 128 where one template
took 64. Its progress bound, from the job start to ``done``, is

    B = Q * L * P + 2048 + 1536 cycles.

The 2048 cycles cover the load of template 0, the drain and the division, and the 1536 cycles the reload
of templates 1 to 3 (8 cycles for each of their 192 words at K = 128). The unit takes Q as 1 + (K > 0) +
(K > L), which equals 1 + ceil(K / L) for every L of 64 and more. At K = 128 and L = 4096 the bound is
265,728 cycles, against 263,486 for a job in ``tb_afterglow``. The fault with ``timeout`` rises at most
B + 4 cycles after the start.

The elapsed-cycle counter is triplicated with refresh. The bound and the cycles per pass are
recomputed in every cycle from the checked job settings, and the timeout is taken only when the
compare with the bound holds in two cycles in a row, so one flipped bit in the bound, in the cycles per
pass or in the compare cannot raise it.

The unit checks its control state in every cycle. Each of the following raises the fault without
``timeout``:

- a state of the unit or of a pedestal divider outside its code set. Every code has even weight, so one
  flipped bit always gives an unused code.
- a parity failure of the job settings (slot, tag, K, L and the lengths derived from them), of the
  step, bunch and pass counters, of a divider's step count, or of the coefficient fetch (request,
  address, template and word counts).
- a combination that normal operation never produces: a result with no step pending, a step that ends
  without its result, its slot read or its class read, two slot or class reads in one step, a read that
  does not return, a counter out of its range, a filling-mask word used before it arrived, the two
  pedestal dividers ending in different cycles, series whose results are not in lock step, or the two
  copies of the combination with different pipeline flags.
- a class RAM that the correction's own nibble did not write: a job whose tag differs from the RAM's
  writer tag, a readout start (``cls.start``) while the unit is not idle, or a class RAM write in a cycle
  in which the correction reads it (see `Class RAM`_).

The fault rises within two cycles of the detection and is held, with ``timeout`` and with ``tag`` set to
the tag of the job (when no job runs, of the last one, or 0 after a reinit), until ``reinit``. While it
is high the unit keeps ``busy`` high, sends no slot request and never pulses ``done``. A fault found
while no job runs is held in the same way, so the error manager must reinitialize the unit after it as
well. One cycle after the ``reinit`` pulse the unit is idle, with its job settings, history window,
coefficient rings, counters and pending results cleared. A ``reinit`` without a fault ends the job in
the same way, without ``done``. The fault is held both in a flag and in a state of its own, so that one
flipped bit can neither clear it nor keep it past ``reinit``. The ``timeout`` flag is triplicated with
refresh.

Each series keeps its own coefficient rings, history window, lanes and class value, and checks them
as given in the table below. A failure in series t raises one ``EV_PARITY`` per job and series, with
the job's tag and a = ``{UNIT_AG, AG_FIELD_SERIES, t}`` (field 8), and marks series t failed for the
rest of the job. A bunch written in the last pass while a series that its value took is marked is
written untrusted. The value of bunch b takes series t when n_t[b] > 0, and series 0 when N = 0. The
event leaves ``ag_parity`` clear, so a failure in a series that no bunch takes changes nothing in the
record but the event count.

When a bunch marked this way is an empty bunch that enters the pedestal, the unit also raises
``EV_PARITY`` field 4, because the pedestal and every corrected value then depend on the failed
series. That event sets ``ag_parity``.

The first failure of a job outside the series raises one ``EV_PARITY`` with the job's tag and
a = ``{UNIT_AG, field, bunch of the step in progress}``, which sets ``ag_parity``. Later failures
outside the series in the same job raise nothing more. The job runs to its end, and ``done`` follows
the last event by at least one cycle, so every event is in the nibble's map before its record is sent.
Only fields 3, 4, 6 and 8 are raised.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Field
     - Word
     - Checked
   * - 8
     - Coefficient ring entry of a lane of the series, 16 + 1 bits, the copy of it taken for the
       check, and the coefficient operand of the multiplier with its parity bit.
     - At every use. The operand is taken again in the cycle of the multiply and checked in the
       next cycle.
   * - 8
     - History window entry of the series, 20 + 1 bits, the copy of it taken for the check, and the
       two copies of the history operand of the multiplier, each with its parity bit.
     - At every tap read, and the newest entry also when its result is written. The operand as for
       the coefficient.
   * - 8
     - Step flags of the series' multiply-accumulate pipeline. The accumulate flags, of which each of
       its four lanes holds a copy.
     - Every cycle.
   * - 8
     - Sum of a step of the series. Its residue modulo 3 is formed from the operands of every product
       and compared with the residue of the sum of the four lanes, which covers the partial products,
       products, accumulators and lane sums. An upset in an expected residue gives a failure in the
       running job only.
     - At the end of every step.
   * - 8
     - Class value A_t of the step, 16 + 1 bits.
     - When the step's result is taken.
   * - 3
     - Filling-mask word held for the pass, 32 + 1 bits.
     - Every cycle while held.
   * - 4
     - Pedestal sum and count, kept twice, which must agree. Each copy has its own add flag and
       value register. The quotients of the two pedestal dividers, which must agree.
     - Every cycle, and at the end of the division.
   * - 6
     - Result word: raw value, slot double-error flag, bunch and pass with one parity bit, the class
       sizes n_0 to n_3 with the class double-error flag and one parity bit, and the corrected value,
       taken series and double-error flag of the two copies of the combination, which must agree.
     - When the combination ends, and again at the write.

The combination is built twice from the same series values and class sizes, and the corrected value
of copy 0 is written. The pedestal's second sum adds the values of copy 1.

A result word that fails its check when the combination ends is not written, so its bunch word keeps
the raw value written by the fill. The corrected value of that bunch is then whatever the fill left,
which ``ag_parity`` already marks as untrusted.

The slot request, address, data and flag, the marks of failed series, the event output with the
coefficient event held back, and the state of the parity events (seen, pending, field, bunch and
pending series) are triplicated with refresh. So are the class RAM's writer tag and write control
(enable and bunch). A flipped bit in them is outvoted and changes no record. The check bits of a class
word are formed before its write register, so a flipped bit there reads back as a single-bit error.

No register of the unit is left that can change a value of the struck nibble without a flag. The
combination is compared between its copies, and its inputs are checked in their series or carry parity
(class sizes, class double-error flag). A flip that the checks find still costs the whole nibble (see
`Remaining exposures`_).

Formatter and error manager faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Slot states and the send-control state use codes of even parity, so one flipped bit always gives an
unreachable code. The sender's section code is built the same way. Slot pointers and tags, the job
flag and the recovery-pending flag are triplicated with refresh, and so are the send-control state
with the sender's start pulse, the sender's three descriptor stages (valid, section and word index)
and the valid and CRC flags of its word register, the sender's record-open and cut flags, its flags
that the record has failed and that its event has been raised, and its flag that the read of the held
auxiliary codewords returned. One flipped bit in them is outvoted and the record is exact. Between
records the sender holds its FIFO pointers and counters at zero and its section code idle, and no word
leaves while no record is open, so a flip there is cleared in the next cycle and never sends a word.

============ ======== ==================== ========
Slot state   Code     Send-control state   Code
============ ======== ==================== ========
FREE         0000     IDLE                 000
FILL         0011     MAP                  011
CORRECT      0101     RUN                  101
READY        0110     CUT                  110
SEND         1001
============ ======== ==================== ========

The formatter's processing side raises ``EV_ILLEGAL`` (through its recovery line) for a slot with an
unreachable code that the sender does not own, two slots in FILL, two in SEND, a slot in SEND that the
sender does not own, a slot in FILL other than the last one claimed, and a running correction whose
slot is not in CORRECT. Two slots in CORRECT are legal, because after a fault one can wait for the
afterglow unit.
The tag is that of the lowest failing slot.

Its progress bound counts the cycles that a slot stays in one state, while no recovery is pending. It
raises ``EV_TIMEOUT`` when a slot stays in FILL for 32 (L + 64) cycles or in CORRECT for
32 (2L + K + 144) cycles. The FILL bound covers a readout at 23 cycles per crossing. The CORRECT bound
covers one correction job: Q passes of L steps are never more than 2L + K steps, a step takes at most
32 cycles, and the 4,608 cycles left over cover the template reload, drain, pedestal division and
hand-over. The afterglow unit's own bound (see `Afterglow unit faults`_) leaves 3,584 cycles for these,
so it ends first at every L and K, and a job that stalls in the afterglow unit times out there. At
L = 4096 and K = 128 the bounds are 133,120 and 270,848 cycles, and at L = 80 and K = 128 they are
4,608 and 13,824 cycles.

A slot does not wait in CORRECT behind another job in normal operation. Readouts take place only in
restart orbits at nibble boundaries, so they end at least one nibble apart (192 L cycles at n = 4),
and a job takes at most 96 L cycles plus its overhead. A slot held in CORRECT after an upset therefore
times out within the next nibble, at every legal L, K and n. The tightest case is n = 4, L = 80 and
K = 128, where the bound is 12,288 cycles of a 15,360-cycle nibble. That leaves 3,072 cycles for the
readout, which takes one orbit (960 cycles) and a short pipeline. The reinit at the next restart orbit
then frees the held slot before the next readout claims one, and only the struck nibble is lost.

The bounds, the progress counters and the held fault with its ``timeout`` flag and tag are
triplicated with refresh, so one flipped bit neither raises a false ``EV_TIMEOUT`` nor clears a
fault. The sender has no progress bound, because the sink may stall for any time.

The sender checks every record word between the slot and the stream:

- A bunch word read from a slot carries the check bits stored with it. The sender encodes the
  decoded word again and compares, unless the read reported a corrected or uncorrectable error, and
  a bunch word whose read did not return fails as well.
- Each fetch register (header word, bitmap word, integral) keeps the parity of the word it took. A
  bitmap word or integral sent as all ones has parity 0.
- The codewords of a bunch's auxiliary word are held with a flag that their read returned. When it
  did not, the bunch's eight words are sent as held with status ECC_UNCORR, the CRC word stays good,
  and the bunch counts as a failed word for the event below. The flag is triplicated with refresh, so
  one flipped bit in it cannot mark the bunch of a read that returned.
- The word register that feeds the CRC and the skid FIFO has a second register, and the two are
  compared in the cycle in which the word enters the CRC.

Any other word that fails is sent as it is, and the record's CRC word is sent inverted, so the record
fails its CRC and the sink discards it. The nibble is not counted in the skip count, so the reader sees
its number missing. The first failure of a record, an auxiliary read that did not return included,
raises one ``EV_PARITY`` (field 5) with the record's tag. The map was handed over at the record's
start, so the event reaches the counters only. Upsets in the stream registers, the skid FIFO and the
CRC register, and in the second word register, also give a record whose CRC fails.

The untrusted bitmap's write requests pass two register stages. Each stage carries one parity bit
per slot, formed from the stage before. A request that fails may have written a wrong bit, so the
slot's whole bitmap is then sent as all ones below L, with one ``EV_PARITY`` (field 3) per bitmap
word. The flag is cleared when the slot is claimed.

The job request to the afterglow unit (start, slot and tag) is triplicated with refresh, so a flipped
bit neither starts a job twice nor corrects the other slot. Each record slot keeps its RAM request
(enable, write enable, address and client) and the valid and client of its read return in three
copies, voted and rewritten every cycle. The formatter's event register, its pending event flags
and the edge detectors of its header and sender faults are triplicated in the same way. One flipped
bit in them is outvoted and the record is exact.

The returned read data has a second register, loaded with the same decoded word. When the two differ
in the cycle of the return, a read of the afterglow unit is returned as uncorrectable. The afterglow
unit then raises ``EV_SLOT_DBE`` and writes the bunch as untrusted. A flip in the second register
gives the same flag with a correct value. The sender does not use the second register, because it
checks its reads against the stored check bits.

The skip counter adds each loss, with one for the lost nibble, through an addend register. Its parity
bit is predicted from the stored loss's own parity bit and the bits that the increment flips. The
count has a second register, compared in the cycle after each change, when the count's parity bit is
formed. A failure of either check makes that parity bit wrong, which the record that reports the
count shows as ``header_parity``.

The error manager protects its state as follows. One upset in it changes no record and no count,
or sets the ``parity`` bit of the struck nibble's map.

.. list-table::
   :header-rows: 1
   :widths: 44 22 34

   * - Error manager state
     - Protection
     - On a failure
   * - Map words
     - even parity per word, formed from the value written
     - ``parity`` bit of the map, one ``EV_PARITY``
   * - Decoded events of each map, held for one cycle before the map update
     - even parity
     - as a failing word 7 of that map
   * - Number and first orbit of the nibble that reopened a held tag
     - even parity per word
     - as a failing word 1 or 2 of that map, once the map takes them
   * - Map output register with its acknowledge, block counters (EM counters 0 to 24) with their
       registered increments, map request with its tag, recovery line edge detector, reinit pulse,
       the soft reset that clears the maps, the held tags and the reopening flag of each map
     - three copies, voted and written back every cycle
     - corrected, no event

Every other flip-flop of the formatter and the error manager is protected in one of the ways above,
except the self-test sequencer and its command copies, which run only while the block is idle and no
nibble is processed.

Accumulation path checks
~~~~~~~~~~~~~~~~~~~~~~~~

The port receiver, the group reducer and the accumulator hold a crossing's data for less than one
crossing before it is written into a histogram word with its check bits. Their configuration is
triplicated. The data carries parity bits from the delay line to the histogram write, and the
crossing's context and the state that outlives a crossing are held in three copies, each written with
the voted value in every cycle.

The context travels with the data instead of being taken from the sequencer at the accumulator,
because the accumulator's input may deliver a crossing's counts as late as the next crossing. Each
stage's copies take the vote of the previous stage's copies, so one flipped bit is outvoted in the
next stage and gone from its own stage in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 34 32

   * - Registers
     - Check
     - On a failure
   * - Masked port word after the line check, with the port's error and edge-clear flags
     - one even-parity bit per port, formed in the cycle of the line check and checked where the
       reducer reads the word
     - port parity error of that crossing
   * - Bin 7 of each port held for the next crossing
     - one even-parity bit per port, checked when the next crossing uses it
     - port parity error of the crossing that uses it
   * - Leading-edge terms of the reducer, with the port's error flag
     - one even-parity bit per port, formed from the edge logic and checked where the counts are
       formed
     - port parity error of that crossing
   * - Group hit counts and zero flags, in the reducer's output and in the accumulator's pending and
       active stages
     - one even-parity bit per group over count and zero flag, formed in the reducer after the edge
       check and checked in the read-modify-write
     - histogram word error
   * - Decoded old word of the read-modify-write
     - one even-parity bit over the 120 data bits, formed from the decoder's output and checked in the
       read-modify-write of a normal crossing
     - histogram word error
   * - Double-bit flag of the decoded word
     - compared with the word's stored status (ECC_UNCORR) in the read-modify-write of a normal
       crossing
     - histogram word error
   * - Crossing schedule and context (valid, bunch, orbit, tag, restart, discard, run, all-invalid) in
       the port receiver's input and output stages and in the reducer's edge and output stages
     - three copies per stage, each taking the vote of the stage before
     - corrected, no event
   * - Port receiver state: line pointer, port delays, delay change, refill count and refilled flag,
       error state, run history
     - three copies, voted and written back every cycle
     - corrected, no event
   * - Port error flags of the reducer's output
     - three copies, taken with the context
     - corrected, no event
   * - Control of the accumulator's pending and active stages (valid, bunch, tag, restart, discard,
       readout start and end, port flags and all-invalid bit of the nibble to read out)
     - three copies, voted and written back every cycle
     - corrected, no event
   * - Accumulator's nibble port flags, restart history and the drop flag after a soft reset
     - three copies, voted and written back every cycle
     - corrected, no event
   * - Readout header and control of the accumulator (tag, port flags, all-invalid bit, start and done
       pulses, open flag)
     - three copies, voted and written back every cycle
     - corrected, no event
   * - Event registers: the port receiver's event output and queued tag event, the event flag,
       code and tag of each bank, and the accumulator's event output
     - three copies, voted and written back every cycle
     - corrected, no event
   * - Sum and its check bits before the write
     - the check bits are formed before the register, so the next read finds one flipped bit as a
       single-bit error
     - corrected, ``EV_HIST_SBE``
   * - Bank RAM command (enable, write enable, address and the armed read of phase 0), decoded one
       cycle ahead from the voted phase and the next value of the active stage
     - three copies, voted and rewritten every cycle
     - corrected, no event
   * - Bank schedule: port, bunch and stage of each decode, add and write-back
     - no register of its own. The bank takes them from the voted phase and the active stage.
     - none needed

A port parity error found in the reducer follows the rules of `Port receiver`_. The reducer also
clears the port's held bin 7, as a zero word would. In a restart crossing the decoded word goes to the
mu unit instead of the adder, and its register is the mu unit's readout input, which the two copies of
the mu unit's front end check (see `Lane compare`_).

A histogram word error is written as follows. The read-modify-write computes the sum as usual and
flips check bits 0 and 1 of its check word before the write. The next read of the word finds a
double-bit error and is handled as one: in a normal crossing the word is poisoned and
``EV_HIST_POISON`` is counted, and at the readout the word has status ECC_UNCORR, or ECC_POISON when a
normal crossing poisoned it first. Either way it raises one ``EV_HIST_DBE``, which the record shows in
``hist_dbe`` and ``hist_first``, and the word is excluded. The write itself raises no event. A failure in
a restart crossing spoils the first count of the new nibble, so the word is flagged in the nibble that
the struck crossing belongs to. A flipped check bit gives only a flag, because every check compares a
bit formed before the register with the data after it. In a normal crossing the stored status of the
decoded word is used only for the compare with the double-bit flag, so a flip in either of them gives
a histogram word error.

The auxiliary path is protected in the same way. Each of ``le_count[0..7]``, ``coinc`` and ``oot_count``
carries one even-parity bit, formed in the reducer where the value is made and checked in the
read-modify-write. The reducer's per-channel edge terms (first-edge bin, out-of-time edge) share the
port's edge parity bit, so a failure there is a port parity error. Each per-port count carries a parity
bit of its own, formed where the count is made, into the stage that adds the counts. That stage checks
only the counts that enter a sum: for ``le_count[k]`` those of the ports set in ``LE_SCAN_PORTS`` and
not in error in the crossing, and for ``oot_count`` those of the ports not in error. A port parity error
found by the reducer in that crossing counts as an error here. A count that fails inverts the check bit
of its sum, which is formed in the same cycle. A flipped bit in a count that is left out of the sum
changes nothing. The crossing's schedule and context travel in three copies per stage. The auxiliary
histogram's pending and active control, drop flag, RAM command and event register are held in three
copies with the voted value written back every cycle. The decoded old word carries one parity bit per
codeword from the decoder to the adder, the double-bit flags are compared with the stored status, and
the check bits of the new word are formed before the sum's register. A failure of any of these checks is
an auxiliary word error: the word is written with its check bits spoiled as given in `Auxiliary
histogram`_, and the next read flags it. The auxiliary values play no part in the stray update.

Either kind of failure leaves the port's groups out of the clean set of the struck nibble's stray
update, as any port error or excluded word does. With stray masking on, the masks of later nibbles can
therefore differ from those of a run without the upset, while following `Stray masking`_ exactly.

Accumulation path exposures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One flipped bit in a flip-flop of the port receiver, the group reducer, the accumulator or the
auxiliary histogram is either outvoted, or flagged in the struck nibble as a port parity error, a
histogram or auxiliary word error or a corrected word as given above. A record slot's auxiliary RAM is
covered by the codewords it keeps. The sampled port words and the delay lines are covered by the ports'
own parity bit. The RAM wrapper keeps the read row of a RAM built from more than one macro row in three
copies, because the check bits cover the data and not the address, so a flipped row would return a
valid code word of another address.

Remaining exposures
~~~~~~~~~~~~~~~~~~~

One flipped bit in the registers below is not outvoted, and the struck nibble's record does not show
it as a flag on the words it affects. None of them holds a value that a record sends, so no record
carries a wrong value without a flag.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Registers
     - Effect of one flipped bit
   * - Self-test sequencer and its command copies
     - None on a record, because the self-test runs only while the block is idle and no nibble is
       processed.
   * - Command receiver: sampled line bit, opcode history, payload shift register and error pulses to
       the counters
     - As one flipped bit on the line, or one count more or less in ``RFC_CMD_OPCODE`` to
       ``RFC_READ_BUSY`` (see `Command receiver faults`_).
   * - Mu unit: field, group and bunch of the integral parity and saturation events
     - The ``a`` or ``b`` field of one event changes. Its count and map flag stay (see `Exposures`_).

The control state of the processing units that is checked instead of triplicated is protected, but
one flipped bit there costs more than the struck words. This covers the afterglow unit's state and
fault registers, the mu unit's state machines and counters, the slot states and the sender's state
and counters. The check faults the unit, and the nibble in processing is dropped and counted in the
skip count, or the record being sent is cut (see `Processing faults and recovery`_). No record carries
a wrong value, but the whole nibble is lost.

Registers
---------

Addresses are 10 bits and every register is 32 bits. Bits not listed read as 0 and ignore writes.
Access codes: RO read only, RW read and write at any time, W write at any time (reads 0), CFG read at
any time and write only when idle, TPL read at any time and write at any time except during a template
reload, a self-test or the clear after a hardware reset (see `Access rules`_).

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 16 42

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x554C4D01
     - Block identifier.
   * - 0x001
     - CONTROL
     - RW
     - 0
     - Bit 0 ``run_enable``, the accepted value.
   * - 0x002
     - CLEAR
     - W
     - 0
     - Writing 1 to bit 0 clears every counter at 0x040 and 0x080.
   * - 0x003
     - SELFTEST
     - W
     - 0
     - Writing 1 to bit 0 starts the self-test. Accepted only when idle.
   * - 0x004
     - STATUS
     - RO
     - 0x00000001
     - See `STATUS`_. Bit 2 is set once the first strobe after reset has locked the phase counter.
   * - 0x005
     - SELFTEST_RESULT
     - RO
     - 0
     - Fail bit per RAM, see `Self-test`_.
   * - 0x006
     - SCAN_STATUS
     - RO
     - 0
     - ``{scan[31], step_uncertain[30], 0[29:16], step[15:0]}``, see `Scan mode`_.
   * - 0x010
     - ORBIT_LEN
     - CFG
     - ``NUM_SLOTS``
     - Bits 12:0, orbit length L.
   * - 0x011
     - BC_OFFSET
     - CFG
     - 0
     - Bits 11:0, bunch set by a BCR.
   * - 0x012
     - NIBBLE_SIZE
     - CFG
     - 8
     - Bits 3:0, n (N = 2^n orbits), 8 to 12, or 4 to 12 in scan mode.
   * - 0x013
     - AFTERGLOW_K
     - CFG
     - 0
     - Bits 7:0, K, 0 to 128.
   * - 0x014
     - STRAY
     - CFG
     - 0
     - ``min_clean[21:16]``, ``strikes[11:8]``, ``frac[7:0]`` (Q0.8).
   * - 0x015
     - GROUP_ENABLE
     - CFG
     - 0xFFFFFFFF
     - Bit g enables group g.
   * - 0x016
     - RECORD_SECTIONS
     - CFG
     - 0
     - Bit 0 ``aux``: the auxiliary histogram runs and records carry its section. Bit 1 ``bkg``: the
       background counters run and records carry their section.
   * - 0x017
     - LE_SCAN_PORTS
     - CFG
     - 0x000000FF
     - Bit p selects port p for the leading-edge bins.
   * - 0x018, 0x019
     - PORT_DELAY0, 1
     - CFG
     - 0
     - Byte k holds the delay of port k (word 0) or 4 + k (word 1) in bits 5:0.
   * - 0x01A, 0x01B
     - LE_WINDOW0, 1
     - CFG
     - 0x38383838
     - Byte k of port k or 4 + k: ``{le_last[5:3], le_first[2:0]}``.
   * - 0x01C, 0x01D
     - COINC_PAIR0, 1
     - CFG
     - 0
     - Pair 2i + j of word i in bits 16j + 12 to 16j: ``{b[12:8], 0[7:5], a[4:0]}``, the two groups of
       the pair.
   * - 0x01E, 0x01F
     - OOT_WINDOW0, 1
     - CFG
     - 0x07070707
     - Byte k of port k or 4 + k: ``{oot_last[5:3], oot_first[2:0]}``. Empty at reset.
   * - 0x020 + i
     - CHAN_MASK, i = 0 to 3
     - CFG
     - 0xFFFFFFFF
     - Port 2i in bits 15:0, port 2i+1 in bits 31:16. Bit set = channel used.
   * - 0x024
     - SCAN_CONTROL
     - CFG
     - 0
     - Bit 0 ``scan``: scan mode, see `Scan mode`_.
   * - 0x025
     - TEMPLATE_SELECT0
     - RW
     - 0
     - Bits 2g+1:2g, template of group g for g = 0 to 15, see `Template classes`_.
   * - 0x026
     - TEMPLATE_SELECT1
     - RW
     - 0
     - Bits 2g+1:2g, template of group 16 + g for g = 0 to 15.
   * - 0x030 + i
     - GROUP_MASK, i = 0 to 15
     - CFG
     - see text
     - Group 2i in bits 15:0, group 2i+1 in bits 31:16. Bit set = channel in group.
   * - 0x040 + i
     - RF counters, i = 0 to 15
     - RO
     - 0
     - See `Counters`_.
   * - 0x080 + i
     - EM counters, i = 0 to 63
     - RO
     - 0
     - Number of events with code i.
   * - 0x100 + i
     - COEF_H, i = 0 to 63
     - CFG
     - 0
     - Template 0: h_0[2i+1] in bits 15:0, h_0[2i+2] in bits 31:16.
   * - 0x140 + i
     - COEF_GAIN, i = 0 to 15
     - CFG
     - 0
     - gain of group 2i in bits 15:0, group 2i+1 in bits 31:16.
   * - 0x200 + i
     - COEF_FILL, i < ``NUM_SLOTS``/32
     - CFG
     - 0
     - Bunch 32i + j is bit j. Set = filled, clear = empty.
   * - 0x280 + i
     - COEF_HT1, i = 0 to 63
     - TPL
     - 0
     - Template 1, laid out as COEF_H.
   * - 0x2C0 + i
     - COEF_HT2, i = 0 to 63
     - TPL
     - 0
     - Template 2, laid out as COEF_H.
   * - 0x300 + i
     - COEF_HT3, i = 0 to 63
     - TPL
     - 0
     - Template 3, laid out as COEF_H.

At reset group g = 4p + j of every port covers channels 4j to 4j+3, so GROUP_MASK words with even i
reset to 0x00F0000F and words with odd i to 0xF0000F00. Configuration values are held in triplicated
registers whose voted value is written back every cycle. The coefficient words (four templates, gains
and filling mask) are held in three voted copies that a scrubber repairs.

Access rules
~~~~~~~~~~~~

The block is idle (STATUS bit 0) when the run has stopped, no readout is pending, the mu and
afterglow units, the auxiliary histogram and the background counters are idle, both slots are FREE, no
self-test is running and the coefficient store is not being cleared after a hardware reset. A run
starts at the first orbit start after the run enable, so STATUS bit 0 can still read 1 while CONTROL
bit 0 is 1. CFG writes and a self-test start therefore need CONTROL bit 0 at 0 as well, and "idle" in
the rules below includes it.

- A write to a CFG address when the block is not idle is ignored and counted in
  ``RFC_WRITE_REFUSED``. Template 0 (COEF_H), the gains and the filling mask are CFG words.
- TEMPLATE_SELECT0 and 1 are written at any time. The mu unit copies them when a readout starts, so
  a readout in progress keeps its selection and the write acts from the next readout.
- A TPL word (templates 1 to 3) is written at any time, except while the afterglow unit reloads the
  templates of a correction, while a self-test runs and while the coefficient store is cleared after a
  hardware reset. A write refused there is ignored and counted in ``RFC_WRITE_REFUSED``, so the
  templates do not change while a correction reads them. The afterglow unit reads the templates when a
  correction starts, so a write outside the reload acts from the next correction. A refused write
  leaves the old word, which a read-back shows.
- A template is written one word at a time, and a correction that starts between two of its writes
  takes some new and some old words. To change a template that groups select during a run, software
  can move those groups to another template and wait one nibble before writing it, so that no bunch
  takes its series while it changes.
- A SELFTEST start when the block is not idle is ignored and counted in ``RFC_SELFTEST_REFUSED``.
- A write of NIBBLE_SIZE outside 4 to 12 or of AFTERGLOW_K above 128 is ignored and counted in
  ``RFC_WRITE_REFUSED``, so these registers always hold legal values. A write that would leave
  NIBBLE_SIZE below 8 with SCAN_CONTROL bit 0 clear is refused the same way, whichever of the two
  registers it writes. So scan mode must be set before n is lowered below 8, and n must be raised to 8
  or more before scan mode is cleared. ORBIT_LEN stores any 13-bit value.
- A run enable is refused, leaves CONTROL bit 0 at 0 and is counted in ``RFC_RUN_REFUSED`` when L is
  below 80 or above ``NUM_SLOTS``, a self-test is running, or the coefficient store is being cleared.
- A read of an unmapped address returns 0, and a write to an unmapped or read-only address is ignored.
  Both count in ``RFC_BAD_ADDR``. RF counter indices 12 to 15 and EM counter indices 25 to 63 are
  mapped and read 0.
- CONTROL and CLEAR are writable at any time. A write of CONTROL bit 0 = 0 is never refused.
- A coefficient read during a self-test or the clear after a hardware reset returns 0.

Counters
~~~~~~~~

All counters are 32 bits, saturate at 0xFFFFFFFF, and are cleared by hardware reset and by CLEAR. A
soft reset keeps them. When CLEAR and an increment meet in one cycle the counter ends at 0.

======== ========================= ===================================================================
Index    Name                      Counts
======== ========================= ===================================================================
0        RFC_CMD_OPCODE            frames flushed for an unknown opcode
1        RFC_CMD_PARITY            frames flushed for a bad marker, pad or parity
2        RFC_CMD_RELEASE           surveillance releases
3        RFC_CMD_GUARD             1s after a 0 sampled while waiting for the idle guard
4        RFC_READ_BUSY             reads refused because the read-back line was busy
5        RFC_WRITE_REFUSED         refused CFG and TPL writes (see `Access rules`_)
6        RFC_RUN_REFUSED           refused run enables
7        RFC_SELFTEST_REFUSED      refused self-test starts
8        RFC_CFG_VOTE              cycles in which a configuration copy was outvoted
9        RFC_COEF_VOTE             coefficient words that the scrubber rewrote after a disagreeing
                                   copy
10       RFC_BAD_ADDR              accesses to unmapped addresses, writes to read-only ones
11       RFC_STEP_IGNORED          well-formed SCAN_STEP frames with scan mode off, and steps that act
                                   outside a run (see `Scan mode`_)
======== ========================= ===================================================================

The error manager counter at 0x080 + code counts every event of that code raised anywhere in the block.
An upset in one coefficient copy is counted once in ``RFC_COEF_VOTE`` when the scrubber repairs it,
and not at all when a register write replaces the word first. A load that reads the word before the
repair also raises ``EV_COEF_LOAD``.

==== ================== ======================================================================
Code Event              Raised
==== ================== ======================================================================
1    EV_NIB_OPEN        at every nibble start
2    EV_PORT_PARITY     per run crossing with a parity error on any port
3    EV_PORT_TAG        per run crossing with a tag error on any port
4    EV_BCR_EARLY       per early BCR in a run
5    EV_BCR_LATE        per late BCR in a run
6    EV_BCR_MISSING     per missing BCR in a run
7    EV_BCR_JUMP        per adoption that moved the count in a run
8    EV_STROBE          per run crossing with a strobe mismatch
9    EV_HIST_SBE        per corrected histogram word, in a normal or restart crossing
10   EV_HIST_DBE        per word read out with status ECC_UNCORR or ECC_POISON
11   EV_HIST_POISON     per word poisoned in a normal crossing
12   EV_EXCLUDED        per word excluded by the mu unit
13   EV_SATURATED       per bunch with a nibble-valid group left out of its average for N0 = 0
14   EV_SLOT_SBE        per corrected slot word, in correction or while sending, and per corrected
                        class RAM word read in correction
15   EV_SLOT_DBE        per uncorrectable slot word, in correction or while sending, and per
                        uncorrectable class RAM word read in correction
16   EV_COEF_LOAD       per coefficient word loaded with a disagreeing copy
17   EV_DELAY_SBE       reserved, never raised
18   EV_TIMEOUT         per fault of a processing unit that passed its progress bound
19   EV_ILLEGAL         per fault of a processing unit or of the sender in an unreachable state
20   EV_PARITY          per working-state word read with a parity failure
21   EV_AUX_SBE         per auxiliary word corrected in a normal crossing or read out with ECC_CORR
22   EV_AUX_DBE         per auxiliary word read out with status ECC_UNCORR or ECC_POISON
23   EV_SCAN_OPEN       per nibble opened in scan mode, a: the nibble's scan word
24   EV_STEP_UNCERTAIN  per count of RFC_CMD_OPCODE, RFC_CMD_PARITY or RFC_CMD_RELEASE in scan
                        mode during a run
==== ================== ======================================================================

STATUS
~~~~~~

======= ============== ===================================================================
Bits    Field          Meaning
======= ============== ===================================================================
0       idle           the block is idle (see `Access rules`_)
1       run            a run is active
2       locked         the phase counter is locked to the strobe
3       st_busy        self-test running
4       st_done        self-test finished, cleared when the next one starts
5       coef_init      the coefficient store is being cleared after a hardware reset
7:6     slot0          state of slot 0
9:8     slot1          state of slot 1
======= ============== ===================================================================

A slot state is 0 FREE, 1 FILL or CORRECT, 2 READY (waiting to be sent) and 3 SEND.

Self-test
~~~~~~~~~

Writing 1 to SELFTEST bit 0 while idle clears SELFTEST_RESULT and ``st_done`` and runs March C- over
every RAM in parallel: the eight delay lines, the four histogram banks, the auxiliary histogram, the two
record slots with their two auxiliary RAMs, the three coefficient copies and the afterglow class RAM.
While it runs, STATUS bit 3 is high, the block is not idle and the crossing path writes no RAM. It ends
within 2^18 cycles at ``NUM_SLOTS`` = 4096 with every word of every RAM zero, so the coefficient store
reads 0 and software must reload it before the next run. The self-test does not put the ports in
error. For the delay crossings after it a port reads the zeros that the test left in its line, so a
port with a delay of 2 or more fails the tag check and is in error until it rejoins.

====== ============================================
Bits   RAM whose test failed
====== ============================================
7:0    delay line of port 0 to 7
11:8   histogram bank 0 to 3
13:12  record slot 0 and 1
16:14  coefficient copy 0 to 2
17     auxiliary histogram
19:18  auxiliary RAM of record slot 0 and 1
20     afterglow class RAM
====== ============================================

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Write frame then read frame of the same address
     - The read returns the written value, because frames are applied in line order.
   * - Read frame then write frame of the same address
     - The read-back carries the value captured at the read, even when the write arrives during the
       read-back.
   * - Counter read while events occur
     - The value of some cycle within 8 cycles of the read's last sample. The order is free.
   * - CLEAR and an event in the same cycle
     - The counter ends at 0.
   * - Run disable during a restart orbit
     - It waits until the restart orbit ends. The read-out nibble is processed and sent, and the nibble
       that began with the restart orbit is abandoned.
   * - Run disable while a nibble is processed or sent
     - Processing and sending complete. The block becomes idle only once both slots are FREE, so CFG
       writes and self-test are refused until then.
   * - Nibble start or soft reset during a restart orbit
     - It waits until the restart orbit ends, as for run disable, then acts.
   * - BCR whose adoption would fall in a restart orbit
     - Not adopted. The first BCR after the restart orbit is adopted instead.
   * - Soft reset while a record is being sent
     - The record goes out whole. The other slot, if not FREE, is freed without being sent.
   * - Readout start with both slots busy
     - The nibble is dropped whole and counted in the next record's skip count.
   * - Readout start in the cycle in which a CRC word is accepted
     - The slot is still busy, so the nibble is dropped.
   * - Several orbit-start commands pending at once
     - See `Commands acting at an orbit start`_.
   * - Two reads less than 36 crossings apart
     - The second is refused by every chip and counted.
   * - Run enable during a self-test or the clear of the coefficient store after a hardware reset
     - Refused and counted.
   * - A readout start while a recovery is pending
     - The ``reinit`` pulse frees the slots of the faulted nibble first. The new nibble then claims a
       free slot, its words of both paths are written into it, and its record is sent.
   * - ``RECORD_SECTIONS`` (or any CFG register) written while not idle
     - Refused and counted in ``RFC_WRITE_REFUSED``. The sections of a record are those at its claim.
   * - TEMPLATE_SELECT0 or 1 written during a readout
     - Accepted. The readout keeps the selection copied at its start, and the write acts from the next
       readout.
   * - Word of templates 1 to 3 written during a correction, after its reload
     - Accepted. The correction keeps the templates it loaded, and the write acts from the next
       correction.
   * - Word of templates 1 to 3 written while the afterglow unit reloads
     - Refused and counted in ``RFC_WRITE_REFUSED``.
   * - Readout start while a correction still runs
     - The correction ends as a processing fault of its own nibble (``EV_ILLEGAL``), see `Class RAM`_.
   * - Nibble-start command or run enable that would reopen a held tag
     - It waits with every other pending command for a later orbit start, see `Commands acting at an
       orbit start`_.
   * - Scan step pending at a nibble boundary together with other commands
     - The ended nibble is abandoned and every pending command acts with the step there, see `Scan
       mode`_. A run disable among them opens no nibble, and the step is counted in
       ``RFC_STEP_IGNORED``.
   * - Scan step acting with a run enable or a run disable
     - With a run enable the step gives the first nibble its number and is not counted. With a run
       disable it only sets the step number and is counted in ``RFC_STEP_IGNORED``, see `Scan mode`_.
   * - Two scan steps before the orbit start where the first would act
     - One nibble opens, with the number of the later step.
   * - Scan step during a restart orbit
     - It waits until the restart orbit ends, so the readout completes, then abandons the running
       nibble.
   * - SCAN_CONTROL or NIBBLE_SIZE written so that n would be below 8 with scan mode off
     - Refused and counted in ``RFC_WRITE_REFUSED``, in either order of the two writes.
