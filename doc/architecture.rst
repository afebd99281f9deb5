Unukalhai-LUMI architecture
===========================

The block is one synchronous design on a 480 MHz clock, twelve cycles per 25 ns crossing. A
triplicated phase counter locked to ``bx_strobe`` schedules every memory access, so the crossing path
has no handshakes. Each unit boundary carries at most one ``valid`` pulse per crossing, and the crossing
context (bunch, orbit, nibble tag, restart, discard, run, all-invalid) travels in the same registers as
the data. Only the record output has flow control. ``NUM_SLOTS`` sets the memory depth: 4096 for the
product and synthesis, 256 for place and route, 8 for the formal proofs.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Contents
   * - ``ulm_cmd_rx``
     - Serial decoder with the code table, triplicated fast-command decoders and length counter,
       surveillance counter, idle guard, read-back shifter and line-busy count, triplicated scan-step
       register and the flush pulse.
   * - ``ulm_orbit_seq``
     - Triplicated phase, bunch, orbit and nibble counters, BCR classification and adoption, strobe
       check and relock, crossing context. The pending scan step, step number and step-uncertain
       flags sit in ``ulm_orbit_scan``.
   * - ``ulm_port_rx``
     - Eight delay lines of 64 x 141 bits, parity and tag checks, channel masks, per-port error state,
       parity of the masked word.
   * - ``ulm_group_reduce``
     - Leading-edge detection, bin windows, 32 group masks, hit counts and zero flags, checks of the
       port word, held bin 7 and edge terms. First-edge bin counts, pair coincidences and out-of-time
       counts for the auxiliary histogram, and out-of-time counts per group for the background
       counters.
   * - ``ulm_hist_acc``
     - Four histogram banks with SECDED, read-modify-write pipelines with count and word checks,
       triplicated crossing control, read-and-restart, poison.
   * - ``ulm_aux_hist``
     - One 256-bit word per bunch in three SECDED codewords (leading-edge bins, coincidence and
       out-of-time counts), read-modify-write with the histogram's restart, poison and check rules.
   * - ``ulm_bkg_count``
     - Two banks of 32 out-of-time sums with parity, one per nibble tag parity, the hand-over of the
       ended bank to the formatter in the restart orbit, triplicated control.
   * - ``ulm_mu``
     - Three log pipelines, gains, plausibility, reciprocal averaging of the bunch and of its four
       template classes, integrals, median and stray mask, the template selection taken at the readout
       start. The front end and the bunch path are built twice and compared.
   * - ``ulm_afterglow``
     - Four series, one per template, each with four MAC lanes, a 128-entry history window and
       per-lane coefficient rotators. The class RAM with its writer tag, the combination in two copies,
       pedestal divider.
   * - ``ulm_formatter``
     - Two record slots with their header fields, integrals, untrusted bitmaps, background sums and
       auxiliary RAMs, slot guard and progress bound, header and trailer, auxiliary section decode,
       CRC-32, AXI4-Stream master.
   * - ``ulm_regfile``
     - Triplicated configuration with refresh, coefficient store in three copies with scrubber,
       status and counters.
   * - ``ulm_err_mgr``
     - Four error maps indexed by nibble tag, event counters, recovery policy, March C- self-test of
       every RAM.

The shared pieces sit in ``rtl/common``: the package, one interface per unit boundary, the RAM wrapper
``ulm_sram_sp``, the SECDED encoder and decoder, ``ulm_tmr_copy``, ``ulm_tmr_reg`` and ``ulm_vote3``.
The package also holds the reciprocal table (``group_reciprocal``, round(65536 / n) for n of 1 to 32
and 0 otherwise), which the mu unit's averages and the afterglow combination share.

Crossing schedule
-----------------

Phases 0 to 10 carry every fixed-phase action and RAM access. Phase 11 is kept free because the
sequencer holds it for a late strobe and skips it for an early one, so a crossing lasts 11 to 23 cycles.
Every unit finishes a crossing's work within 11 cycles and acts only on phases 0 to 10 or on ``valid``
pulses.

