Design review
=============

The plan was reviewed against the requirements before design work started, by working concrete cases
through it and recomputing its budgets (DR-1 to DR-11). A second review of the resulting design found
five more cases (R2-1 to R2-5). The rows from R3 on were added while the fault protection was extended.
R3-mu, R3-seq, R3-ag and R3-fmt come from the reviews of each unit's protection, R3-ver from a failing
test, R3-ups from the upset campaign, and R4, R5 and LR from later reviews, tests, proofs and synthesis.
The TR rows come from the review of the afterglow templates, made before their design work started.

Every finding below was fixed in the plan, the specification, the RTL or the testbench unless the fix
column says otherwise. Every test named in the last column is in ``dv/tests.list``, and a row that no
test or run covers says so.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Run disable lands while the last nibble is still being corrected. A self-test or a filling-mask
       or orbit-length write shortly after passes a guard of "run stopped, nothing being sent",
       overwrites the slot and the coefficient store, and the record leaves wrong with a good CRC.
     - serious
     - An idle state (run stopped, no readout pending, mu and afterglow idle, both slots FREE) with a
       status bit. Configuration and coefficient writes and self-test are accepted only when idle,
       otherwise refused and counted. Run enable is refused during self-test, and self-test leaves the
       coefficient store zero.
     - ``stop_then_selftest_refused``, ``cfg_write_refused_busy``
   * - DR-2
     - The pedestal needs corrected mu of empty bunches that the last pass produces only at its end.
       Subtracting it later from stored rounded values changes the rounding, so model and RTL differ.
     - serious
     - The last pass stores mu_c' in signed Q4.11. The pedestal is the rounded mean of mu_c' over empty
       bunches, and the formatter subtracts it with saturation on the send path.
     - ``abort_gap_k_above_orbit``, ``filled_bunch_last_slot``, ``tb_afterglow``
   * - DR-3
     - One flipped bit in a write opcode hides the frame length, and the decoder finds a soft reset or
       nibble start inside the data field.
     - serious
     - After any flush the decoder waits for 8 idle crossings, more than the longest zero run inside a
       frame. No opcode appears in a misaligned window. The proof covers two frames with idle around
       them and one flip anywhere.
     - ``make formal`` (bounded proof of two frames with one flip), ``tb_cmd_rx_flip``, ``tb_cmd_rx``
   * - DR-4
     - A double-bit error in a single SECDED coefficient store is reloaded every nibble and cannot be
       rewritten during a run, so a bad gain corrupts raw mu unflagged.
     - serious
     - Three copies with word-wise vote and a scrubber. Working copies are reloaded every nibble.
     - ``coefficient_copy_upset``, ``tb_regs``
   * - DR-5
     - A double-bit error at the restart of the only filled bunch pushes one group's integral out of
       band, breaks its readmission streak, and the next nibble averages 31 groups unflagged. Port
       errors do the same.
     - serious
     - Groups that are not clean in a nibble are left out of the median, and their strike counts and
       mask bits are frozen. With too few clean groups nothing is updated.
     - ``stray_readmission_with_faults``
   * - DR-6
     - At very short orbits BCRs alone fill the command line, other frames displace BCRs, and after one
       flipped bit framing never finds an idle point.
     - serious
     - Minimum orbit length of 80, checked at run enable. The small-size proofs drive BCR straight into
       the sequencer.
     - ``short_orbit_run_refused``, ``run_refused_short_orbit``
   * - DR-7
     - Two reads back to back make two chips drive the read-back line at once, or find one chip's
       shifter busy.
     - moderate
     - Every chip decodes every read and keeps a 38-crossing busy count. A read that would overlap is
       refused by every chip and counted. Reads must be 36 crossings apart.
     - ``back_to_back_reads``, ``read_back_to_back``, ``tb_cmd_rx``
   * - DR-8
     - The strobe moves and stays moved. Relocking only at run start or soft reset leaves every later
       nibble invalid.
     - moderate
     - Relock when two consecutive strobes agree on a new phase, without losing or repeating a
       crossing. All mismatches of one relock go to the nibble of the first.
     - ``strobe_late_1``, ``strobe_late_11``, ``strobe_shift_relock``
   * - DR-9
     - A BCR one crossing late at a nibble boundary flags one nibble missing and the next late, two
       flags for one fault.
     - minor
     - Classify each BCR against the nearest expected position, decide missing when its window closes,
       and charge the flag to the nibble of the expected position.
     - ``bcr_misplaced_at_boundaries``, ``bcr_early_late_missing``, ``bcr_early_in_restart_orbit``
   * - DR-10
     - With K > L two passes leave most wraparound terms at zero, about 300 LSB off the cyclic result.
     - minor
     - 1 + ceil(K/L) passes, which is two when K <= L.
     - ``abort_gap_k_above_orbit``, ``tb_afterglow``
   * - DR-11
     - With all banks reading in the same phases the zero counts arrive in two bursts and the log
       pipelines need a large skid buffer.
     - minor
     - Stagger the bank phases so readout words arrive evenly.
     - ``a_input_no_overflow`` of the mu checker in ``counting_exact_full_rate_stalled`` and ``tb_mu``
   * - R2-1
     - Synthesis merges the three copies of a triplicated register (same clock, reset and next value)
       and removes the voter, so an upset is no longer outvoted.
     - serious
     - Each copy is its own ``ulm_tmr_copy`` module, kept through synthesis and layout. Single-copy
       flips are repeated on the synthesized netlist.
     - ``make synth`` keeps every ``ulm_tmr_copy`` instance. ``make netlist-flips`` lists the
       flip-flops of each copy from the netlist and flips 12 of each triplicated register (run on the
       previous release, not on this one).
   * - R2-2
     - Relocking to an early strobe by stretching phase 11 skips one strobe period, so a crossing is
       lost and the counts of its nibble are short.
     - serious
     - Stretch phase 11 only for a late strobe. For an early one, skip the free phase 11 until aligned.
     - ``strobe_late_11``, ``strobe_shift_relock``
   * - R2-3
     - A port error on a nibble's last crossing forces its bin 7 to zero, so a pulse that runs on into
       the next nibble's first crossing shows a false leading edge at bin 0. That nibble then depends
       on the previous one's error.
     - moderate
     - Bin 7 of the previous crossing is taken as zero in the first crossing of every nibble, whatever
       the previous crossing held.
     - ``port_parity_error_last_crossing``
   * - R2-4
     - A group with N0 = 0 enters the bunch average as 16.0 without a flag.
     - serious
     - Such a group is left out of that bunch's average, and the bunch is set in the record's untrusted
       bitmap.
     - ``counting_exact_full_rate_stalled``, ``tb_mu``
   * - R2-5
     - Upsets in the flip-flops of the mu and afterglow units (stray mask, working coefficients,
       history window) are neither corrected nor flagged.
     - serious
     - Stray mask and strike counters are triplicated with refresh. The working gains and integrals of
       the mu unit and the coefficients, history and sums of the afterglow carry parity (R3-mu-1,
       R3-ag-1).
     - ``tb_mu`` (upset in one stray-mask copy), ``gain_parity``, ``mu_integral_parity``,
       ``afterglow_history_parity``, ``tb_afterglow``
   * - R3-mu-1
     - An upset in the mu unit's gain working copy or in a group integral changes the averages, the
       integrals and the stray mask of the nibble without a flag.
     - serious
     - Parity per gain and per integral part, checked at every read, with exact marking rules:
       bunches that read a failing gain are untrusted and its group left out, failing integrals are
       sent as ``INT_POISON`` and their groups are not clean. One ``EV_PARITY`` per word and nibble.
     - ``tb_mu`` (gain upset before a readout, mu and hit integral upsets during one, clean nibble
       after each)
   * - R3-mu-2
     - An upset in a state machine or counter of the mu unit (nibble state, word counter, drain
       counter, FIFO pointers, stray step) skips or repeats words, bunches or integral writes
       without a flag, or locks the unit.
     - serious
     - Parity on every state machine and counter, checks of impossible combinations, a bunch order
       check, and a progress bound of L + 32 crossings. Either raises the unit's fault, which stops
       its slot and stray writes until the reinit. Context, claim and loader state are triplicated.
     - ``tb_mu`` (nibble state upset mid-readout, unreachable stray state, stalled readout, counter
       upset while idle, each followed by a reinit and an exact nibble)
   * - R3-mu-3
     - A flip in the progress counter raises a timeout in a healthy unit and drops its nibble.
     - moderate
     - The progress counter and the fault state are held in three voted copies.
     - ``tb_mu`` (one counter copy set to all ones during a readout, no fault)
   * - R3-mu-4
     - The stray update ran about 20 cycles after the drain, so a fault later in the same readout
       dropped the nibble but kept its stray update.
     - moderate
     - The update waits and is applied in the hand-over cycle, only when the unit has not faulted.
     - ``tb_mu`` (unreachable stray state, mask checked after the reinit)
   * - R3-mu-5
     - A readout that starts while the gain copy is still loading buffers its words in the 16-word
       input FIFO. A load of 16 words at a few cycles each outlasts it, so words are lost. Normal
       operation loads after each restart orbit and never meets this, but a reinit right after a
       late fault did in the unit testbench.
     - moderate
     - Not reachable with one fault at normal timing, because the unit faults at most L + 32 crossings
       after its readout starts, still loads while faulted, and keeps the gain copy over the reinit,
       so the copy is ready long before the next readout. If it were reached, the bunch order check
       would turn the lost words into a unit fault, so nothing is sent wrong.
     - ``tb_mu`` waits for the load before its reinit after the stalled readout
   * - R3-mu-6
     - The log lanes and the average multiplier kept their values over a soft reset or reinit. A
       readout starting within about 15 cycles would have received them as its first values.
     - moderate
     - Their valid pipelines are cleared by the soft reset and the reinit, and the multiplier's by
       the clear of the bunch stage.
     - ``tb_mu`` (reinit three cycles after a fault, next readout right after it)
   * - R3-seq-1
     - One flipped bit in a pending soft reset, nibble start or ECR flag, in the crossing plan or in the
       orbit geometry of the sequencer reaches all three counter copies when a crossing ends. It gives a
       spurious soft reset, or renumbers every later orbit or nibble.
     - serious
     - Every sequencer register that outlives a crossing is triplicated with refresh, including the
       relock state, the BCR classification and the event valid bits. Geometry and plan are recomputed
       from voted state in every cycle into triplicated registers.
     - ``seq_upset_outvoted``
   * - R3-seq-2
     - The remainder of ``bc_offset`` mod L is held until the configuration changes, so one flipped bit
       moves every later adoption.
     - serious
     - The division and its result are triplicated with refresh.
     - ``seq_upset_outvoted``
   * - R3-seq-3
     - A jump to bunch 0 in the last orbit of a nibble, or a strobe slip whose first mismatch lies in the
       last crossing of a nibble, marks the next nibble all invalid. The struck nibble, whose last context
       has already left, is sent as valid.
     - serious
     - An orbit start right after a marked crossing neither ends the nibble nor lets a command act, so
       the marked nibble runs to the next orbit start and the next nibble opens clean.
     - ``bcr_jump_at_nibble_end``, ``strobe_slip_at_nibble_end``
   * - R3-seq-4
     - A flipped bit in the command receiver's single write pulse replays the last write's data to the
       last address read, and one in the read-back count or enable drives the shared line outside the
       read-back window.
     - serious
     - Sample strobe, surveillance counter, line-busy count, register access and read-back control are
       triplicated with refresh, and the read-back outputs are rewritten in every crossing. The read
       data and the read-back shifter are triplicated as well. The frame's data registers are left
       single, because the code table and parity bound a flip there to its frame.
     - ``tb_cmd_rx`` (control upsets), ``cmd_upset_*``, ``make formal``
   * - R3-ag-1
     - An upset in the afterglow unit's state, step, bunch or pass counter or coefficient fetch makes
       the job run a wrong schedule or never end, without a flag.
     - serious
     - State codes of even weight, parity on the job settings, counters and fetch state, checks of
       impossible combinations and a progress bound. A fault stops every slot write and is held on the
       recovery port until reinit.
     - ``tb_afterglow`` (state, bunch, pass and divider-step upsets, a stalled coefficient load, a
       bare reinit), ``afterglow_illegal_state``, ``afterglow_stall_timeout``
   * - R3-ag-2
     - An upset in a working coefficient, history entry, filling-mask word, pedestal sum, pedestal
       divider or multiply-accumulate stage changes corrected values without a flag.
     - serious
     - Parity per word, a residue check modulo 3 on every step sum and a second pedestal divider. The
       first failure of a job raises one ``EV_PARITY``, which sets ``ag_parity``.
     - ``tb_afterglow`` (ring, history, filling-mask, quotient, accumulator and lane-sum upsets)
   * - R3-ag-3
     - An upset in the raw value or bunch of a result, between its slot read and its write, puts a
       wrong raw value into the record.
     - serious
     - Parity travels with the value from the read to the write. A result that fails is not written,
       so the bunch keeps the raw value of the fill.
     - ``tb_afterglow`` (result upset, every raw value compared)
   * - R3-ag-4
     - A pedestal mismatch is found only when the division ends, and the formatter can take the map
       before the event reaches it.
     - moderate
     - The job ends only after the unit's events are out.
     - ``tb_afterglow`` (the parity event precedes ``done``)
   * - R3-ag-5
     - An upset in the slot write address, data or flag, or in the pedestal add flag or value, still
       changes the record without a flag. Each lives one cycle per step or per bunch.
     - moderate
     - The slot write is triplicated, and the pedestal copy has its own add flag and value, so
       a flip is outvoted or shows as a pedestal mismatch.
     - ``ag_upset_slot_*``, ``ag_upset_pedestal_*``
   * - R3-ag-6
     - A reinit pulse raised by one flipped bit while the afterglow unit runs ends its job without
       ``done``, so the slot in CORRECT waits until the next reinit.
     - moderate
     - None in the afterglow unit. The error manager raises reinit only at a restart orbit after a held
       fault, and keeps the pending flag and the reinit pulse in three copies.
     - ``tb_regs`` (reinit timing, one flipped copy of the pending flag), ``tb_afterglow`` (the unit's
       response to a bare reinit). No directed test flips a copy of the reinit pulse.
   * - R3-fmt-1
     - A nibble dropped at a recovery, or whose record is cut, takes the skip count of its own header
       with it, so the next record under-reports the nibbles lost since the last whole record.
     - moderate
     - The dropped or cut slot gives its header's skip count back to the counter, with one more for
       itself. A slot flag, triplicated, tells whether the slot holds a nibble whatever its code.
     - ``tb_formatter`` (reinit of a FILL and a CORRECT slot, sender faults)
   * - R3-fmt-2
     - With binary slot codes one flipped bit moves a slot between legal states (FREE to FILL, READY
       to CORRECT), and stale slot contents can be sent with a good CRC and no flag.
     - serious
     - Slot, send-control and sender section codes have even parity, so one flip gives an unreachable
       code. The slot guard also checks the pairings of slots, pointers and the running job.
     - ``tb_formatter`` (flipped READY slot, flipped sender and send-control states)
   * - R3-fmt-3
     - Draining the skid FIFO after a sender counter upset can repeat or lose words, so a CRC taken
       when words enter the FIFO need not match what the sink received.
     - moderate
     - A cut flushes the words inside the sender and closes the record with a second CRC kept over the
       words the sink accepted.
     - ``tb_formatter`` (index parity, section and send-control upsets mid-record)
   * - R3-fmt-4
     - A unit that faults during a readout waits for the next nibble boundary, so the formatter's own
       FILL bound passes meanwhile and the fault is counted twice.
     - minor
     - The formatter's progress bound is paused while a recovery is pending.
     - ``tb_formatter`` (bound held by the pending flag)
   * - R3-fmt-5
     - The error maps are rewritten in every cycle, so a parity bit computed from the new word would
       hide an upset after one cycle, long before the hand-over check.
     - serious
     - Each word's parity carries its error forward until the map is cleared or opened.
     - ``tb_regs`` (flipped map bit, handed over with ``parity`` set)
   * - R3-fmt-6
     - A flip of the idle send-control state drops the READY slot that the send pointer names,
       although no record had started. The nibble is counted in the skip count, not lost silently.
     - minor
     - The send-control state and the sender start are triplicated.
     - ``fmt_upset_*``
   * - R3-fmt-7
     - The block counters, the sender's descriptor and word registers and the map output register are
       not protected. One upset changes one count or one record word without a flag.
     - minor
     - The sender checks every record word up to the stream and sends a failing record with an
       inverted CRC word, the descriptors are triplicated, and the error manager's counters and map
       output are triplicated.
     - ``fmt_upset_*``, ``em_upset_*``
   * - R3-fmt-8
     - The mu unit and the afterglow did not drive their recovery lines, so the top level held them low
       and no top-level test ran a recovery.
     - moderate
     - Both units now drive their recovery lines, and the top level connects them to the error manager.
     - ``mu_illegal_state``, ``mu_stall_timeout``, ``afterglow_illegal_state``,
       ``afterglow_stall_timeout``, ``slot_illegal_state``, ``tb_regs``, ``tb_formatter``
   * - R3-ver-1
     - A BCR is missing at the end of orbit N-2 of nibble 1, and the next one comes 10 crossings early
       in the last orbit (bunch 69 at L = 80), so its adoption jumps to bunch 0. Nibble 1 should be all
       invalid with ``jump_pos`` 0x000FF045 and map word 7 0x0000B402, and nibble 2 exact. Nibble 1
       came out valid (map word 7 0x0000A002) and nibble 2 all invalid with the jump and its position.
       Because nibble 1 was taken as valid with its last orbit cut short, the accumulator checker's
       ``a_zero_plus_hit_is_n`` also failed for the 80 words of bunches 70 to 79.
     - serious
     - A crossing with a jump is marked, and its nibble runs on to the next orbit start. The test passes
       with the sequencer changes merged.
     - ``bcr_jump_at_nibble_boundary``
   * - R3-ver-2
     - One flipped bit of the state of the slot in CORRECT (nibble 1, 500 cycles into its correction)
       is counted twice in ``EV_ILLEGAL``: the formatter faults, and 6 cycles later the afterglow unit
       faults because its slot reads no longer return. The records are right, so only the count is
       off.
     - minor
     - A fault that rises while a recovery is pending is neither counted nor mapped.
     - ``slot_illegal_state_counted_once``
   * - R3-ups-1
     - Upset campaign before the hardening: one flipped bit of the sender's FIFO count stops the record
       stream, and no record leaves for 1.47 million cycles.
     - serious
     - The sender's pointers and count carry parity. A failure is a sender fault, which cuts the record
       with a CRC word over what was accepted and counts the nibble in the skip count.
     - ``sender_counter_parity``, ``make upset`` (696 strikes on this release)
   * - R3-ups-2
     - Upset campaign before the hardening: one flipped bit of the sequencer's offset remainder makes
       every later nibble all invalid.
     - serious
     - The remainder is recomputed from voted state into triplicated registers (R3-seq-1).
     - ``seq_upset_outvoted``, ``make upset`` (696 strikes on this release)
   * - R3-ups-3
     - Upset campaign: one flipped bit of a crossing's hit count in the accumulator pipeline moves one
       hit integral by 8 with no flag.
     - minor
     - The port word, the held bin 7, the edge terms and the group counts carry parity bits to
       the read-modify-write, and the decoded old word one more. A failure is a port parity error of
       the crossing or a word written to read back as a double-bit error.
     - ``acc_flip_*``, ``make upset`` (696 strikes on this release)
   * - R4-1
     - A mu unit fault in the cycle between a readout start and its slot claim blocks the claim, so
       the nibble is neither recorded nor counted in the skip count.
     - serious
     - A claim pending when the unit faults still goes out, and the reinit frees the slot and
       counts the nibble.
     - ``mu_fault_before_claim``
   * - R4-2
     - One flipped bit in the mu unit's front end, bunch path, adder inputs or integral output changes
       a value of the struck nibble with no flag.
     - serious
     - The front end and the bunch path are built twice and compared, the adder inputs carry
       parity, and the integral output has a second register.
     - ``mu_upset_*``
   * - R4-3
     - The reader rule for corrected values (distrust bunch b when a raw value of b - K to b is
       untrusted) is wrong for K of 1 or more: the recursion carries one raw value past K bunches, up
       to 26 bunches in a model run at L = 87 and K = 8.
     - serious
     - The specification now says that with K of 1 or more, one untrusted bunch makes every corrected
       value and the pedestal of the record untrusted.
     - The judge of ``make upset`` (696 strikes on this release) and ``upset_campaign_31`` to ``33``
       follows the rule.
   * - R4-4
     - A soft reset that waited for a restart orbit acts at the next orbit start, while the last words
       of the readout are still on their way to the mu unit, although the specification said that the
       readout always completes.
     - minor
     - The specification now says that those words are discarded with the processing path and their
       events are not counted. Nothing of that nibble reaches a record.
     - ``soft_reset_busy_301`` to ``303``
   * - R5-1
     - The sequencer adopts a BCR in the last crossing of a restart orbit when bc_offset mod L is not 0
       (found by the unbounded sweep proof at 8 slots, offset 3). The count jumps back into the orbit,
       which keeps its restart flag, so bunches 3 to 7 are swept twice and their words read out twice.
     - serious
     - An adoption is also deferred in the last crossing of a restart orbit, and the
       specification says so.
     - ``seq_restart.sby`` task ``prove_any``, ``tb_seq_restart_formal``
   * - R5-2
     - A readout start that reaches a faulted mu unit is refused, so that nibble is neither recorded
       nor counted in the skip count.
     - serious
     - A refused start still claims a slot under its own tag, and the reinit frees it and
       counts the nibble.
     - ``mu_fault_before_start``
   * - R5-3
     - The read row of a RAM built from several macro rows sits in one register. A flip returns a
       valid code word of another address, so one crossing's counts land on the wrong word, or a
       readout sends the wrong word, without a flag.
     - serious
     - The RAM wrapper keeps the read row in three copies.
     - ``acc_flip_bank_read_row``
   * - R5-4
     - Synthesis joins registers of equal function, which removed two of the three copies of the
       coefficient store's flip-flop array and made its disagreement flag a constant.
     - serious
     - Synthesis keeps every register. The netlist flip test covers only copies held in the
       triplication cell, not these arrays.
     - No check fails on it. ``make synth`` writes the register record (``registers.txt``), and
       ``make equiv`` proves the netlist equal to the RTL without counting registers.
   * - R5-5
     - Under Verilator the model's integral compare mask was one bit wide, so every Verilator run,
       coverage included, compared integral words in bit 0 only and never checked the CRC.
     - serious
     - Fixed in the model. The coverage run now compares every word.
     - ``make coverage``
   * - LR-4
     - Nibble X ends at orbit R, and its error map is held until its record starts, about 6.3 orbits
       later at L = 4096 and K = 128 (about 8 at L = 80). Nibble starts acting at R+1 to R+3, or run
       stop and start pairs at consecutive orbit starts, open the tag of X again. The opening cleared
       the held map, so the record of X went out with the number, first orbit and events of X+4 and
       no flag. The hand-over then cleared the map, and the record of X+4 went out numbered 0 with
       first orbit 0, flagged only when its tag is not 0.
     - serious
     - The formatter gives the tags whose nibble holds a slot and whose map the sender has not yet
       requested, derived from its triplicated slot control. The error manager votes them again and
       passes them to the sequencer, which holds back every pending orbit-start command when they
       would open a held tag, unless a soft reset is among them. A boundary that opens a held tag
       keeps the map, and the map takes the new nibble's number and first orbit when it is released.
       The specification gives the decision cycle, the release (first word by phase 8 of the
       orbit-start crossing) and the merge.
     - ``nibble_start_held_tag``, ``run_restart_held_tag``, ``soft_reset_held_tag``,
       ``nibble_start_held_tag_ctrl``, ``held_tag_reopened_ctrl`` (sink stalled for four nibbles,
       both merged maps compared word by word), ``held_tag_reopened_merged_map`` (merged maps against
       the model) and the sequencer checker (``a_no_held_open``). With scan steps at consecutive orbit starts:
       ``scan_steps_back_to_back_k128``, ``scan_steps_back_to_back_ctrl`` and ``tb_orbit_seq``.
   * - LR-2
     - At n = 4 a SCAN_STEP arrives at bunch 1,000 of the last orbit of nibble X. Orbit-start commands
       wait out a restart orbit, so X would be recorded under one step number although 3,095 of its
       bunches in that orbit were crossed after the step, and X+1 would be abandoned instead.
     - serious
     - In scan mode a step pending at an orbit start that ends a nibble abandons the ended nibble and
       makes its restart orbit a discard restart for the new step, and every pending command acts with
       it. A step inside a restart orbit meets no orbit start before that orbit ends, so the readout
       completes, and then abandons the running nibble. The specification gives the rules in its
       section on scan mode.
     - ``scan_step_ordinary_orbit``, ``scan_step_last_orbit``, ``scan_step_last_crossing``,
       ``scan_step_restart_orbit``, ``scan_step_positions_ctrl``, ``tb_orbit_seq``, and the sequencer
       checker (``a_step_at_orbit_start``, ``a_step_boundary_discard``)
   * - LR-3
     - One flipped bit in a SCAN_STEP frame, or in a frame before it whose idle guard then swallows it,
       loses the step. The running nibble then mixes two separations and every later record's step
       number is one low with no flag. A one-byte opcode such as 0xB1 would also appear in a misaligned
       window two crossings before a BCR.
     - serious
     - SCAN_STEP is a framed command (opcode 0xB3, three marker groups with the absolute step number
       and parity). A frame flushed in scan mode raises ``EV_STEP_UNCERTAIN`` for the running nibble
       and sets a sticky flag that marks every later nibble until the next accepted step. 0xB3 differs
       from every opcode in at least 3 bits, and no single flip of an idle bit before a frame or of a
       frame's first bit shows it to a ready decoder. The single-flip proof covers the new frame and
       proves that a frame lost to a flip is always followed by a flush.
     - ``make formal`` (``cmd_rx.sby``), ``tb_cmd_rx_flip``, ``tb_cmd_rx``, ``scan_step_bit_sweep``,
       ``scan_flush_at_boundary``, ``scan_flip_outside_run``, ``scan_step_uncertain_ctrl``
   * - LR-1
     - With the auxiliary histogram, a recovery is pending when nibble B ends. If B claimed its slot in
       its first restart crossing before the reinit pulse, the pulse would free every FILL slot, B's
       words would find no slot, and B, the nibble after the struck one, would be lost.
     - serious
     - The claim falls in the first crossing of the readout (phase 2), after the reinit pulse of the
       restart orbit's first crossing and before the first word of either path is written. The
       auxiliary histogram presents its restart word in phase 5 of that crossing, and the formatter
       writes it into the slot that holds its tag. The specification gives the order in its section
       on record slots.
     - ``aux_lr1_processing_fault``, the formatter checker (``a_claim_before_aux``) and the claim
       checker bound to the top (``a_claim_before_words``)
   * - LR-5
     - A double-bit error in a normal crossing poisons an auxiliary word with valid check bits, so at
       readout its three codewords decode clean and the word would be reported as OK with bins of
       1,048,575.
     - moderate
     - A word with any field at its maximum reads out as ECC_POISON and raises ``EV_AUX_DBE``. Normal
       running never reaches the maximum. The sender decodes the slot's codewords again and gives the
       same status.
     - ``aux_double_error_restart_and_normal``, ``tb_aux_hist``, ``tb_formatter``
   * - LR-6
     - Fetching one filling word every 32 crossings to split the background by bunch class fails at the
       orbit wrap when L is not a multiple of 32 and after a BCR jump, so bunches of a clean later
       nibble are classed from the wrong word. A background bank can also be reopened one orbit after
       its nibble ends, by a scan step or a soft reset.
     - moderate
     - There is no filling fetch. The auxiliary word carries a per-bunch out-of-time count, from which
       the back end takes any bunch class, and ``ulm_bkg_count`` keeps only per-group sums. The ended
       bank is handed over and cleared in the first 32 crossings of the restart orbit, which the
       shortest orbit (80 crossings) always holds, and an abandoned bank is cleared there.
     - ``bkg_orbit3564_n4`` (L = 3564 in the 4096-slot build), ``bkg_bcr_jump_marked``,
       ``bkg_scan_step_after_restart``, ``bkg_soft_reset_in_traffic``, ``bkg_run_stop_mid_nibble``,
       ``bkg_records_exact``, ``tb_bkg_count`` and the hand-over proof (``bkg_count.sby``)
   * - LR-7
     - The error map had 10 spare bits, too few for the auxiliary counts and first position. COINC_PAIR
       needs 40 bits, and the slot auxiliary RAM at 256 slots is one macro, not two.
     - minor
     - Record version 2 adds map words 15 (``aux_dbe``, ``aux_sbe``) and 16 (``aux_first``) and the
       scan word 17. Two COINC_PAIR registers hold the four pairs. The architecture's memory table gives
       one ``fakeram7_256x256`` per slot at 256 slots.
     - Specification review of the record and register tables, ``aux_registers``,
       ``aux_events_map_ctrl``, ``tb_regs``
   * - LR-8
     - A soft reset acting while the afterglow unit corrected a nibble fired the afterglow checker's
       ``a_busy_until_done``, because the simulator did not disable an attempt that started in the
       soft-reset cycle. No release 1.0 test put a soft reset inside a correction, and the random
       regression at n = 4 did.
     - minor
     - The checker's two busy properties leave the reset cycle out of their antecedents. The RTL
       clears the unit in the cycle after the reset, as before, and was not changed.
     - ``scan_soft_reset_during_correction``, ``random_short_519``,
       ``scan_step_soft_reset_held_tag_ctrl``
   * - LR-9
     - The specification said that a pad bit of 1 flushes its frame at that bit. The decoder checks the
       pads with the parity at the frame's last bit, so the flush, the idle guard and now the
       step-uncertain event come up to four crossings later than written.
     - minor
     - The specification now gives the pad check at the last bit. A step would have been accepted at
       that bit too, so the event still goes to the nibble the step would have ended.
     - ``tb_cmd_rx`` (each pad of a step frame), ``scan_registers_ctrl`` (a bad pad)
   * - LR-10
     - The upset campaign flipped bit 1 of the coefficient scrubber's state while it waited to read,
       which turned it into a write. The scrubber then wrote its stale data word into all three
       copies, and the next nibble loaded the wrong coefficient, so a later record went out with a
       wrong pedestal and 23 wrong words. Release 1.0 had the same exposure.
     - serious
     - The scrubber's state, address, data and cancel flag are one triplicated register with refresh.
     - ``make upset`` (``--units u_regfile``), ``tb_regs``, ``coefficient_copy_upset``
   * - LR-11
     - The sender held the flag that the read of a bunch's auxiliary codewords returned in one
       flip-flop. One flip of it from 1 to 0 while the bunch's words arrived failed the rest of them as
       after a read that did not return, and the record went out with its CRC word inverted, so the sink
       dropped a record whose words were all correct.
     - moderate
     - The flag is held in three copies, voted and written back every cycle, so one flipped copy is
       outvoted and the record is exact. A read that did not return no longer fails the record. The
       bunch's words are sent with status ECC_UNCORR and a good CRC word, and one ``EV_PARITY``
       (field 5) is raised. A flipped voted value, which stands for all three copies at once, now
       flags that bunch's auxiliary words in the same way, and the record and every later one are
       kept. The upset judge had taken auxiliary words for integrals and is corrected.
     - ``tb_formatter`` (each copy, then the voted value, in every state of the sender and idle),
       ``fmt_upset_aux_hold_copy``. The upset campaign was not run again.
   * - LR-12
     - A flipped bit in a per-port auxiliary count of the reducer inverted the check bit of the sum even
       when ``LE_SCAN_PORTS`` or a port error left that port out of the sum. The auxiliary histogram
       then wrote the bunch's word with spoiled check bits, so the record flagged a correct word
       (ECC_POISON, or ECC_UNCORR in the nibble's last orbit) and counted one ``EV_AUX_DBE`` more.
     - minor
     - Each per-port bin and out-of-time count keeps a parity bit of its own from where it is made, and
       the sum stage checks only the counts that it adds. A failing summed count still inverts the check
       bit of its sum, formed in the same cycle.
     - ``tb_ports`` (strikes on summed, unscanned and failed ports), ``acc_flip_reducer_unscanned_count``,
       ``acc_flip_reducer_error_port_count``, ``acc_flip_reducer_summed_count``
   * - LR-13
     - A SCAN_STEP that acts outside a run, before the first run, between runs or with a run disable,
       only sets the step number, and the next run start clears it. A step sent just before a run
       start therefore left no trace in any record, counter or event, and the run's first records
       carried step 0 with the step-uncertain bit clear.
     - moderate
     - Such a step is counted in ``RFC_STEP_IGNORED``, which also counts the steps received with scan
       mode off. The sequencer flags a step that acts without opening a nibble, its own condition for
       a step outside a run, and the register file counts the flag. A step acting with the run start
       keeps its number and is not counted. The specification lists the counted cases in its section
       on scan mode.
     - ``scan_step_before_run_counted``, ``step_outside_run_counted_ctrl``,
       ``scan_step_with_run_stop``, ``scan_step_run_stop_ctrl``, ``scan_registers_ctrl``,
       ``tb_orbit_seq``, ``tb_regs`` and the sequencer checker (``a_step_outside_stopped``,
       ``a_step_outside_acted``)
   * - LR-14
     - A lost done pulse of a correction at n = 4 held the slot in CORRECT until the formatter's
       progress bound of 128 (2L + K + 64) cycles, which outlasts a nibble at n = 4 and at n = 5 when
       L < K + 64. The next nibble's slot waited in CORRECT behind the held job, and the reinit after the
       late timeout freed it as well, so two nibbles were lost instead of one.
     - serious
     - The CORRECT bound is now 32 (2L + K + 96) cycles, which covers one job with 1,024 cycles more
       than the afterglow unit's own margin. A slot never waits behind another job in normal
       operation, so the held slot times out within the next nibble and the reinit frees it before the
       next readout claims a slot. At n = 4, L = 80 and K = 128 the bound is 12,288 cycles of a
       15,360-cycle nibble. The bound is still computed from the registers with shifts and kept in the
       triplicated guard state.
     - ``fmt_upset_held_correct_n4``, ``fmt_upset_held_correct_n4_orbit80``,
       ``fmt_upset_held_correct_n4_full_orbit``, ``tb_formatter`` (a slot held in CORRECT),
       ``slot_stall_timeout``, ``afterglow_stall_timeout``
   * - LR-15
     - The model did not predict the merged error map of a boundary that reopens a held tag. Its tests
       stopped with an error there, so the random regression kept every sink stall within one short
       nibble, and ``held_tag_reopened_ctrl`` checked only that something was flagged.
     - moderate
     - The model merges the maps by the specification's rules. The random regression draws long
       stalls again, and in scan runs a long hold of the sink that ends after a boundary reopens a held
       tag. ``held_tag_reopened_ctrl`` checks both merged maps and their event counts word for word.
     - ``held_tag_reopened_merged_map``, ``held_tag_reopened_ctrl``, ``random_short_102``,
       ``random_short_519``, ``model_selftest``
   * - LR-16
     - Several upset tests showed only that a check fires. The stray check tests ran with a strike count
       of 0, and the strikes on the formatter's afterglow read data, the afterglow unit's event output
       and the mu unit's event output changed no record even without their protection.
     - moderate
     - The stray tests run with one strike and a group that the modelled update would mask, so only a
       skipped update matches the next record. The three strikes now land where an unprotected flip
       changes a record, which is compared with the model. Two deliberate test bugs, applied to a copy
       of the tree, remove the read-data compare and the event-output vote, and each test then fails.
     - ``mu_upset_stray_select``, ``_compare``, ``_limit``, ``_band``, ``fmt_upset_ag_read_data``,
       ``ag_upset_event_output``, ``mu_upset_event_output_copy``, ``make planted``
   * - LR-17
     - The random regression and the fault sweeps checked the histogram single-bit count of a readout
       and the slot error counters only as lower bounds, so a count that was too high passed.
     - minor
     - The environment follows every struck histogram and slot word to its next read and predicts each
       count. A readout single-bit error is charged to the nibble read out. The counts are compared for
       equality.
     - ``random_short_101`` to ``106``, ``random_short_519``, the ``fault_sweep_*`` rows
   * - LR-18
     - ``make ci`` needed about 46 minutes alone on eight cores and well over 100 minutes on two, with
       two features still to come. The simulator ran every test on several threads, most rows ran four
       or more nibbles of 256 orbits, and rows added since the last coverage pick all ran on Verilator.
     - serious
     - The simulator runs one thread per test. Rows whose case does not depend on the nibble size run
       in scan mode at n = 4 to 7 (``+SCAN_NIBBLE``), the random rows run three nibbles, and the
       simulator rows were picked again from the data of ``make test`` (``make pick-sim-rows``). Every
       Verilator build compiles at ``-O1``. The runner and ``.ci/run`` report processor time.
     - ``.ci/run`` on eight and on two cores, with the figures of the README
   * - LR-19
     - The equivalence proof of mutant M13 took about 686 s on the whole register file. The miter also
       tied every input of its unit to 0 and saw a difference only where the original output was 1, so
       the proofs of M13, M19, M31 and M33 did not show equivalence for free inputs.
     - serious
     - The miter takes its unit's inputs free and compares every output both ways. M13 is proved on the
       register file's own logic with its two submodules replaced in both copies by stand-ins whose
       outputs are inputs shared by the copies, and M19 with stand-ins for the delay-line RAMs. Mutants
       that are not equivalent fail on the same harnesses.
     - ``make mutants``
   * - LR-20
     - The netlist flip test took its list of copy flip-flops from a Verilog netlist parser of 631 lines,
       a home-made sign-off tool.
     - minor
     - Synthesis writes the flip-flops of every kept copy instance with its own selection commands, and
       a short script turns the list into the test's include. Two copies that share a flip-flop fail the
       script.
     - ``make netlist-flips``
   * - LR-21
     - The sender held ``record_bad`` and ``fail_raised`` in single flip-flops. A flip of ``record_bad``
       to 1 during a record sent it with its CRC word inverted, so the sink dropped a record whose
       words were all correct. A flip of ``fail_raised`` dropped or repeated the record's
       ``EV_PARITY``.
     - moderate
     - Both flags are one triplicated register with refresh (``u_record_flags``), so one flipped copy
       is outvoted and the record is exact.
     - ``fmt_upset_record_bad_copy``, ``fmt_upset_fail_raised_copy``, and the release campaign that
       followed.
   * - LR-22
     - The release campaign flipped the coefficient store's ``mu_busy`` flag to 1 while the mu unit had
       no read in flight. The port then never granted the mu unit again, its gain load after the next
       restart orbit never finished, and after its timeout and reinit the unit waited again, so no
       record came (a hang). The read pipeline's valid and owner bits were single flip-flops too, and a
       read acknowledged to the wrong client would have left the same wait.
     - serious
     - The busy flags, the round-robin bit and the read pipeline's valid, owner and void bits are one
       triplicated register with refresh (``u_handshake``).
     - ``coef_upset_handshake_copy`` sets one copy of each busy flag while its client is idle and
       expects exact records. With all three copies set it fails on its timeouts and record mismatches.
       The register file's campaign runs were made again on the fixed RTL.
   * - R6-1
     - The upset campaign flipped bit 3 of the sender's FIFO count between two records. The FIFO
       then loaded a stale word outside any record, its reservation count ran below zero and the
       sender stayed busy, so no record left again. The parity check of the counters ran only while a
       record was open.
     - serious
     - Between records the sender holds its FIFO pointers and counters at zero and its section code
       idle, and no word leaves while no record is open. The record-open and cut flags, which gate
       every word, are triplicated.
     - ``fmt_upset_idle_fifo_count``, ``fmt_upset_record_state_copy`` and ``make upset``
   * - R6-2
     - From an unknown power-up state the coefficient store's scrubber compared three copies that were
       never written, so the synthesized netlist from x never sent a record.
     - serious
     - The store clears all three copies in hardware after a hardware reset, and the specification
       gives its length and what register accesses do during it.
     - ``coef_clear_after_reset``, ``coef_clear_after_reset_top``, ``tb_regs`` and
       ``make netlist`` (``netlist_records`` from x)
   * - TR-1
     - Class 1 is port 3's four groups and the rest class 0, with a train at mu = 1.0 and
       h_1[1] = 0.02. A double-bit error in port 3's word at bunch b leaves class 1 without a used
       group there. A class value of 0 would feed series 1 a false zero, so mu_c'[b+1] would be about
       5 LSB high (about 200 LSB for a 16-group class at mu = 10) on bunches that go out trusted, and
       the pedestal would move when b ends a train.
     - serious
     - A class with no used group at a bunch takes A_t[b] = raw[b], and n_t[b] = 0 keeps it out of the
       combination. The specification gives the rule in its section on template classes.
     - ``tpl_class_empty_dbe`` (against the model, and against an independent per-group recursion
       within a stated tolerance)
   * - TR-2
     - Every group on template 0, only port 0 enabled and a double-bit error at bunch 101. The block
       with one template gives y = -sum h y there (about -41 LSB), so a rule that a bunch without a
       used group gives 0 would change the record and its pedestal in the reset state.
     - minor
     - With no used group, mu_c'[b] = C_0[b]. With TR-1 every A_t[b] is then raw[b] = 0, which gives
       the result of the block with one template, and with every group on template 0 the records are
       bit for bit those of that block.
     - ``tpl_no_valid_group`` (every group on template 0, then distinct templates), and the rows that
       keep the reset selection
   * - TR-3
     - In the reset state series 1 to 3 feed no output, yet a flip in their window or rotators would
       mark bunches untrusted. A slot word error no longer feeds the recursion, whose inputs now come
       from the class RAM, so the rule that the recursion carries it no longer held.
     - minor
     - A check that fails in series t raises ``EV_PARITY`` with field ``AG_FIELD_SERIES`` and the
       series as index, once per job and series, and leaves ``ag_parity`` clear. Only the bunches
       whose value took C_t are marked, and a marked empty bunch that enters the pedestal also raises
       the pedestal event, which sets ``ag_parity``. A slot word error marks its own bunch, and a
       class RAM error is carried by the recursion.
     - ``tpl_flip_unused_series_window``, ``tpl_flip_unused_series_rotator``,
       ``tpl_flip_used_series_window``, ``tpl_flip_used_series_rotator``, ``tpl_slot_word_dbe``,
       ``tpl_class_ram_sbe``, ``tpl_class_ram_dbe``, and the afterglow checker
       (``a_series_parity_once``, ``a_series_lock_step``)
   * - TR-4
     - The cost was given as about 12,000 flip-flops, which the three added windows and rotator sets
       with their parity bits already exceed. The reload of 4 x 64 voted words makes the job longer,
       so the latency was not unchanged as stated.
     - minor
     - About 14,000 to 15,000 more flip-flops, a latency of about 349,600 cycles at K = 128 and
       L = 4096 with every section on, and a progress bound of the afterglow unit that grows with the
       reload. Synthesis of the templates' RTL, before the shared reciprocal table, kept 28,526
       flip-flops in the afterglow unit, more than the estimate, and
       ``tpl_latency_k128_full_orbit`` measured 349,614 cycles.
     - ``tpl_latency_k128_full_orbit`` (soak, four distinct templates, limit 400,000 cycles),
       ``tpl_latency_k128``, ``make synth`` and ``make pnr``
   * - TR-5
     - A class RAM per record slot would never be used at the same time as the other. A nibble's
       readout starts at least 16 orbits after the one before, and that one's correction has ended by
       then (at n = 4, L = 80 and K = 128 its passes take 7,680 cycles of a 15,360-cycle nibble).
     - minor
     - One class RAM beside the afterglow unit, which keeps the writer's tag. A readout that starts
       while a correction still runs, which only a fault can cause, ends that correction as a
       processing fault of its nibble, and a nibble dropped for lack of a slot writes nothing.
     - ``tpl_ag_held_into_readout`` and the afterglow checker (``a_class_write_idle``)
   * - TR-6
     - Found in the afterglow unit testbench under other seeds: the class RAM kept a read in flight
       through a soft reset or reinit. Its word came back after the flush and counted as the step's
       read, so the next job's first read looked like a second one and the unit faulted, which
       would drop a good nibble after a recovery that lands inside a step.
     - minor
     - The class RAM's read track is cleared by the flush, as the slot read track is.
     - ``tb_afterglow`` at seeds 5, 6, 17, 19 and 24 (which failed before the fix), and its
       ``reinit_job`` and ``abort_job`` cases
