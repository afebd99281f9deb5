Known issues
============

Each line is an open point and its reason. Figures name the make target that measured them.

- The margin of ``make synth`` moves by up to 230 ps between runs for changes far from the worst path,
  because synthesis picks different structures each time. On the final RTL it met the clock by
  +11.1 ps (4096 slots) and +42.0 ps (256 slots), against +8.3 ps and +20.7 ps on the release 2.0
  RTL. During the templates' work the 256-slot build missed it three times (6.3 ps, 101 ps and
  27 ps), each fixed in the RTL. Synthesis aims at 92% of the period.
- The last RTL change mended three faults of the sequencer (the relock direction when strobes are
  missing, the anomaly after a BCR missing outside a run and one event per early BCR). It touches only
  the sequencer's BCR check and relock decision. On the final RTL we ran ``make test``, ``make
  synth``, ``make pnr``, ``make equiv``, ``make netlist`` (with the flips), the soak's five target rows
  (``tpl_latency_k128_full_orbit``, ``tpl_stall_90_full_orbit``, ``tpl_mu_statistics_long``,
  ``mu_statistics``, ``scan_mu_statistics_n4``) and the sequencer's share of the upset campaign. The
  rest of ``make soak`` and of the upset campaign, and ``make coverage-full`` with its pick of the
  simulator rows, were not repeated for lack of time. Their last runs were before the coefficient
  port's fix (design review LR-22), except the register file's and the accumulator's upset runs, which
  ran on the release 2.0 RTL. Each figure in the README says which RTL it was measured on.
- The processor time of ``make ci`` depends on the machine and its load (``doc/verification.rst``,
  "Processor time"). ``.ci/run`` on the final RTL took 124.5 processor minutes alone on eight cores
  and 112.8 on two, which leaves 25.5 minutes of the budget of 150 on eight cores. The same work costs
  more processor time when more of it runs side by side, and the share of that in the growth since
  release 2.0 (93.5 minutes on eight cores, not measured alone) was not measured.
- The M47 proof took about 255 processor seconds, against 45 s before the background sums of both
  banks were added side by side, because the miter holds both adders. It is already on the harness
  with register stand-ins.
- The upset judge takes a port that the struck record's map newly names as covering the auxiliary
  and background words that differ, because such a port lost the hits of its crossings in error. It
  also lets ``EV_SATURATED`` fall by as many as ``EV_EXCLUDED`` grew when the map shows a new
  ``EV_HIST_DBE``, because a poisoned histogram word is excluded where it would have saturated. The
  release campaign found the second rule missing in a scan-mode run at n = 4, where saturated values
  are common, and the accumulator's runs were made again with it.
- A few registers are outside the protection, none in a record's data path (specification, "Remaining
  exposures"), because a flip there only delays a command or misplaces an event.
- A flip that a check finds in the checked control state of a processing unit drops the whole nibble in
  processing or cuts its record, because the unit cannot tell which of its words are still good. The
  loss is counted in the skip count.
- With K of 1 or more, one untrusted bunch makes every corrected value and the pedestal of its record
  untrusted, because the recursion carries a raw value beyond K bunches. How often a fault-free record
  loses its corrected values this way was not measured.
- A self-test does not put the ports in error, although the delay lines hold zeros after it. A port
  with a delay of 1 uses one zero word, which passes both checks when its crossing has bunch 0, so a run
  that starts counting in the crossing after the self-test ends would count that crossing as empty
  for the port's groups without a flag. Software waits for ``st_done`` and then writes the run enable,
  which takes a whole register frame, so this needs a frame sent before the self-test ended. It was
  found by reading the RTL after the final runs, and no test covers it.
- Nibble-start commands wait without a bound while the sink holds the record ahead of a held map,
  because opening the held tag again would mix the maps of two nibbles.
- A scan step that acts outside a run is counted in ``RFC_STEP_IGNORED`` but raises no event, and a
  step still pending when scan mode is switched off is dropped without a count, as the specification
  gives it. ``SCAN_STATUS`` with scan mode off still shows the last step number.
- ``rtl/formatter/ulm_formatter.sv`` keeps 666 lines of logic (763 in all), because the tests reach its
  registers by their paths. Its split was checked by the tests and by the equivalence of the routed
  netlist, not by a proof between the two RTL versions.
- Elaboration warns that a read of a flip-flop RAM whose depth is not a power of two can pass the array
  end. The read is guarded by an address check.
- ``make equiv`` needs the inner stages of the synthesis run that made the routed netlist, so
  ``make pnr`` must run before it after any RTL change.
- The read-and-restart proofs are split between the accumulator and the sequencer, and the
  accumulator's data task runs with a stand-in for the check-bit code, because the unbounded proof did
  not finish otherwise. Its harness drives no run stop, nibble start, soft reset, self-test or injected
  bit error.
- The background counters' proof harness keeps every nibble at least 33 crossings long and drives no
  soft reset, section switch or injected bit error. ``tb_bkg_count`` and the ``bkg_*`` top-level tests
  cover those.