- Each histogram bank reads, reads, writes and writes in four fixed phases: bank b reads in phases 2b
  and 2b+1 and writes in 2b+3 and 2b+4, so bank 3 ends in phase 10. Readout words therefore reach the
  mu unit one per cycle in phases 2 to 9, at most 8 words (32 zero counts) per crossing.
- Each delay line reads and writes once per crossing.
- The log pipelines take one value per cycle each, 36 per crossing for 32 zero counts.
- A histogram word is touched once per orbit, at least 80 crossings apart, and its read-modify-write
  ends inside its crossing, so there is no read-after-write hazard.
- The auxiliary histogram takes the same active crossing as the accumulator. It reads in phase 3,
  decodes in 4, adds in 5 and writes in 7. A restart word leaves in phase 5, three cycles after the
  mu unit's slot claim of the same crossing (phase 2), so the formatter always knows the slot first.
- The background counters take the same active crossing too. They add the 32 counts in phase 2, and in
  each of the 32 crossings of a hand-over they read and clear one sum of the other bank in phase 5. The
  sum reaches the formatter in phase 6, after the claim.
- The afterglow class RAM is written once per crossing of a readout, beside the bunch's slot write,
  and read once per step of a correction. A correction ends before the next readout starts, so
  the two never meet in normal operation.

Memories
--------

Every RAM sits behind ``ulm_sram_sp``, which adds the self-test port. An array of up to 4096 bits is
built from flip-flops. A larger one is tiled from ASAP7 fakeram macros, chosen by word width and
stacked in rows by depth. Each row of macros gets its own enable and write enable, gated by the row
bits of the address, so no macro pin loads the shared enables. Data sit in the low bits of a RAM word
and the SECDED check bits above them.

.. list-table::
   :header-rows: 1
   :widths: 26 16 22 18 18

   * - RAM
     - Words x bits
     - Macro
     - 4096 slots
     - 256 slots
   * - Histogram bank (4)
     - 2 x ``NUM_SLOTS`` x 128
     - ``fakeram_256x128``
     - 32 per bank
     - 2 per bank
   * - Delay line (8)
     - 64 x 141
     - ``fakeram7_64x256``
     - 1 per port
     - 1 per port
   * - Record slot (2)
     - ``NUM_SLOTS`` x 39
     - ``fakeram7_2048x39``
     - 2 per slot
     - 1 per slot
   * - Coefficient copy (3)
     - 400 or 280 x 32
     - ``fakeram7_256x32``
     - 2 per copy
     - 2 per copy
   * - Auxiliary histogram
     - ``NUM_SLOTS`` x 256
     - ``fakeram7_256x256``
     - 16
     - 1
   * - Slot auxiliary RAM (2)
     - ``NUM_SLOTS`` x 256
     - ``fakeram7_256x256``
     - 16 per slot
     - 1 per slot
   * - Afterglow class RAM
     - ``NUM_SLOTS`` x 96
     - ``fakeram_256x128``
     - 16
     - 1

The three codewords of an auxiliary word fill the 256 bits exactly (88 + 88 + 80). Each slot keeps
them as read, check bits included, and the sender decodes them again when it sends the section, so
an upset while a record waits shows in the word's status.

The delay line wastes 115 bits of each macro word, and the class RAM 32. We accept this because the
macro set has no narrower 64-word macro and no 96-bit one. With four templates the coefficient copy
no longer fits in 4096 bits at 256 slots, so the layout build carries the 256 x 32 macro as well.

Afterglow templates
-------------------

Groups of one chip can sit on straws whose afterglow differs in length, gas gap or position, so a
single response for the bunch average under- or over-corrects some of them. The block therefore holds
four templates, and each group selects one. The correction is linear, so we correct per template
class rather than per group. Thirty-two per-group recursions would need 128 MAC lanes and 32 windows,
and four classes need 16 lanes and four windows. The afterglow unit never reads the selection, because
the class sizes travel with the class values.

In the mu unit:

- The selection is copied into a triplicated register when a readout starts. Each bunch path copy
  registers one group mask per class from the voted selection, which keeps the class decode off the
  lane sums. A lane counts in class t when it counts in the bunch sum and its group selects template
  t, so the class lanes apply the same validity, exclusion, zero and gain tests as the bunch.
- Beside the bunch sum, each copy keeps four class sums and counts and runs four more reciprocal
  multipliers in step with the bunch's own. An empty class takes the bunch's own sum and count, so its
  average comes out as raw mu through the same multiply and rounding.
- The class values are compared between the copies with the raw value, and copy 0 sends them on
  ``ulm_cls_if`` beside the slot write. ``cls.start`` goes out with the slot claim, so a nibble dropped
  for lack of a slot writes nothing.

In the afterglow unit:

- The class RAM (``ulm_afterglow_class``) encodes a word before its write register and keeps the
  write enable, the bunch and the writer tag in ``ulm_tmr_reg``. A step reads the word of its bunch
  when it issues, and the decoded word arrives two cycles later.
- One class RAM is enough, because a nibble's readout starts at least 16 orbits after the one before
  and the correction of that one has ended first. A readout start outside idle, a write that meets a
  read and a job whose tag is not the writer tag all fault the unit, so no job reads another nibble's
  values.
- Four copies of ``ulm_afterglow_datapath`` run in lock step from one step sequencer, one slot access
  and one coefficient fetch. The reload fills the coefficient rings one template after another, and
  ``stat.ag_reload`` is high while the unit is in ``AG_LOAD``, where the register file refuses
  template writes.
- The combination (``ulm_afterglow_combine``) rounds the four pass-final values, weights them by the
  class sizes, adds, scales by the reciprocal in four 4-bit slices, adds the slices and rounds, in six
  pipeline stages. The class counts are summed and tested in the rounding stage, so that their
  registers load only the products. A bunch with one class or none takes the single class value
  directly, so the scaled path sees a total of at least two and keeps only the low 16 bits of the
  table value. A total above 32, which only a corrupted class word gives, is clamped to 32 before the
  table. The shortest step is 8 cycles, so one bunch is in it at a time. The combination is built
  twice as kept instances and the copies are compared before the slot write. The second copy feeds the
  pedestal's second sum.
- A check that fails inside series t sets a triplicated sticky mark of that series for the job. Only
  the bunches whose value took a marked series are written untrusted, because in the reset state
  series 1 to 3 feed no output and an upset there must not flag any bunch.

The write-back takes the raw value from the slot word, and the recursion takes its inputs from the
class RAM. A slot word error therefore stays with its own bunch, and a class RAM error is carried by
the recursion to later bunches.

Protection
----------

Triplication
~~~~~~~~~~~~

Configuration and the sequencer's counters use ``ulm_tmr_reg``: three copies, a voter and the voted
value written back to all copies every cycle, so one upset is outvoted and repaired in the next cycle.
Each copy is its own ``ulm_tmr_copy`` module, kept through synthesis and layout, because synthesis
would otherwise merge three flip-flops with the same clock, reset and next value and remove the voter.
The stray mask and strike counters are triplicated in the same way.

The coefficient store is held in three copies. Each copy holds template 0 (64 words), the gains (16
words), the filling mask (``NUM_SLOTS`` / 32 words) and templates 1 to 3 (64 words each), in that
order, so the first three blocks keep the addresses they had with one template. That is 400 words at
4096 slots and 280 at 256. Reads are voted word by word, and a background scrubber writes the voted
word back to all three. The scrubber's state, address, data and cancel flag are triplicated too,
because its write reaches every copy at once. The mu unit and the afterglow load working copies once
per nibble, so an upset in a working copy lasts at most one nibble. After a hardware reset the store
writes 0 to every word of the three copies, one word per cycle, before any client or the scrubber may
read it. Without that the scrubber compared copies that had never been written, and the synthesized
netlist from x never sent a record. The sweep's state is triplicated as well, because a sweep ended
early would leave a word that outvotes a later write.

SECDED
~~~~~~

