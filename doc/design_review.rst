Design review
=============

The plan was reviewed against the requirements before design work started, by working concrete cases
through it and recomputing its budgets. A second review of the resulting design found five more cases
(R2-1 to R2-5). Every finding below was fixed in the plan or the RTL unless the fix column says
otherwise.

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
     - input-buffer assertion of the mu checker in ``counting_exact_full_rate_stalled`` and ``tb_mu``
   * - R2-1
     - Synthesis merges the three copies of a triplicated register (same clock, reset and next value)
       and removes the voter, so an upset is no longer outvoted.
     - serious
     - Each copy is its own ``ulm_tmr_copy`` module, kept through synthesis and layout. Single-copy
       flips are repeated on the synthesized netlist.
     - ``make synth`` keeps every ``ulm_tmr_copy`` instance and its registers (counted). The flips on the synthesized netlist are not run yet.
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
     - Stray mask and strike counters are triplicated with refresh. Parity on the working coefficients
       and the history window is not built yet.
     - ``tb_mu`` (upset in one stray-mask copy). Parity is not covered because it is not built.
   * - R3-ver-1
     - A BCR is missing at the end of orbit N-2 of nibble 1, and the next one comes 10 crossings early
       in the last orbit (bunch 69 at L = 80), so its adoption jumps to bunch 0. Nibble 1 should be all
       invalid with ``jump_pos`` 0x000FF045 and map word 7 0x0000B402, and nibble 2 exact. Nibble 1
       came out valid (map word 7 0x0000A002) and nibble 2 all invalid with the jump and its position.
       Because nibble 1 was taken as valid with its last orbit cut short, the accumulator checker's
       ``a_zero_plus_hit_is_n`` also failed for the 80 words of bunches 70 to 79.
     - serious
     - A crossing with a jump is marked, and its nibble runs on to the next orbit start. The test passes
       on a trial merge of the sequencer changes.
     - ``bcr_jump_at_nibble_boundary``
   * - R3-ver-2
     - One flipped bit of the state of the slot in CORRECT (nibble 1, 500 cycles into its correction)
       is counted twice in ``EV_ILLEGAL``: the formatter faults, and 6 cycles later the afterglow unit
       faults because its slot reads no longer return. The records are right, so only the count is
       off.
     - minor
     - Open: either mask a starved unit's fault while a recovery is pending, or state that one upset
       can count once per unit.
     - ``slot_illegal_state`` (checks at least one)