- The top-level tests check a failing background sum through the map's ``parity`` bit, the
  ``EV_PARITY`` counter and the sum sent as ``BKG_POISON``, because the event's ``a`` field does not
  reach the ports. ``tb_bkg_count`` and ``tb_formatter`` check the unit, field and group. A slot sum
  that never arrived is sent as ``BKG_POISON`` only in ``tb_formatter``, because no single flip at the
  top level stops a hand-over.
- The auxiliary histogram's proof harness drives no injected bit error, and its unit testbench never
  gives a double-bit flag that disagrees with the stored status, because neither was written yet.
- The sequencer's bound checker has no assertion for the relock direction, for the anomaly that a
  missing BCR sets or for the early BCR events that leave one per crossing after the expected
  position. ``tb_orbit_seq`` and the top-level rows ``strobe_late_first_strobe_missing``,
  ``bcr_missing_before_run_start`` and ``bcr_two_early_in_restart_orbit`` check them at the ports.
- The command decoder proof leaves out a flip inside the idle guard that follows a hardware reset,
  where a frame can be lost with no flush. Scan mode is off after a reset.
- The mutant proofs start both copies with every register at zero, so a mutant that differs only from
  an unknown start is not seen. M16 and M30 follow lines that were rewritten into next-state form. M35
  is killed only because its accumulator is never reset from an unknown start.
- The random regression's scan runs draw no strobe slip, because the model's command decoder cannot
  follow a repeated or lost sample. Its runs at n = 8 and above are too short to reach a merged map, so
  only the long holds of scan runs reach one in CI.
- The model leaves out of the compare a map word of a held record that changes within 48 cycles of its
  hand-over or that holds readout events still on their way, and two jump positions in one merged map,
  because the specification gives no event latency and does not say which jump position stays.
- The exact histogram event counts of the random tests take it that a discard restart overwrites a
  struck word without reading it, which the specification implies but does not state.
  ``RFC_COEF_VOTE`` is checked as a lower bound, because the model does not follow the scrubber.
- When the campaign's struck nibble is dropped, the judge tries the stray update as modelled, skipped,
  with all groups invalid, and with one more port or one more poisoned group, because the model cannot
  know which of these the struck unit took. A later record counts as wrong only when none matches.
- The strikes on outvoted copies that expect an exact record (for example ``ag_upset_parity_pending``,
  ``mu_upset_handover_copy``, ``fmt_upset_idle_send_copy``, ``fmt_upset_record_bad_copy``,
  ``fmt_upset_fail_raised_copy``) were not shown to change a record without their protection. Deliberate
  test bugs were made only for ``fmt_upset_ag_read_data`` and ``ag_upset_event_output``.
  ``fmt_upset_fail_raised_copy`` strikes a record without a failing word, where an unprotected flip
  would change nothing.
- ``fault_sweep_state`` must place every fault kind within three nibbles, which depends on the timing of
  its setup writes, so it writes the auxiliary registers only when they differ from their reset values.
- The same random seed draws different settings on the simulator and on Verilator, so moving a random
  row between them changes what it tests.
- The top-level testbench samples ``rdbk_out === 1``, so on the simulator a read-back of x counts as 0.
  The top checker still flags x on the outputs.
- The testbench tasks run out of line under Verilator (``/*verilator no_inline_task*/``), which
  Verilator flags as IMPURE. The evidence that the results are unchanged is identical logs and the whole
  list passing, not a proof.
- Covergroup bins that no CI row reaches are listed with their reasons in ``dv/coverage/gaps.tsv``.
- ``dv/coverage/sim_rows.tsv`` was picked by ``make coverage-full`` on the RTL before the coefficient
  port's fix, with the data of the five rows added during that run (the four release rows and
  ``upset_campaign_34``) put into the same folder before the pick. ``coef_upset_handshake_copy`` came
  later and runs on Verilator.
- The netlist flip test flips 12 flip-flops of each triplicated register with one seed. Its list of copy
  flip-flops comes from synthesis and covers only the instances of the kept copy modules, so copies
  written inside one module are not checked for sharing. Nothing checks that a copy's output comes from
  the flip-flop that the synthesis register record names, or that every copy reaches its voter, and the
  routed netlist is not checked.
- The mutant proof of M60 holds because the coefficient store address has 9 bits both at the proof's 8
  slots and at 4096 slots. A store of more than 512 words in the product but not at 8 slots would keep
  the proof green while the mutant became killable.
- The upset campaign's register table leaves the coefficient store's macros out, because in the
  campaign they took 7 of 9 strikes, many in words that are never written. The store is struck by the
  directed rows (``coefficient_copy_upset``, ``coefficient_copy_held_through_load``).
- ``tpl_writes_during_correction`` places its refused template write inside a reload of about 12
  crossings, timed from the reload of the nibble before, so the margin is about 6 crossings for its
  seed.
- The afterglow unit keeps 28,526 flip-flops and the mu unit 25,520 in the layout build (``make
  synth`` on the templates' RTL, before the shared reciprocal table), against the plan's estimate of
  about 17,500 for the afterglow unit. The class multipliers of the mu unit's two bunch copies add
  about 5,000.
- ``fmt_upset_held_correct_n4_orbit80`` needs the formatter's timeout within the next nibble. With the
  CORRECT bound grown by the template reload it came in orbit 15 of 16, against orbit 13 before.