Histogram words use an extended Hamming code of 120 + 8 bits and slot words one of 32 + 7 bits. A
single-bit error is corrected and, in the histogram, scrubbed by the write-back. A double-bit error in a
normal crossing poisons the word (zero counts 8191) until its restart, where it is read out, excluded
and listed. A double-bit error in a slot word is counted and its bunch recorded.

Accumulation path
~~~~~~~~~~~~~~~~~

Between the delay line and the histogram write the data lives for less than a crossing, so we check
it with parity bits instead of triplicating it. Each bit is formed from the logic that feeds a
register and checked after the register's last use, so a flip in the data or in the bit gives a
mismatch:

- The port receiver forms one parity bit per port over the masked word and the port's error and
  edge-clear flags, in the cycle of the line check. The reducer checks it where it reads the word, and
  checks the held bin 7 and the registered edge terms against bits of their own.
- A port that fails in the reducer is zeroed for that crossing, and the reducer sends the failure back
  to the port receiver. The receiver puts the port in error and raises ``EV_PORT_PARITY`` for the
  crossing, so the record shows exactly a port parity error.
- The reducer forms one parity bit per group over the count and zero flag. The bank checks it in the
  add cycle, together with a parity bit over the decoded old word, and on a failure writes the sum
  with check bits 0 and 1 flipped. The word then reads as a double-bit error.
- The auxiliary values follow the same scheme. The first-edge and out-of-time terms of each channel
  share the port's edge parity bit, and each per-port count carries a parity bit of its own into the
  stage that sums them. That stage checks only the counts that it adds, so a flip in the count of a
  port that ``LE_SCAN_PORTS`` or a port error leaves out flags nothing. Each summed value leaves with
  a parity bit that the auxiliary histogram checks in its add cycle. A failure spoils check bits 0
  and 1 of all three codewords.

The context and valid bit that travel with the data are not covered by those bits, because a wrong
bunch or restart moves the counts rather than changing them. We keep them in ``ulm_tmr_reg`` at every
stage instead (the port receiver's input and output, the reducer's edge and output stages), with the
reducer's port error flags, and each stage's copies take the vote of the stage before. The port
receiver's line pointer, delays and error state are held the same way. In the bank, the double-bit
flag of the decoded word is compared with the stored status of the word, which the decoder sets to
ECC_UNCORR exactly when it raises the flag.

The pending and active crossing stages of the accumulator keep their control (valid, bunch, tag,
restart, discard, readout flags) in ``ulm_tmr_reg``, and so do the nibble port flags, the restart
history and the readout header. The banks carry no copy of bunch, port or valid
down their pipelines. Each stage decodes its slot from the voted phase and takes the bunch from the
active stage, which holds still from phase 10 of one crossing to phase 10 of the next. The checks
add no pipeline stage, so the bank still reads, reads, writes and writes in phases 2b to 2b + 4.

At 4096 slots a bank is tiled from 32 macro rows, so its enable, write enable and address each drive
32 macro pins. The bank therefore decodes its RAM command one cycle ahead, from the next phase and the
value the active stage takes at the end of the cycle, and holds it in its own ``ulm_tmr_reg``. The
macros are driven from that voter with the whole cycle for the fan-out. The next phase is simply the
following one up to phase 10. After phase 10 the sequencer may hold phase 11 or go straight to 0, so
bank 0 arms its read of port 0 in phases 10 and 11 and issues it only when the phase is 0. That one
enable still passes the phase compare, which adds a few gates ahead of the row enables. The bound
checker compares the registered command with the schedule decoded from the phase in every cycle.

The direction of a relock comes from the strobes minus the crossings since the strobe was last
aligned, a saturating count in a triplicated register of ``ulm_orbit_phase``. Counting the strobe
that relocks, a balance of zero or below holds phase 11 and a balance of one skips it. Only a larger
balance leaves the choice to the phase.

Error attribution
~~~~~~~~~~~~~~~~~

Every detection is sent to the error manager as an event with the nibble tag of the crossing, or of
the nibble whose data it concerns. Histogram readout events carry the previous tag, and BCR flags the
tag of the expected position, except an adopted early BCR, which carries the tag of its own crossing.
The error manager keeps one map per tag and hands it to the formatter for the record, which keeps a
fault inside the nibble it struck.

The BCR check keeps a count of the early BCRs of a run pending against the next expected position.
From the expected crossing on, or from an adoption that moves the count past it, one ``EV_BCR_EARLY``
per crossing leaves with the tag of that position held until the count is empty. A BCR frame lasts
eight crossings, so the early window of the longest orbit holds at most 256 of them, and the count
saturates there. Its events therefore end well within the L/2 crossings after the expected position
in which a late BCR is still charged to the same nibble. A missing BCR sets the anomaly whether or
not its expected position lies in a run, and the run bit only decides whether ``EV_BCR_MISSING`` is
raised.

A map is held from the end of its nibble until the sender asks for it. The formatter derives the held
tags from its slot control, and the error manager passes them, voted, to the sequencer, which holds
back orbit-start commands that would reopen a held tag. A boundary never waits, so when the sink
stalls one record for three nibbles the boundary's opening keeps the held map, and the map takes the
new nibble's number and first orbit once it is released.

Scan steps
~~~~~~~~~~

A ``SCAN_STEP`` frame has the read frame's length and checks, so the decoder needed only a third
payload kind. The command receiver passes every well-formed step and every flush to the sequencer,
releases of a busy line included, and the sequencer decides what the scan mode makes of them. The step
number, the pending step and both step-uncertain flags are one triplicated register in
``ulm_orbit_scan``, beside the sequencer's counters. The same register holds a one-cycle flag for a
step that acted without opening a nibble, which the register file counts in ``RFC_STEP_IGNORED`` with
the steps received in scan mode off.

A step is one more orbit-start command, with one difference: a pending step also acts at a boundary,
where it turns the boundary's restart orbit into a discard restart. The restart orbit still sweeps
every word once, so the histogram, auxiliary histogram and read-and-restart proof see nothing new. A
step that arrives inside a restart orbit reaches no orbit start before that orbit ends, so the
readout is never cut.

The step number reaches the record through the error map rather than through the crossing context. The
sequencer raises ``EV_SCAN_OPEN`` with the new nibble's scan word right after ``EV_NIB_OPEN``, and
``EV_STEP_UNCERTAIN`` for each flush in scan mode during a run. The map keeps the word as record word
17 with its own parity bit, and a reopening of a held tag stores it beside the nibble number and first
orbit. This keeps the step with the nibble's tag through a held map, a drop or a soft reset, as every
other per-nibble fact already is.

Fault detection and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

State that lives for a nibble in the formatter carries parity: each slot header field, each word of
the map copy, each integral and each 32-bit word of the untrusted bitmap. The checks run on the send
path, where a failing word is sent as stored, as ``INT_POISON`` or as all ones and the trailer says so.
The error maps carry a parity bit per word that follows every update, so an upset survives until the
hand-over check.

Control state uses codes with a Hamming distance of two (slot states, send control, sender sections),
and the slot pointers, tags and the recovery-pending flag are triplicated with ``ulm_tmr_reg``. The
sender's counters and pointers carry parity checked in every cycle. The sender's registers that decide
which words leave and how the record ends are triplicated with refresh as well:

- the three descriptor stages (valid, section and word index)
- the valid and CRC flags of the word register
- the record-open and cut flags
- the flag that the read of the held auxiliary codewords returned
- ``record_bad`` and ``fail_raised``, held together in ``u_record_flags``

A flip of ``record_bad`` would invert a good record's CRC word, so the sink would drop the record, and
a flip of ``fail_raised`` would drop or repeat the record's ``EV_PARITY``.

A slot guard (``ulm_fmt_guard``) finds impossible slot combinations and keeps the progress bound.

The mu unit's datapath lives only a few cycles per value, so it is checked by duplication rather
than by parity. Its front end (readout registers, input FIFO, unpack buffer and the three log and
gain lanes) sits in ``ulm_mu_front`` and its bunch path in ``ulm_mu_bunch``, each instantiated twice
and kept as separate instances in synthesis so that the copies are never merged. The lane outputs and
the slot writes of the two copies are compared. A disagreement marks the bunch untrusted and poisons
the group, as a gain parity failure does, and a disagreement on a bunch close faults the unit. The
adder inputs of the integrals carry a parity bit from the lane value, and the integral output
register is compared with a second register, whose mismatch faults the unit. This costs a second
input FIFO of 16 words and three more lanes, but no pipeline stage, so the drain time is unchanged.
When the copies were added, the 256-slot build of ``make synth`` grew from 58,136 to 62,051 um2 of
cell area (6.7%) and from 42,161 to 48,845 registers, and the worst path ending in the mu unit had
95 ps of slack with ideal clocks. These figures were not measured again on this release.

Each processing unit reports a fault on its own ``ulm_rcv_if`` line and waits. The error manager
counts it, marks the map of its tag and, at the first crossing of the next restart orbit, sends one
``reinit`` pulse to the mu unit, the afterglow unit and the formatter. The readout of that restart orbit
reaches the mu unit later, so it finds every unit idle. The sender does not wait for a boundary: it
closes a faulted record at once with the CRC of the words already accepted, and the sink drops the
short record.

The untrusted bitmap stays in flip-flops, outside ``ulm_sram_sp``. Each slot's bitmap is 4,096 bits at
4,096 slots, so the wrapper would build it from flip-flops too, and with a parity bit per word it would
pass the limit and map to macros 33 bits wide, which the set does not have. The bitmap is written one
bit at a time, and the macros have no write mask, so every flag would also need a read-modify-write.
The 128 parity bits per slot sit beside the bitmap. Self-test does not cover it, because it holds no
RAM cells, and the mu unit rewrites every word of it in each fill.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Budget
     - Use
     - Limit
   * - Histogram bank slots per crossing
     - 4
     - 11
   * - Auxiliary RAM slots per crossing
     - 2
     - 11
   * - Delay line slots per crossing
     - 2
     - 11
   * - Log values per crossing
     - 32
     - 36
   * - Afterglow recursion latency, K = 128
     - 8 cycles
     - step of 32 cycles
   * - Afterglow combination per bunch
     - 6 cycles
     - step of 8 cycles or more
   * - Nibble end to last word, L = 4096, K = 128, every section on
     - about 349,600 cycles (estimate)
     - 400,000
   * - Record at 90% sink stall, every section on
     - about 371,300 cycles (37,109 words)
     - 256 x L x 12 cycles per nibble
   * - Slot held at n = 4, L = 4096, K = 128, 90% sink stall, every section on
     - about 684,000 cycles (readout, correction, about 371,500 of sending)
     - 16 x L x 12 = 786,432 cycles per nibble
   * - Command line per orbit
     - 8 + 64 + 8 crossings
     - L >= 80

Every use in the table is computed from the schedule or estimated. ``scan_n4_stall_90_full_orbit``
runs the n = 4 case and drops no nibble, but it does not measure how long a slot is held. The latency
splits into readout (49,152 cycles), correction (2 x 4096 x 32 = 262,144), port delay up to 756, the
reloads and the pedestal divide, and a record of 37,109 words with both sections (4309 with neither).
Before the templates ``aux_latency_k128_full_orbit`` measured 348,802 cycles on the simulator. The
store answers one client read in about four cycles, so the reload of 256 template words instead of 64
adds about 770 cycles, which gives the estimate of about 349,600. ``tpl_latency_k128_full_orbit``
measures it with four distinct templates against the 400,000 limit.

The three added series bring 12 MAC lanes, three history windows and three sets of coefficient
rotators with their parity bits. The plan had put them at about 14,000 to 15,000 flip-flops and the
afterglow unit at about 17,500. ``make synth`` of the layout build, run on the templates' RTL before
the shared reciprocal table, kept 28,526 flip-flops in the afterglow unit, which holds the four
series, the class RAM's hold and write registers and both copies of the combination, and 25,520 in the
mu unit, where the four class sums, reciprocals and multipliers of both bunch copies add about 5,000.
The whole layout build kept 91,463 flip-flops.
