Verification
============

We check the block with one reference model at record level, directed, fault and random top-level
tests, unit testbenches for the hardest units, bound checkers with concurrent assertions, formal
proofs, mutants, an upset campaign and simulations of the synthesized netlist. This note gives the
method of each. The results are in the README.

Test flow
---------

The test command is ``make ci``. It runs:

- ``make lint``: Verilator ``-Wall`` and slang on the product and the layout build. Every waiver is in
  ``lint/waivers.vlt`` with its reason.
- ``make test``: every short row of ``dv/tests.list`` once, checked, with every bound checker on. The
  rows listed in ``dv/coverage/sim_rows.tsv`` run on the simulator from its unknown start state. The
  others run on Verilator from a random start state (``+verilator+rand+reset+2``) with line, branch and
  covergroup coverage compiled in, and write their coverage data to ``build/coverage/data``. The target
  fails when a test fails, times out or does not run.
- ``make elab``: synthesis reads the whole design and refuses latches, combinational loops, undriven
  and multiply driven nets.
- ``make formal``: the bounded proof of the command decoder (``dv/formal/cmd_rx``), the
  read-and-restart proofs of the accumulator and the sequencer (``dv/formal/hist_acc``) and of the
  auxiliary histogram (``dv/formal/aux_hist``) at eight slots, and the hand-over proof of the
  background counters (``dv/formal/bkg_count``), 31 tasks in all (see `Command decoder proof`_ and
  `Read-and-restart proof`_). A task passes only on a PASS status, so a failed, undecided or missing
  result fails.
- ``make formal-sim``: the testbenches that hold the concurrent-assertion twins of the proofs
  (``tb_hist_acc_formal``, ``tb_seq_restart_formal``, ``tb_cmd_rx_flip``, ``tb_aux_hist_formal``,
  ``tb_bkg_count_formal``) on the simulator. They also run in ``make test``, where
  ``tb_bkg_count_formal`` is the only one left on Verilator.
- ``make mutants``: the mutants of ``dv/mutants/table.tsv`` on the simulator. A mutant listed in
  ``dv/mutants/proofs.tsv`` is proved equivalent to the original unit instead of being run. A row is
  followed from the commit that added it to today's file by a line diff, and a row whose line was
  changed or removed fails. A line that the diff shows as moved past its neighbours is still followed
  when its text is unique in both files and it sits in the same blocks (see `Mutants`_).
- ``make planted``: the deliberate test bugs of ``dv/mutants/planted.tsv``, each of which must make
  its test fail (see `Deliberate test bugs`_).
- ``make coverage``: merges the data of ``make test`` and reports it for the files under ``rtl/``
  together with the covergroup bins (see `Coverage`_). It runs ``make test`` first only when that has
  not passed since the last change under ``rtl/`` or ``dv/``.

The top-level list holds directed tests, fault tests, random tests (``random_short_<seed>``), fault
sweeps and four short seeds of the upset campaign (``upset_campaign_31`` to ``34``, the last in scan
mode). A random test draws every setting from its seed:
orbit length, nibble size, K and h, gains, masks, windows, port delays, stray settings, the filling
scheme, hit rates, sink stalls, the auxiliary section with its scan ports, pairs, out-of-time windows
and the digitizer's clock phase per port, scan mode with nibble sizes 4 to 7 and steps at random
positions (a quarter of them with a flipped bit), a command mix, soft resets at any cycle and at most
one listed fault per nibble. Scan runs draw no strobe slip, because the model's command decoder
cannot follow a repeated or lost sample. The sweeps place every fault kind at every position in the
nibble it can take. In CI the random tests are weighted to short orbits and nibble sizes 8 and 9, and
they run three nibbles. The same seeds run six nibbles in ``make soak`` (``random_short_<seed>_full``).
``soft_reset_busy_301`` and ``302`` run four nibbles in CI and ten in soak, ``303`` (n = 4) runs ten and
``304`` six.

The sink stalls a random share of cycles and takes long stalls at random. In one run in three a long
stall lasts up to two to five nibbles, but never more than 400,000 cycles, so that the drain stays
short. At n = 8 and above that is under two nibbles, and a run of three or four nibbles could not reach a held
tag reopened by a boundary anyway. Scan runs reach one through a long hold: the sink holds the record
on the stream until a boundary reopens the tag of the record behind it, for at most seven nibbles, and
lets go at a random crossing of the next one and a half nibbles while faults and commands go on. The
run goes on until the hold has ended. Only nibbles of at most 16,384 crossings are held this long.

Each random run and sweep also reads the event counters of the struck words and compares them for
equality. The environment follows every histogram word that a test strikes to its next read: a
normal crossing corrects it (``EV_HIST_SBE``) or poisons it (``EV_HIST_POISON``), a readout corrects it
or reads it out as uncorrectable (``EV_HIST_DBE``), and a discard restart or a crossing outside a run
overwrites or leaves it without an event. A word corrected in a normal crossing is charged to the map
of the running nibble when it is read, one corrected at the readout to the nibble read out. Each
struck slot word gives one ``EV_SLOT_SBE`` or ``EV_SLOT_DBE``, because the sender reads it once.
``RFC_COEF_VOTE`` stays a lower bound, as the specification gives it.

A row whose case does not depend on the nibble size runs in scan mode at a short nibble. A nibble at
n = 4 takes a sixteenth of the cycles of one at n = 8. The plusarg ``+SCAN_NIBBLE=n`` sets scan mode and n
(4 to 7) in place of the size that the test picks. It is read by ``dv/env/ulm_cfg.svh`` for the
top-level testbench and by ``tb_ctrl``, and the row names it in its plusargs. A row takes the smallest n
whose nibble holds the orbit indices that the test waits for. A fault or command that only has to fall
in a normal orbit in the middle of a nibble is placed in orbit 8, so that such a row runs at n = 4. Its
checks are unchanged, and the model predicts the scan word and the scan events of its records. The
fault sweeps place a strobe slip clear of every command frame, so they draw slips in scan mode as well.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - n
     - Rows in scan mode
   * - 4
     - ``abort_gap_k_above_orbit``, ``afterglow_history_parity``, ``afterglow_illegal_state``, ``afterglow_pedestal_copy_mismatch``, ``afterglow_pedestal_sum_mismatch``, ``aux_backpressure_two_nibbles``, ``aux_bcr_early_in_restart_orbit``, ``aux_coincidence_correlated``, ``aux_coincidence_independent``, ``aux_double_error_restart_and_normal``, ``aux_lr1_processing_fault``, ``aux_phase_scan``, ``aux_port_error_last_crossing``, ``aux_section_on_off``, ``aux_sections_refused``, ``aux_single_errors``, ``aux_slot_ram_errors``, ``backpressure_two_nibbles_dropped``, ``bcr_early_in_restart_orbit``, ``bcr_jump_at_nibble_boundary``, ``bcr_misplaced_at_boundaries``, ``bcr_missing_before_run_start``, ``bcr_two_early_in_restart_orbit``, ``coef_clear_after_reset_top``, ``coefficient_copy_held_through_load``, ``coefficient_copy_upset``, ``command_bit_at_nibble_end``, ``counting_exact_full_rate_stalled``, ``delay_change_refused_in_run``, ``delay_line_bit_flip``, ``fault_sweep_bcr``, ``fault_sweep_bcr_edges``, ``fault_sweep_command_edges``, ``fault_sweep_ports``, ``fault_sweep_state``, ``fault_sweep_stores``, ``filled_bunch_last_slot``, ``filled_bunch_last_slot_full_orbit``, ``gain_parity``, ``hist_double_error_at_nibble_edges``, ``hist_double_error_at_restart``, ``hist_single_error_at_nibble_edges``, ``hw_reset_in_traffic``, ``hw_reset_one_cycle_sweep``, ``mu_illegal_state``, ``mu_illegal_state_idle``, ``mu_illegal_state_while_sending``, ``mu_integral_parity``, ``mu_stall_timeout``, ``nibble_start_in_traffic``, ``port_parity_error_last_crossing``, ``port_tag_error``, ``records_exact_orbit200``, ``sender_counter_parity``, ``sender_illegal_state``, ``seq_upset_outvoted``, ``short_orbit_run_refused``, ``slot_bitmap_parity``, ``slot_header_parity``, ``slot_illegal_state``, ``slot_illegal_state_counted_once``, ``slot_integral_parity``, ``slot_word_at_nibble_edges``, ``soft_reset_in_traffic``, ``stop_then_selftest_refused``, ``strobe_early_at_nibble_edges``, ``strobe_late_1``, ``strobe_late_11``, ``strobe_late_at_nibble_edges``, ``strobe_late_first_strobe_missing``
   * - 5
     - ``afterglow_stall_timeout``
   * - 6
     - ``slot_stall_timeout``, ``strobe_shift_relock``

The exposure rows of ``dv/top/tb_tests_exposures_*.svh``, the short rows of the background counters
and the short template rows run in scan mode at n = 4 too. Most of them take the plusarg, and the
auxiliary count rows (``acc_flip_reducer_unscanned_count``, ``_error_port_count`` and
``_summed_count``), ``fmt_upset_aux_hold_copy``, ``fmt_upset_held_correct_n4*``,
``bkg_scan_step_after_restart`` and ``bkg_orbit3564_n4`` (L = 3564 on the 4096-slot build) set scan
mode at n = 4 in their own settings.
``mu_upset_bunch_accumulator`` keeps its own size, because at n = 4 its strike no longer lands where
the test expects an untrusted bunch, and ``tpl_class_empty_dbe`` keeps n = 8.
The random rows, ``records_exact_orbit80``, the nibble-size rows (``records_nibble_size_9`` and ``10``,
``counting_exact_nibble_size_9``), the stray row, the tag and scan tests, the upset campaign seeds,
the register and self-test rows (``back_to_back_reads``, ``config_registers_read_back``,
``command_guard_after_reset``, ``event_counters_unused_read_zero``, ``aux_registers``,
``aux_selftest_stuck_bit``, ``release_template_writes_in_selftest`` and
``release_selftest_class_ram``) and the rest of ``tb_ctrl`` keep their own nibble sizes. They hold
the bins of nibble sizes 8 to 10 and of a record with scan mode off.

We moved 31 rows to n = 4 in one change: the 18 ``acc_flip_*`` rows, ``coefficient_copy_upset``,
``delay_line_bit_flip``, ``mu_illegal_state_idle``, ``strobe_late_1`` and ``strobe_late_11`` from n = 7,
``hw_reset_in_traffic`` from n = 6, ``aux_single_errors``, ``aux_double_error_restart_and_normal``,
``delay_change_refused_in_run``, ``nibble_start_in_traffic`` and ``soft_reset_in_traffic`` from n = 5,
and ``aux_sections_refused`` and ``coef_clear_after_reset_top`` from n = 8. Every row keeps its faults,
commands, checks and number of records. On the simulator the 31 rows ended after 4.76 million cycles in
all, against 13.54 million before, and took 216 processor-seconds against 431 (one run each, on a
shared machine, with the elaboration included). The two auxiliary rows, which ran on Verilator in
``make test`` then, took 4.2 and 4.1 s against 6.2 and 7.2 s on a quick build without coverage.

A row goes to the simulator when every line, branch and bin that it hit in a full coverage run is hit
by the rows left on Verilator. ``make coverage-full`` runs every short row on Verilator with coverage
and picks the simulator rows again with ``dv/coverage/pick_sim_rows.py``. It keeps every row without
data on Verilator and then adds rows of any testbench, most new points per second first, until they
hold every point of the run. A row whose Verilator build is not yet needed is charged that build's time
as well, so a testbench whose rows all move to the simulator is not built at all. Costs are processor
seconds. ``make pick-sim-rows`` picks again from the data of the last ``make test`` instead, which holds
only the rows that ran on Verilator there. The rows that ran on the simulator keep their place, because
their points were held by the rows that the earlier pick kept, and the cover keeps every point of the
others. The present pick was made that way, from a ``make test`` in which
``coefficient_copy_held_through_load``, ``scan_step_last_orbit``, ``soft_reset_busy_301``, ``303`` and
``stop_then_selftest_refused`` ran on Verilator as well. Four bins (a counted coefficient load, a
refused self-test, a step in the last orbit and a soft reset after a dropped nibble) had been hit by
one random or sweep row each, and none of them once the configuration writes were shortened (see
`Processor time`_). These directed rows hit them every time, and the pick keeps four of them on
Verilator. The rows added after
that pick (``upset_campaign_34`` and the four ``release_*`` rows) are not in
``dv/coverage/sim_rows.tsv``, so they run on Verilator until the next pick. On the simulator a
top-level row took a quarter to a seventh of its processor time on Verilator with coverage
(``fault_sweep_ports`` 52.5 s against 216.7 s, ``random_short_102`` 18.9 s against 138.9 s), and a
row of ``tb_ctrl`` about an eighth (``aux_events_map_ctrl`` 20.7 s against 163.0 s).

The runner starts the longest builds and tests first, by the times of ``dv/test_seconds.tsv``, and
writes the wall-clock and processor seconds of each run to ``seconds.tsv`` in its build folder. The
processor time of a test or build is that of every process it waited for, and the run ends with the
total. Each test is held to the processor of its worker (``taskset``), and a runner without
``taskset`` stops before it runs anything. Verilator builds run two threads
each, with as many side by side as half the job count allows. In ``make test`` and ``make
coverage-full`` every build compiles at ``-O1`` with its slow code at ``-O0`` (``--quick``). With
coverage, ``tb_ctrl`` built in 90 to 134 processor-seconds against 163 to 173 at ``-O2``, and rows of
``tb_ctrl`` and ``tb_top`` ran as fast as at ``-O2`` or faster (``fault_sweep_ports`` 22.7 s against
25.7 s). At
``-O0`` throughout, ``tb_afterglow`` built in half the time but its test ran ten times as long. The
other targets compile at ``-O2``, which runs about twice as fast as Verilator's default of ``-Os``.

Processor time
~~~~~~~~~~~~~~

A top-level row costs its simulated cycles. A profile of ``records_exact_orbit80`` on Verilator with
coverage (``perf record`` sampling the processor clock) put 87% of the samples in the evaluation of
the design, 3% in the testbench classes (0.7% in the model's front end) and 4% in Verilator's
run-time. On the simulator the same run used two threads, with 63% and 37% of the samples.

The background counters did not slow the rows down. ``records_exact_orbit80`` ran alone on an idle
machine at the commit before the counters and at their last commit:

==================== ================================ ================================
Engine               Before the counters              With the counters
==================== ================================ ================================
Verilator, coverage  61.2 s wall, 61.0 s processor    60.8 s wall, 60.7 s processor
Simulator            10.3 s wall, 17.7 s processor    11.0 s wall, 19.0 s processor
==================== ================================ ================================

On the counters' last commit, ``make test`` took 922 s and 78.5 processor minutes on this machine with
soak and upset runs beside it. Its median row took 0.91 (simulator) and 1.02 (Verilator) of its time
in the ``dv/test_seconds.tsv`` of that commit, which a run before the counters wrote. The other stages
of ``make ci``, run one by one on the same tree, took 16.3 (formal), 17.5 (mutants, 6.1 of them for
M31 and 7.4 for M47) and 0.9 (the rest) processor minutes, 113 in all. An earlier ``.ci/run`` of that
commit in a clean clone, alone on eight cores, took 43.5 minutes and 258 processor minutes, 190 of
them in ``make test``. We could not reproduce that figure. What we did see is that the processor time
of the same work grows with load. Four simulator runs of ``records_exact_orbit80`` sharing four
processors took 17.1 processor-seconds each, against 13.6 s with each run held to one processor, and
in a ``make test`` at a load average of about 22 some rows with the same cycles took a third more
processor time than at about 15.

Five changes cut the processor time:

- Each test is held to one processor, as described above.
- The environment leaves out a configuration write whose value the block holds since its hardware
  reset or its last self-test (masks at their reset values, zero coefficient words) until a write frame
  for that address has been sent. The configuration had taken about 105,000 cycles before a run, and a
  fifth of the top-level rows' cycles. The saving is largest for a small K, where most h words are
  zero (``records_exact_orbit80`` starts its run 58,560 cycles earlier), and small at K = 128.
- 31 rows moved to n = 4 (see the list above).
- The simulator rows were picked again (see above). The background counters' top-level rows,
  ``random_short_519`` and three unit testbenches moved to the simulator, and the Verilator builds of
  the 4096-slot top level, ``tb_bkg_count`` and ``tb_seq_restart_formal`` are gone.
- M31 and M47 are proved on smaller harnesses (see `M31 and M47 proofs`_).

``.ci/run`` in a clean clone with an empty ``HOME`` then gave:

=================== ==================== ==================================
Step                Eight cores, alone   Two cores (``taskset -c 0,1``)
=================== ==================== ==================================
``make ci``         739 s, 82.5 min      2,647 s, 87.6 min
``make test``       442 s, 58.5 min      1,900 s, 63.2 min
``make formal``     168 s, 18.0 min      547 s, 18.1 min
``make mutants``    5.1 min              5.2 min
=================== ==================== ==================================

Times are wall-clock seconds and processor minutes. The rest of ``make ci`` (lint, elaboration,
``formal-sim``, the deliberate test bugs and coverage) took under a minute of processor time. The
two-core run had the upset campaign beside it on the other six cores. Both passed every step, with
coverage at 99.2% of lines, 98.0% of branches and 214 of 218 bins, as before the change.

With the afterglow templates, ``.ci/run`` in a clean clone with an empty ``HOME`` gave:

=================== ==================== ==================================
Step                Eight cores, alone   Two cores (``taskset -c 0,1``)
=================== ==================== ==================================
``make ci``         1,145 s, 118.3 min   3,544 s, 116.7 min, to the mutants
``make test``       627 s, 83.2 min      2,639 s, 87.8 min
``make formal``     194 s, 21.9 min      521 s, 17.2 min
``make mutants``    12.2 min             11.3 min
=================== ==================== ==================================

The eight-core run passed every step: 292 tests, 31 of 31 proofs, 59 mutants (48 killed, 11 proved
equivalent), both deliberate test bugs caught, and coverage at 99.3% of lines, 98.3% of branches and
217 of 221 bins. The two-core run, made first, passed every step up to the mutants, where the row of
M48 failed because its line had been rewritten, and ``make ci`` stopped before the deliberate test bugs
and coverage. After the row was replaced, ``make mutants planted`` ran again on the same two cores and
passed (666 and 33 processor seconds). Its coverage step was not repeated on two cores. That step only
merges the data of ``make test`` and took under a minute on eight cores, so the two-core run of the
whole ``make ci`` comes to about 60 minutes and 118 processor minutes. The synthesis, layout and soak
runs were not beside either run.

Of the 24.7 more processor minutes of ``make test``, the 22 template rows took 5.4 (322 s), and the 270
rows from before took 11.3 more, about a fifth, because the design with four series and the class
multipliers costs more per cycle. The three ``upset_campaign`` rows grew most (85 s to 146 s each).
The mutants grew by 17 template rows (about 5 minutes) and by the M47 proof (45 s to 255 s, see
`Mutants`_). The budget of 150 processor minutes leaves about 32.

For release 2.0, ``.ci/run`` in a clean clone with an empty ``HOME`` gave:

=================== ==================== ==================================
Step                Eight cores          Two cores (``taskset -c 0,1``)
=================== ==================== ==================================
``make ci``         1,049 s, 93.5 min    3,158 s, 97.8 min
``make test``       619 s, 69.0 min      2,346 s, 71.7 min
``make formal``     153 s, 14.2 min      454 s, 14.9 min
``make mutants``    9.4 min              10.2 min
=================== ==================== ==================================

Both runs were made at the same time, because the session had no room for them one after the other,
so the eight-core run shared cores 0 and 1 with the two-core run and, in its last two minutes, had the
layout and synthesis runs beside it on cores 2 to 7. The eight-core run passed every step: 300 tests,
31 of 31 proofs, 60 mutants (49 killed, 11 proved equivalent), both deliberate test bugs caught, and
coverage at 99.2% of lines, 98.3% of branches and 217 of 221 bins, and so did the two-core run. The
eight-core run took less processor time than
the templates' run (93.5 against 118.3 minutes). The simulator rows were picked again from a full
coverage run (235 rows, against 234, but not the same ones), and how much of the difference comes from
the pick and how much from the load of the earlier run was not measured. The budget of 150 processor
minutes leaves about 56.

With the sequencer's fixes, the checkers' reset rules and seven new rows, ``.ci/run`` in a clean clone
with an empty ``HOME`` gave:

=================== ==================== ==================================
Step                Eight cores, alone   Two cores (``taskset -c 0,1``)
=================== ==================== ==================================
``make ci``         1,266 s, 124.5 min   3,434 s, 112.8 min
``make test``       719 s, 90.4 min      2,460 s, 81.7 min
``make formal``     175 s, 19.3 min      536 s, 17.6 min
``make mutants``    13.6 min             12.5 min
=================== ==================== ==================================

The two-core run came first, with the netlist flip test on core 7 for its first four minutes, and the
eight-core run after it, alone. Both passed every step: 307 tests, 31 of 31 proofs, 60 mutants (49
killed, 11 proved equivalent), both deliberate test bugs caught, and coverage at 99.2% of lines, 98.4%
of branches and 217 of 221 bins. The seven new rows took 2.4 processor minutes in the two-core run
(``hw_reset_one_cycle_sweep`` 80.7 s on Verilator with coverage). The 299 rows that both
``dv/test_seconds.tsv`` and that run hold took 75.7 minutes there, against 101.4 in the file, which an
earlier and more loaded run wrote. The eight-core run took 8.7 more processor minutes in ``make test``
than the two-core run for the same work. Against release 2.0 (93.5 minutes on eight cores, made beside
the two-core run) the eight-core figure grew by 31 minutes, and how much of that is load and how much
the change was not measured. The budget of 150 processor minutes leaves 25.5.

Outside CI:

- ``make test-sim`` runs every short row on the simulator, ``make test-verilator`` every short row on
  Verilator without coverage, and ``make soak`` the long rows on Verilator (the 4096-slot runs, nibble
  sizes 11 and 12, and random seeds up to L = 4096 and n = 12).
- Each run of ``dv/run_tests.py`` holds its tests to the first processors of its own affinity, so
  two runs side by side (for example ``make soak`` and ``make coverage-full``) share processors unless
  each is started under ``taskset`` with processors of its own.
- ``make upset`` runs the upset campaign (see `Upset campaign`_). ``make upset-regs`` regenerates its
  register table (``dv/upset/upset_regs.*``) from the elaborated design after a register change.
- ``make synth`` synthesizes both builds at the slow corner.
- ``make pnr`` takes the layout build through the stock OpenROAD flow scripts (settings in
  ``pnr/config.mk``, constraints in ``syn/ulm.sdc`` as for synthesis) and checks the result with
  ``pnr/check_layout.py``: every net routed, no router DRC violation, and no negative setup or hold
  slack at the WC and BC corners. The reset is left untimed in the floorplan only, because its tree is
  built after global placement.
- ``make equiv`` proves the routed netlist of ``make pnr`` equal to its RTL in two steps that chain:
  the RTL against the synthesized netlist, guided by the inner stages that synthesis writes, and the
  synthesized netlist against the routed one, register by register. The macros are compared at their
  pins.
- ``make netlist`` simulates the synthesized netlist of the layout build with the kit's cell models.
  The reset test and the record test (``netlist_records``, two records checked at the ports) start
  every flip-flop at x, and the record test runs once more from a random power-up state. Then come the
  single-copy flips (``make netlist-flips``). For these, synthesis lists the flip-flops of every kept
  copy instance beside the netlist, taken from its own register queries and register record, one line
  for each bit. ``dv/netlist/tmr_flips.py`` turns that list into the test's flips and fails when a copy
  of the register table is missing, when a copy bit has no flip-flop of its own inside the copy, or
  when a flip-flop is held by two copies or two bits. The same sharing check covers the instances of
  the other kept copy modules. The test then flips 12 flip-flops of each triplicated register, one at a
  time for one cycle during record traffic, by forcing the flip-flop's output pin, and checks both
  records, every counter, and that the three copies agree a cycle later.

Merged error maps
-----------------

When a boundary reopens a held tag, the model keeps the held nibble and the nibbles that reopened it,
and in every crossing it notes the sum of their events as far as they have reached the map. Crossing
events count from the crossing the model charges them to, readout events from the end of their
readout orbit plus 1,000 cycles, and a missing BCR from the end of its window. At the held record's
start the map goes on as that of the last nibble that reopened it, with the held map and every
event of the earlier ones, and its record carries them all. The held record itself gets its own map
and the sum as it stood 48 cycles before the hand-over, ten cycles before its first word. A map word
that changed within 48 cycles of the hand-over either way, or held readout events still on their way,
is left out of the compare and counted, because the specification gives no event latency. Counts are
added with saturation, flags ORed, and first fields keep the lowest bunch and then port. Two jump
positions in one merged map are not compared, because the specification does not say which one
stays. ``held_tag_reopened_merged_map`` has events on both sides of the release and fails when a
word is left out. ``held_tag_reopened_ctrl`` checks both merged maps word by word against values worked
out by hand from its BCR plan.

Afterglow templates
-------------------

The model takes the template selection of a nibble at its readout start and the four templates at
the start of its correction, as the specification gives them. Per bunch it forms the class counts and
means from the same gain-corrected values and reciprocal table as raw mu, runs the four recursions and
combines their pass-final values with the rounding points of the specification. A template word
accepted after a nibble's readout starts but before its reload makes the model predict that
correction again. A word written while ``ag_reload`` is high or while a self-test runs is refused and
counted in ``RFC_WRITE_REFUSED``. The
testbench copies ``ag_reload`` into the environment every cycle for that. With every group on
template 0 the model gives the release 1.0 values, which every row from before the templates checks.

The digitizer gives each group the afterglow of its own template (amplitude, decay and length per
template). The random rows draw the templates and the selection from a seed of their own, and the
long random rows also write a selection word and a template word inside a nibble.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Case
   * - ``tpl_four_classes``, ``tpl_one_group_class``
     - Four distinct templates over four classes of eight groups, and a class of one group
   * - ``tpl_class_empty_dbe``
     - Class 1 is port 3's groups, and a double-bit error in port 3's word empties it at one bunch.
       Corrected mu is compared with the model and with an independent per-group recursion within
       4 LSB. The rounding steps add up to under 3 LSB, the largest difference seen was 1.12 LSB, and
       feeding zero to the empty class gives 31.8 LSB, so the row fails on that fault.
   * - ``tpl_no_valid_group``
     - Only port 0 enabled and a double-bit error at bunch 101, every group on template 0 and then
       distinct templates
   * - ``tpl_k0``, ``tpl_k1``, ``tpl_k128``, ``tpl_k128_orbit80``
     - K = 0, 1 and 128 with four templates, and L = 80 with K = 128 (three passes)
   * - ``tpl_writes_during_readout``, ``tpl_writes_during_correction``
     - A selection write in a readout acts from the next nibble, and a template word from the nibble
       read out, whose correction the model predicts again. Writes in a correction act from the next
       nibble, and a template write in a reload is refused and counted
   * - ``tpl_mu_statistics``, ``tpl_mu_statistics_long``
     - Per-group afterglow on four templates, mean of corrected mu within 4 sigma of the true value
   * - ``tpl_mu_statistics_template0``
     - The same data corrected with template 0 for every group must miss the bound, which shows
       that the statistics row can fail
   * - ``tpl_latency_k128``, ``tpl_latency_k128_full_orbit``
     - Latency at K = 128 with every section on and four templates, at L = 256 in CI and at L = 4096
       against the 400,000-cycle target in the soak
   * - ``tpl_stall_90``, ``tpl_stall_90_full_orbit``
     - Sink stalling 90% of cycles, no nibble dropped

Covergroup bins count the bunches of the expected records with no class, one class and several
classes in use.

The fault rows run at n = 4 and L = 80 on the 256-slot build. They predict the struck nibble again
with the marks of its failed series (``series_bad``), the pedestal rule and the class RAM and slot
word errors that the test made, through ``tpl_repredict`` and the model's section on template series
faults.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Case
   * - ``tpl_flip_unused_series_window``, ``tpl_flip_unused_series_rotator``
     - Groups on templates 0 to 2 and K = 128. A window entry or a coefficient ring entry of series 3
       is flipped before the last pass. The record is exact except the map's parity bit, without
       ``ag_parity``, and exactly one ``EV_PARITY`` with field ``AG_FIELD_SERIES`` and series 3 is
       counted.
   * - ``tpl_flip_used_series_window``
     - Port 3's groups on template 1. A window flip of series 1 marks exactly the bunches that took
       it. Empty bunches took it, so ``ag_parity`` is set and the series event comes before the
       pedestal event.
   * - ``tpl_flip_used_series_rotator``
     - Every bunch filled and a double-bit error in port 3's word at bunch 40. A ring flip of series 1
       marks the 79 bunches that took it, bunch 40 stays unmarked and exact, and ``ag_parity`` stays
       clear.
   * - ``tpl_class_ram_sbe``, ``tpl_class_ram_dbe``
     - One or two flips in bunch 40's class RAM word in the last pass. One ``EV_SLOT_SBE`` and an
       exact record, or one ``EV_SLOT_DBE`` with bunch 40, that bunch untrusted, the raw values exact
       and bunch 41's corrected value changed by the recursion.
   * - ``tpl_slot_word_dbe``
     - Two flips in bunch 40's slot word in the last pass. Only bunch 40 is marked, and the pedestal
       and every other value are exact.
   * - ``tpl_ag_held_into_readout``
     - The afterglow unit's coefficient acknowledge is held low, and its progress count and the
       formatter's bound are held, so the next readout starts during the correction. Within 4 cycles
       of the class start the unit raises an illegal-state fault with the correction's tag. Nibbles 1
       and 2 are dropped, nibble 3 is exact with a skip count of 2, and no timeout is counted.

``afterglow_history_parity`` and ``ag_upset_newest_history`` strike series 0 and are judged by the
same marks. The newest-entry strike now lands in the cycle in which series 0's last step value is
checked, because the slot write comes after the combination.

The upset checker takes an untrusted bit that the afterglow unit adds as covering only its own
bunch's corrected value. Such a bit no longer makes the whole orbit untrusted under the reader rules,
and it covers a raw value only when a slot double-bit error was counted, so a changed pedestal needs
``ag_parity``.

``tb_afterglow`` checks the four series and the combination bit for bit against its own reference,
with four distinct templates at K = 0, 1, 16, 37 and 128, bunches without a valid group, a class of
one group, class RAM errors, series faults in an unused and in a used series, and a readout during a
correction. It failed its watchdog at five of twenty seeds, because a class RAM read in flight at a
flush came back as the next job's first read (design review TR-6). ``tb_mu`` checks the class values
on the class port bit for bit in every nibble, with a class of one group, an empty class, no valid
group, a selection write in a readout and a dropped nibble. ``tb_regs`` and ``tb_ctrl`` check the
template registers, the store mapping, the access rule and the clear of the larger store.

Release checks
--------------

The rows of ``dv/top/tb_tests_release.svh`` check the registers, RAMs and counters added since release
1.0 across a self-test, a hardware reset, a soft reset and CLEAR. The last two rows run in scan mode at
n = 4 and L = 80 with both sections on, LE_SCAN_PORTS, the pairs and the out-of-time windows away from
their reset values, and all four templates in use. The first two run at L = 80 with the default
settings.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Case
   * - ``release_template_writes_in_selftest``
     - Writes to templates 1 to 3 sent right behind a self-test start are refused and counted, and a
       template word reads 0 during the self-test. A selection write in the self-test is taken. STATUS
       read after the writes must show the self-test still running, and every template word reads 0
       after it.
   * - ``release_selftest_class_ram``
     - Bit 7 of word 5 held at 1 in the afterglow class RAM and in the auxiliary RAM of slot 0 sets
       exactly SELFTEST_RESULT bits 20 and 18. A second self-test with the bits free gives 0.
   * - ``release_hw_reset_values``
     - A step before the run, a step and a flushed step in the run, then a hardware reset in orbit 2.
       The later registers, SCAN_STATUS, NIBBLE_SIZE, the template words, ``RFC_STEP_IGNORED`` and
       event counters 21 to 24 must read their reset values.
   * - ``release_soft_reset_and_clear``
     - A soft reset after a flushed step clears the step number and keeps the step-uncertain flag
       (SCAN_STATUS 0xC000_0000), every later register and every counter. The next accepted step
       clears the flag. At least three records must match the model, and CLEAR then zeroes
       ``RFC_STEP_IGNORED`` and event counters 21 to 24 and leaves the registers.

Sequencer and reset rows
------------------------

These rows check the strobe relock, the BCR check and short hardware resets at the ports. Each of the
first six failed on the RTL before its mend, on both engines. The testbench can leave out one strobe
while the inputs still change on the driver's crossings, and a test can name the crossings that the
block samples early during a late relock, where the model takes the previous crossing's port words and
command bit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Case
   * - ``strobe_late_first_strobe_missing``
     - The strobe moves p = 7 to 11 cycles later for good and its first moved strobe is left out, one
       shift per nibble (L = 80 to 99, bc_offset L/2). Every strobe has had its crossing, so the relock
       is late: no crossing gained, BCRs on time, map word 7 0xffff0c00 and three ``EV_PORT_TAG`` per
       shift, as the model gives them.
   * - ``bcr_missing_before_run_start``
     - The BCR before the run's first orbit start is left out (once one, once two), and the next comes
       two crossings late inside the run (L = 80, bc_offset 0). It is adopted as a jump: map word 7
       0x00005401, no tag errors.
   * - ``bcr_two_early_in_restart_orbit``
     - Two BCRs early against one expected position in a restart orbit, where no jump is taken (L =
       100 to 119, bc_offset 7L/8 to L-1). Two ``EV_BCR_EARLY``, both in the restart orbit's
       ``bcr_count``.
   * - ``rdbk_one_cycle_reset_5``, ``_17`` (``tb_ctrl``)
     - ``rst_n`` low for one cycle 5 and 17 cycles after ``rdbk_oe`` rises on a read of ID. The outputs
       are low as specified, no checker fires, and later reads return the reset values.
   * - ``bcr_jump_twice_at_nibble_end`` (``tb_ctrl``)
     - Two jumps to bunch 0, each making the next orbit start follow a marked crossing at the end of
       the nibble, so the nibble runs N + 2 orbits (n = 4, L = 80). Map word 7 0x00009404 and the
       counters as the model gives them, and no checker fires.
   * - ``hw_reset_one_cycle_sweep``
     - Ten one-cycle and two two-cycle resets, one in each phase, during a record with the sink
       stalled, a read-back, a write frame, the coefficient clear, a self-test, processing and a nibble
       boundary. After each, the outputs are low as specified, a frame in the first crossing is lost to
       the idle guard, and a record matches the model.

``tb_orbit_seq`` checks the same three sequencer cases against a beam model, and ``tb_cmd_rx`` the
one-cycle reset in a read-back.

A bound checker must not fire on a legal reset of any length. Registers keep their values through a low
cycle of ``rst_n``, so a check that looks N cycles back starts N cycles after the reset, counted by a
shared counter. A check whose effect needs a cause N cycles earlier refuses the effect in those
cycles instead. On the simulator a disable condition reads the current ``rst_n``, so the attempt that
starts at the edge sampling the last low cycle is not disabled there, and forward checks take the
sampled ``rst_n`` in their antecedent.

Coverage
--------

``make coverage`` merges the coverage data of the Verilator rows of ``make test`` with
``verilator_coverage`` and writes ``build/coverage/report.txt`` with ``dv/coverage/report.py``. Only
files under ``rtl/`` count. A line is covered when a block that holds it ran in any instance of any
testbench, and a branch is every ``if``, ``else``, ``case`` item and ``?:`` arm that Verilator counts.
The report lists every uncovered line and branch by file, and every covergroup bin of
``dv/env/ulm_coverage.svh`` with its count, read from the coverage data because ``get_coverage()``
returns 0 under Verilator.

The target fails when lines or branches are below 90%, when an entry of ``dv/coverage/exclusions.tsv``
matches nothing, when a bin is never hit and has no reason in ``dv/coverage/gaps.tsv``, or when a bin
listed there is hit. ``dv/coverage/not_run.tsv`` lists a row whose data is kept out of the report, with
its reason. It is empty.

Verilator copies a module's task into every caller unless the task is marked, and the tests call the
step tasks thousands of times. Unmarked, the top-level testbench process became one generated C++
function of 16 MB (53 MB with the upset table, 10 MB in ``tb_ctrl``), whose compile ran past 45
minutes. The tasks of ``dv/top/tb_*.svh``, ``dv/upset/tb_upset.svh``, ``dv/ctrl/tb_ctrl.sv`` and
``dv/tb/regs/tb_regs.sv`` therefore carry ``/*verilator no_inline_task*/`` on the line after their
header, so each is compiled as a function of its own. Unmarked, ``tb_regs`` gave 72 MB of C++ and a
build of 200 processor-seconds, and marked 10 MB and 44 s. The runner passes a control file named after
the top and placed beside its file list (``dv/top/tb_top.vlt``, ``dv/ctrl/tb_ctrl.vlt``,
``dv/tb/regs/tb_regs.vlt``) to every Verilator build of that top, and these hold the waiver of the
resulting IMPURE warning. A task that writes a design register with a blocking assignment or a force
from the test process must stay unmarked, and so must every task that calls it, because Verilator
refuses that write outside the initial process (BLKANDNBLK). A wrong marker therefore fails the build,
and a missing one only makes the build larger. A new test task follows the same rule.

In the top-level testbench no process that waits on timing writes a design register. Verilator
evaluates the logic behind a register written by such a process at every clock edge as well as after
the clocked updates, and one such write anywhere in a build slowed every test of that build to less
than half speed (``records_exact_orbit80`` took 46.8 s with one such write and 19.8 s without). The flips,
forces and releases of the fault tests are therefore made by processes woken by a named event
(``dv/top/tb_flips.svh`` and a site process in each test file): the test sets a request at the negedge
where it strikes, fires the event, and reads the old and new values back 0.1 ns later, before the next
rising edge. The RAM flips and the upset campaign's strike are made by ``always @(negedge clk)``
processes. ``tb_ctrl`` makes its forces and releases the same way (the sequencer copies, the orbit
length copy, the auxiliary events and the auxiliary idle flag). Its rows that kept their settings then
took about a fifth less processor time on Verilator (``aux_events_map_ctrl`` 133.9 s against 163.0 s),
measured on a loaded machine.

Mutants
-------

``dv/mutants/table.tsv`` holds one changed line per mutant, with the test that must kill it. The table
is committed before a run, a row leaves it only when its line is gone, and later draws only add rows.
``run_mutants.py`` copies ``rtl/`` and ``dv/`` for each row, applies the line to the copy, lints the
test's build and runs the test on the simulator. A mutant is killed when its test fails. A wall-clock
limit or a compile error is no kill. Every row is printed with its processor seconds, and the run ends
with the total.

A mutant listed in ``dv/mutants/proofs.tsv`` is proved equivalent instead, with both trees read at
eight slots. The ``matched`` method pairs the registers of the two copies by name and proves them
equal by induction. The ``miter`` method proves a miter of the two copies, both started with every
register at zero, with signal correspondence followed by PDR. A row can name its own top and file
list, and a word of that list that begins with a dash is passed to the front end as an option. When
the top is an ``_equiv`` wrapper, the signals that the unit reads from its interfaces
become inputs shared by both copies, and the signals it drives are compared.

Two faults of the miter were found while M13 was moved to a smaller harness, and both are fixed:

- The front end drives an interface signal that nothing assigns from a buffer of x. ``setundef``
  did not take such a signal as undriven, so it never became an input, and the optimization of the
  miter set it to 0. The runner now deletes these buffers before it exposes the undriven signals.
- The miter ignored the output bits where the original was x, and ``setundef`` then turned the x of
  that mask into 0. A difference was only seen where the original held 1. The mask is gone.

Until then the miter rows (M13, M19, M33) were proved with every input of the unit at 0, and the
matched row with a wrapper (M31) with its inputs tied to x instead of left free. The first run of
``make mutants`` with free inputs proved all of them but M19, whose miter of the whole port receiver
has 152,540 flip-flops and was not decided within the 1,200 s limit. M19 is now proved with
stand-ins for the port receiver's delay-line RAMs, as M13 is below. The mutated loop writes only
``hits_q`` and ``hits_parity_q``, which no RAM input reads. It took 26 processor seconds, and a
mutant that inverts the parity bit written in the same loop fails on that harness at step 5.

The last run of ``make mutants``, in ``.ci/run`` alone on eight cores, passed with 308 processor
seconds over its rows. Every simulated mutant was killed, in 0.7 to 7.5 processor seconds each. The
proofs took 5 (M13), 15 (M18), 17 (M19), 12 (M26), 16 (M27), 1 (M31), 87 (M33) and 45 (M47)
processor seconds.

The background counters' rows M46 to M49 were drawn with seed 20 and run alone through the runner
on this RTL (``run_mutants.py --only``). M46, M48 and M49 were killed by ``tb_bkg_count`` in 2 to 3
processor seconds. M47 starts the search for the lowest failing group two places above the last
group, where the failure flags do not exist. The matched proof on the whole unit showed it
equivalent in 694 processor seconds, and it is now proved on a smaller harness (see
`M31 and M47 proofs`_).

A row stopped by the time limit is printed with the processor time of the processes that had
ended, because the killed solver is never waited for.

The templates' rows M50 to M66 were drawn with seed 30 from the lines added or changed since the
counters (``draw_mutants.py --since``, which also takes ``--files`` with line ranges). The unit
testbenches kill M50 to M57 and M61 to M66, some of them through a checker assertion or the cycle
watchdog. Three are proved equivalent: M58 and M59 (matched, on ``ulm_mu_bunch``) add a loop pass or a
multiplier past the last template, and M60 (miter, on the M13 harness) subtracts instead of adding
``REG_COEF_H`` in the store address, which is the same modulo 512 because the store address has 9 bits
at 8 slots and at 4096. M60 holds only while the store stays within 512 words. M53's line was
rewritten when a count of 32 became a shift, and M66 mutates the new line. M48's line in the
background counters was rewritten when both banks were added side by side, and M67 mutates the same
test on the new line (killed by ``tb_bkg_count``). The same change made the M47 proof slower, 255
processor seconds in ``.ci/run`` against 45, because its miter now holds both banks' adders. Run alone with three jobs
on a loaded machine, ``make mutants`` took 538 processor seconds over 59 rows, against 332 s before the
templates.

The templates changed the harnesses of M13 and M31. M31 now has stand-ins for the four series'
datapaths, the fetch, the class RAM, both combination copies, the pedestal copy, both dividers and the
guard, and took 1.8 s. M13's wrapper now compares the inputs of the configuration and store stand-ins
as well, in 7.2 s. That closed a gap: the old harness proved a store read enable without ``is_coef``
equivalent, and the new one gives a counterexample. Hand-made changes near both lines still give
counterexamples (for M31: K clamped to K_MAX - 1, a load that ignores the template index, the class
parity bit inverted, a class RAM read in every cycle of a step, series failures not gated by
``active``), and K clamped above K_MAX - 1 still proves.

M68 drops the sender's own ``record_bad`` from the next value of its record flags, so the flag
stays set only for the cycle after a failing word and a record whose failing word is not the last
before the CRC goes out with a good CRC word. It goes with the copy strikes on the same flags (see
`Directed upset tests`_), and its catching test is ``tb_formatter``.

M13 proof
~~~~~~~~~

M13 sets the reset value of ``coef_stage2`` in the register file's read pipeline to 1. Once the
coefficient scrubber's state was triplicated, the miter of the whole register file took about 686 s,
with every input of the register file at 0. The proof now reads
``ulm_regfile.sv`` in full and replaces the configuration and the coefficient store in both copies
by stand-ins without logic (``dv/mutants/equiv/ulm_regfile_stand_ins.sv``), whose outputs become
inputs shared by the two copies. This covers every behaviour of the real submodules. ``coef_stage2``
drives only ``reg_bus.rdata``, so both copies give the submodules the same inputs and receive the
same outputs, and any sequence of those outputs is one of the input sequences of the proof.

We measured the proof with free inputs in three forms, on a loaded machine:

=============================== ================ ======= ===========
Harness                         Engine           Wall s  Processor s
=============================== ================ ======= ===========
Whole register file             scorr, then PDR  104     42
Stand-ins for the submodules    PDR              113     54
Stand-ins for the submodules    scorr, then PDR  13      4
=============================== ================ ======= ===========

The harness must still find a real difference. These mutants of the same read pipeline were run on
it by hand, with the same method:

============================================== =========== ================================
Mutant                                         Expected    Result
============================================== =========== ================================
``read_stage2`` resets to 1                    different   counterexample at step 2
``coef_stage2`` takes ``read_stage1``          different   counterexample at step 4
read data selected by ``coef_stage1``          different   counterexample at step 4
``coef_stage1`` resets to 1                    equivalent  proved
============================================== =========== ================================

M31 and M47 proofs
~~~~~~~~~~~~~~~~~~

Both proofs read the mutated file in full and replace the submodules below it by stand-ins without
logic, as for M13. Their wrappers (``ulm_afterglow_core_equiv`` and ``ulm_bkg_count_core_equiv``)
also compare every input of every stand-in, through hierarchical references into the unit. The
proof itself therefore shows that the mutated line changes nothing the submodules receive, which is
what lets the stand-ins cover every behaviour of the real submodules.

- M31 changes the clamp of K in ``ulm_afterglow.sv`` from ``>`` to ``>=``. At K_MAX both clamp to
  K_MAX, so ``k_start`` is the same function of ``afterglow_k``. The datapath with its lanes, the
  fetch, the pedestal copy, both dividers and the guard are stand-ins
  (``dv/mutants/equiv/ulm_afterglow_stand_ins.sv``), and the triplicated registers stay real. The
  matched method proves it.
- M47 starts the search for the lowest failing group at NUM_GROUPS + 1. The unit has only
  ``ulm_tmr_reg`` below it, and its seven triplicated registers are stand-ins
  (``dv/mutants/equiv/ulm_tmr_reg_stand_in.sv``). The miter method proves it.

Most of the old M47 time was spent before any proof. The front end takes the sums (two banks of 32
groups) as a memory with 64 write ports. On the harness with register stand-ins, building the miter
took 257 processor seconds, 128 of them in the write-port priority pass of ``memory -nomap``, and
the rest of the 310 went to the solver. The row reads the unit with ``--no-implicit-memories``, so
the sums are plain flip-flops, which is what ``memory_map`` made of them anyway.

The two extra iterations of M47 read ``add_fail`` past its last bit. The front end gives these bits
as x, and the miter's ``setundef`` takes them as 0, so the proof shows the mutant with them at 0.
Synthesis may take them as 1 instead. The iterations then write group 1 or 0 to ``add_fail_group``,
which any failing group overwrites later in the loop, and the event reads ``add_fail_group`` only
when some group fails. Two variants that force one or both of those bits to 1 were proved as well
(below).

We measured the harnesses with ``run_mutants.py --only`` on a machine shared with other work (load
average 15 to 20 on 8 cores). The matched proof of the whole background counters without memory
inference was stopped unfinished.

=========================================== ===================== ======== ===========
Harness                                     Memory inference      Method   Processor s
=========================================== ===================== ======== ===========
Whole afterglow unit                        yes                   matched  354
Afterglow stand-ins, inputs compared        yes                   miter    2
Afterglow stand-ins, inputs compared        yes                   matched  1
Whole background counters                   yes                   matched  414
Whole background counters                   yes                   miter    337
Register stand-ins, inputs compared         yes                   miter    310
Whole background counters                   no                    miter    68
Whole background counters                   no                    matched  over 344
Register stand-ins, inputs compared         no                    matched  294
Register stand-ins, inputs compared         no                    miter    45
=========================================== ===================== ======== ===========

On the final tree, ``run_mutants.py --jobs 2 --only M31,M47`` proved M31 in 1.0 and M47 in 43.8
processor seconds, 43 s in all, against 354 and 414 s on the whole units in the same conditions.
Because the runner changed, all eight proof rows were run again with ``--only`` and two jobs. Every
one stayed equivalent, in 4 (M13), 14 (M18), 16 (M19), 13 (M26), 16 (M27), 1 (M31), 97 (M33) and
48 (M47) processor seconds, 209 s in all.

The harnesses must still find a real difference. These changes of the mutated lines were run on
them by hand, with the row's method and, for M31, with the miter as well to get a trace:

=============================================================== ========== ==========================================
Change                                                          Expected   Result
=============================================================== ========== ==========================================
M31: K above K_MAX clamped to K_MAX - 1                         different  8 cells unproven, counterexample at step 1
M31: K clamped from K_MAX - 1 up (``>= K_MAX - 1``)             different  8 cells unproven, counterexample at step 1
M31: K clamped only above K_MAX + 1                             different  1 cell unproven, counterexample at step 1
M31: K clamped above K_MAX - 1 (``> K_MAX - 1``)                equivalent proved
M47: search starts at NUM_GROUPS - 2                            different  counterexample at step 1
M47: search goes upwards, so the highest failing group wins     different  counterexample at step 1
M47: search stops at group 1                                    different  counterexample at step 1
M47: search starts at NUM_GROUPS + 1, both extra bits read as 1 equivalent proved
M47: search starts at NUM_GROUPS + 1, only bit 33 read as 1     equivalent proved
=============================================================== ========== ==========================================

The counterexamples come at the first step because the outputs of the stand-ins are free from the
start. None of these changes is in the product or in the mutant tables.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``dv/mutants/planted.tsv`` has the format of the mutant table, but its rows are deliberate test
bugs. Each removes one protection in a copy of the tree, never in the product, and passes only when
its test fails on that copy. ``make planted`` runs them with ``run_mutants.py --planted``, and
``make ci`` runs ``make planted``.

===== ========================================================= ==========================
Row   Protection removed                                        Test that must fail
===== ========================================================= ==========================
P01   the second data register of the slot RAM, compared for    ``fmt_upset_ag_read_data``
      the afterglow's reads
P02   the vote of the valid bit of the afterglow's event        ``ag_upset_event_output``
      output, which is taken from the struck copy
===== ========================================================= ==========================

Both strikes now land where an unprotected flip changes the record. On the final tree ``make planted``
passed, 54 processor seconds for both rows. With P01 the struck record differs from the model and is
flagged only by the later word checks ("flags"), where the test expects the slot's double-bit flag.
With P02 the afterglow unit's parity event leaves without its vote and the record is flagged by the
reader's rule, where the test expects ``ag_parity``. Neither copy sends a record that the model
does not predict, because other checks still catch the changed words, so these rows show that the
tests see the missing protection, not that a record would go out wrong without it.

Read-and-restart proof
----------------------

The proofs in ``dv/formal/hist_acc`` run at eight slots. The accumulator's harness
(``ulm_hist_acc_formal.sv``) watches one word, picked by the solver during reset, and keeps a reference
of its counts since the last restart. Its properties are that the word leaves only in its own restart
crossing and only once, that it carries those counts and the right status, that the restart write
never comes before the read, that every readout reads it exactly once between start and done, and
that no word leaves outside a readout. The same properties run in the simulator as concurrent
assertions (``tb_hist_acc_formal``, about a thousand readouts).

The unbounded proof is split so that the solver finishes. The invariants of the harness are written
as assertions, each checked in its own cycle, and every one is proved.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Task
     - Proves
     - Method
   * - ``hist_acc.sby ecc``
     - a word written with its own check bits decodes clean
     - abc pdr, unbounded
   * - ``hist_acc.sby control``
     - schedule, pipeline, readout control and read-once properties, data assertions left out
     - induction, depth 1, real code
   * - ``hist_acc.sby data``
     - counts and status of the word read, with the control assertions assumed
     - induction, depth 1, stand-in code
   * - ``hist_acc.sby bmc``
     - every assertion at once, from reset
     - bounded, 24 cycles
   * - ``seq_restart.sby prove_zero``
     - restart orbits of a run are one sweep of bunches 0 to L-1, bunches stay below L, phases step
       as the accumulator's harness assumes. Every command, scan steps and flushes, the strobe, the
       run enable and the held tags free, n from 4 with scan mode on, bc_offset mod L = 0
     - induction, depth 2
   * - ``seq_restart.sby prove_any``
     - the same for any bc_offset
     - induction, depth 2

The sequencer proof found that a BCR adopted in the last crossing of a restart orbit, with bc_offset
mod L not 0, sent the count back into the orbit with its restart flag, so part of the orbit was swept
twice and those words were read out twice. The adoption is now deferred there too (design review
R5-1). ``seq_restart.sby bmc_any``, the bounded search that found the counterexample at 144 cycles,
stays in the file and is not run in CI, because ``prove_any`` covers it.

The auxiliary histogram has its own harness in ``dv/formal/aux_hist`` with the same properties for
one watched word of three codewords: the word leaves once, in its restart crossing, with the sums of
the values of its run crossings since its last restart, and the restart writes the crossing's values
alone. ``aux_hist.sby ecc`` proves that a word written with its own check bits decodes clean (abc pdr,
unbounded), and ``aux_hist.sby prove`` proves the harness by induction at depth 2 with the stand-in
code. Its simulator twin is ``tb_aux_hist_formal``. Like the accumulator's, the harness drives no
injected bit error, which ``tb_aux_hist`` and the top-level tests cover.

The background counters have a harness in ``dv/formal/bkg_count`` that watches one group, picked
by the solver, and keeps a shadow sum of its counts over each nibble. It proves that every ended
nibble that was not abandoned hands its bank over exactly once per group, with the shadow sum, its
parity and the ended nibble's tag, that an abandoned bank is only cleared, and that a bank reads 0
after its hand-over. ``bkg_count.sby control`` proves the tag tracking and hand-over control without
any value assertion, and ``data0`` to ``data3`` prove the sums for a quarter of the groups each with
the control invariants assumed, all by induction at depth 1. One task for every group took 6.5
processor minutes, the five tasks together 271 s. Nibbles in the harness last at least 33 crossings,
and it drives no soft reset, section switch or injected bit error, which ``tb_bkg_count`` and the
top-level tests cover. Its simulator twin is ``tb_bkg_count_formal``. On copies of the RTL, a sum
that does not saturate, a bank that is not cleared and a sum sent after a discard restart each failed
the proof.

Planted faults were tried on copies of the RTL, with the harness before jumps and longer nibbles
were added to its stream: a restart write that keeps the old counts fails the data task and the
simulation, and a readout that ends one crossing early fails the control task.

Command decoder proof
---------------------

``cmd_rx.sby`` feeds the decoder a line of two frames of any kinds, with idle around them, random
fields, a gap of up to 9 idle crossings and at most one flipped bit anywhere on the line, at two
cycles per crossing. Its properties are that a clean line gives exactly its own commands (fast
commands, register accesses of this chip and scan steps with their numbers), that a line with one
flip gives no command that no sent frame holds and none twice, and that a frame lost to the flip is
always followed by a flush pulse, which is what sets the step-uncertain flag in scan mode. The last
property leaves out a flip inside the idle guard that follows a hardware reset, where a frame can be
lost without a flush. Scan mode is off after a reset, so this does not weaken the step-uncertain
rule.

The proof is bounded and runs as 18 tasks, one per pair of frame classes (fast, write, read or
step), with the write pairs split by the crossing of the flip, so that every task reaches 9
crossings past the last frame bit. With two jobs it took 303 s on this release, against 219 s before
the step frame was added. A later run of the whole ``make formal`` with two jobs, on a machine shared
with other work (load average about 25 on 8 cores), took 1,920 s and 987 processor seconds, 893 of
them in the decoder's tasks. The depth of every decoder task is what its two frames, the longest gap
and the 9 crossings after the last frame bit need, and no more.
Task ``fw`` took 123 processor seconds, four times as long as ``wf`` at the same depth of 204
cycles, and the others took 4 to 72. Its simulator twin ``tb_cmd_rx_flip`` runs 2,000 random streams and flips
each of the 32 bits of a step frame in turn. Planted faults on copies of the RTL (a flush left out for
format errors, and a step number read one bit off) fail the proof and both testbenches.

Upset campaign
--------------

``make upset`` flips one bit of one flip-flop per strike in the 256-slot build with full traffic on the
shortest orbit (L = 80) and nibbles of 2^8 orbits, K up to 128, both sections on, four distinct
afterglow templates and a sink stalling up to 90%, and judges every record against the model. An auxiliary word whose status is not
ECC_OK flags its eight section words. The struck nibble must be exact or differ only in values that its
record flags, where the reader rules of the specification (section "Fault handling") decide which
corrected values a flag covers. The later records must match the model after it has redone the struck
nibble's stray update from the flags that its record shows, as the specification derives the stray
state from them.

A strike falls anywhere in the nibble being counted, or in 30% of strikes in the processing window of
the nibble before it. The next strike waits for the record of the nibble after the struck ones, so a
strike costs two nibbles, or three in the processing window. A strike whose record differs is followed
by a reset. A run that ends without its summary, exits with an error or is stopped by the wall-clock
limit fails the target, and so does any silent corruption, later-nibble error or hang.

A nibble that the block loses and the model does not is charged to the next record's skip count
with one for itself and the skip count its modelled header carried, because a lost nibble that held a
slot gives that count back.

Runs of an even seed strike with scan mode on and nibbles of 16 orbits, so the step register, the scan
flags and the scan event slots are struck while they hold live values. Between strikes, once the record
after the struck nibbles has come, a step is sent before three strikes in four, one step in four with a
flipped bit. The next strike waits until the model has acted on the step, because a step that acts
inside a struck nibble ends it early. Records therefore carry changing step numbers and the
step-uncertain bit. In both modes templates 1 to 3 are drawn distinct from template 0 and from each
other, every group takes a random template, and groups 0, 8, 16 and 24 take templates 0 to 3, so the
class RAM and all four series carry values. The scan word travels in the error map, so the map's
``parity`` bit covers it as it covers the other map words. ``upset_campaign_34`` runs 12 strikes in
scan mode in CI.

Directed upset tests
~~~~~~~~~~~~~~~~~~~~

The rows ``acc_flip_*``, ``mu_upset_*``, ``em_upset_*``, ``seq_upset_*``, ``cmd_upset_*``,
``fmt_upset_*`` and ``ag_upset_*`` each flip one chosen bit of one register while it holds a live
value (``dv/top/tb_tests_exposures_*.svh``). The accumulation path tests tell the model which crossing
or word the flip spoils, and they and the read-back tests compare every record exactly in the
scoreboard. The other tests hand the records to the campaign's judge, so the struck nibble's record must be exact or differ
only in words that it flags, and every later record must match the model. Each test also checks the
event counters of its case.

A strike must be able to change a record when its protection is missing, or the test shows only that
a check fires. Four choices need a word:

- The stray check rows (``mu_upset_stray_select``, ``_compare``, ``_limit`` and ``_band``) run with a
  strike count of 1 and equal groups at a mean pile-up of 0.2, with group 13 at 0.3 of that rate in
  the struck nibble only. The modelled update masks the group, so the record after the struck one matches the
  model only with the struck update skipped, and the test requires that case of the judge.
- ``fmt_upset_ag_read_data`` flips raw bit 11 (1.0 in Q4.11) of a slot read that returns to the
  afterglow unit in the last pass. Unchecked, the flip would move that bunch's corrected value by
  about 1.0 with no flag.
- ``ag_upset_event_output`` first flips the job's pedestal add flag, and then the valid bit of one
  copy of the event output while it carries the resulting ``EV_PARITY``. Without the vote the event
  would be lost, and with it the struck record's ``ag_parity`` flag and its count.
- ``mu_upset_event_output_copy`` does the same in the mu unit after a flipped bit of the stray
  limit, whose check raises the record's only parity event, and the struck record must keep its
  ``parity`` flag. Both event registers hold nothing between events, so a flipped valid bit there
  sends an event of code 0, which no record shows.

The formatter's copy rows flip one copy of a triplicated register of the sender while a record is
sent and require the exact record: ``fmt_upset_descriptor_copy``, ``fmt_upset_word_flags_copy``,
``fmt_upset_record_state_copy``, ``fmt_upset_record_bad_copy`` and ``fmt_upset_fail_raised_copy``.
``fmt_upset_aux_hold_copy`` does the same and then strikes the voted value, whose record must flag the
bunch's auxiliary status. The two rows of the record flags strike copy 2 of ``u_record_flags`` in
the bunch section, ``record_bad`` (bit 1) and ``fail_raised`` (bit 0) respectively. That record has no
failing word, so without the vote the ``record_bad`` strike would invert its CRC word, but the
``fail_raised`` strike would change nothing. That row shows only that the copy is outvoted.

A slot held in CORRECT by an upset must time out within the next nibble, or the reinit also frees
the next nibble's slot. ``fmt_upset_held_correct_n4`` (L = 256, 256-slot build),
``fmt_upset_held_correct_n4_orbit80`` (L = 80, 256-slot build) and
``fmt_upset_held_correct_n4_full_orbit`` (L = 4096, long) run that case in scan mode at n = 4 with
K = 128, the auxiliary section on and the sink stalled 90% of cycles. Long stalls are left out,
because the other slot carries every record alone while the held one waits. The upset is a lost done
pulse of the correction (the line is held low while the pulse passes), so the slot stays in CORRECT
until the formatter's bound. The test requires the fault within 16 cycles of 32 (2L + K + 96) cycles
after the job start and before the next nibble ends, and only the struck nibble lost, with every
later record matching the model. On the simulator the fault came one cycle after the bound (269,313
cycles after the job start at L = 4096), in orbit 8 of the next nibble's 16 at L = 256 and in
orbit 13 at L = 80. The short rows took 16 s to 21 s of processor time and the long row 119 s.

Release campaign
~~~~~~~~~~~~~~~~

The release campaign is the default of ``make upset``. It runs on the simulator with one build per
unit, 11 runs of 20 strikes in each of the 12 units, which gives 220 strikes per unit and 2,640 in all.
The seeds are 101 to 111, and the runs of the five even seeds strike with scan mode on (1,200 strikes).
``UPSET_SCAN=on`` or ``off`` (the runner's ``--scan``) sets scan mode for every run instead. The runs
start seed by seed over all units, so a stop time cuts every unit alike. After an RTL change it
is run as follows, here with 6 jobs and a stop time (17:45 UTC as an example):

.. code-block:: text

   make upset-regs
   rm -rf build/upset
   make upset UPSET_JOBS=6 UPSET_OPTIONS='--until 17:45 --timeout 1800'
   make upset-collect

``upset-regs`` must run first, because the flips are hierarchical writes to the registers of the
elaborated design. Its diff shows which registers moved. The runner starts no run that would end after
the stop time, judged by its longest run so far, and counts and prints every run it left out. The
collect step prints the tally by unit and by class with the strikes made in scan mode, every silent
corruption, later-nibble error or hang with the command that reruns it from the repository root, and
the wall-clock and processor seconds per strike of each unit with scan mode off and on.

The simulator compiles a run in about a second (its command of a per-unit run, given an unknown test
name, ended after 1.2 s), so the runs need no build of their own. On Verilator a build of one unit
took 128 s to 230 s on one thread, depending on the load, and a strike of the command receiver cost
10.6 s of processor time against 3.7 s on the simulator for the same seed number
(``make upset UPSET_RUN=--verilator UPSET_SEEDS=1 UPSET_STRIKES=20
UPSET_OPTIONS='--units u_cmd_rx --first-seed 102'``), so the release campaign uses the simulator.

The cost of a strike was measured per unit with ``make upset UPSET_SEEDS=2 UPSET_STRIKES=20
UPSET_JOBS=2 UPSET_OPTIONS='--first-seed 102'`` on the simulator at L = 80, 40 strikes per unit,
while the machine ran at a load of 10 to 22 on 8 cores. The mean is 5.1 s of processor time per
strike, so the 2,200 strikes of the release campaign need about 11,300 s of processor time, or about
32 minutes on 6 free cores. The longest run (mu, 20 strikes) took about 3 minutes, which adds to the
tail. Under the load of the measurement wall time was 5% to 20% above processor time. On a quieter
machine a run took up to 1.2 s of processor time per second of wall time, so 6 jobs can take about 7
cores.

============== ====================== =====================
Unit           Processor s per strike Wall s per strike
============== ====================== =====================
cmd_rx         3.8                    4.0
orbit_seq      4.5                    4.8
regfile        5.0                    5.5
port_rx        4.1                    4.5
group_reduce   5.1                    5.7
hist_acc       6.3                    7.4
mu             7.3                    8.9
afterglow      5.1                    6.2
formatter      5.4                    5.7
err_mgr        4.8                    5.1
============== ====================== =====================

The other steps took the times below on the same machine.

=============================================== ===================================== ==================
Step                                            Make target                           Measured
=============================================== ===================================== ==================
Register table from the elaborated design       ``upset-regs``                        22 s
Build of one unit on Verilator, one thread      ``upset UPSET_RUN=--verilator``       128 s to 230 s
Tally of the logs                               ``upset-collect``                     under 1 s
=============================================== ===================================== ==================

Results
~~~~~~~

For release 2.0 the campaign ran as ``make upset-regs``, then ``make upset UPSET_SEEDS=9 UPSET_JOBS=6
UPSET_OPTIONS='--until 11:40 --timeout 3600'``: 9 runs of 20 strikes in each of the 12 units, the
runs of seeds 102, 104, 106 and 108 in scan mode, with both sections on and four distinct templates in
every run. Every run ended with its summary. The RTL was the final one except the coefficient port's
handshake, which this campaign led to.

============== ======= ========= ======= ====== ================== ==== =======
Unit           Strikes No effect Flagged Silent Later nibble wrong Hang Scan on
============== ======= ========= ======= ====== ================== ==== =======
cmd_rx         180     180       0       0      0                  0    80
orbit_seq      180     180       0       0      0                  0    80
regfile        180     179       0       0      0                  1    80
port_rx        180     162       18      0      0                  0    80
group_reduce   180     163       17      0      0                  0    80
hist_acc       180     144       35      1      0                  0    80
aux_hist       180     160       20      0      0                  0    80
bkg_count      180     107       73      0      0                  0    80
mu             180     176       4       0      0                  0    80
afterglow      180     165       15      0      0                  0    80
formatter      180     168       12      0      0                  0    80
err_mgr        180     158       22      0      0                  0    80
All            2160    1942      216     1      0                  1    960
============== ======= ========= ======= ====== ================== ==== =======

- The hang was a flip of the coefficient store's ``mu_busy`` flag in scan mode, which left the mu
  unit's gain load waiting for good (design review LR-22). The port's handshake is now triplicated,
  the register table was regenerated, and the register file's runs were made again.
- The silent strike was a judge fault. A flip of the accumulator's pending hit count poisoned one
  histogram word, which the record flags with ``hist_dbe`` and ``hist_first``, and the value that
  would have saturated was excluded instead, so ``saturated`` fell by one as ``excluded`` grew by
  one. The judge now accepts that (see the known issues), and the accumulator's runs were made again.

On the final RTL the register file's and the accumulator's runs were made again with ``make upset
UPSET_SEEDS=9 UPSET_JOBS=2 UPSET_OPTIONS='--units u_regfile,u_hist_acc --timeout 1800'`` in a fresh
build folder. Every run ended with its summary.

============== ======= ========= ======= ====== ================== ==== =======
Unit           Strikes No effect Flagged Silent Later nibble wrong Hang Scan on
============== ======= ========= ======= ====== ================== ==== =======
regfile        180     180       0       0      0                  0    80
hist_acc       180     144       36      0      0                  0    80
============== ======= ========= ======= ====== ================== ==== =======

The other ten units were not struck again, because the fix changed only the coefficient port.

With the auxiliary histogram the campaign ran as ``make upset-regs``, then
``make upset UPSET_JOBS=2 UPSET_OPTIONS='--until 22:10 --timeout 1800'`` on two cores beside other work,
which started 103 of its 121 runs in 101 minutes (18 not started for lack of time, so the first four units
got 10 runs and the others 9), and ``make upset-collect``. Every run ended with its summary and
exit 0. That run used the RTL one change before the last. The auxiliary histogram then formed the check
bits of its new word after the sum's register, so a flip in that register would have been written with
valid check bits. The change was found by reading the RTL, not by the campaign, and the unit's 11 runs
were made again on the final RTL with ``--units u_aux_hist`` (row ``aux_hist final``). The last row adds
up every row.

============== ======= ========= ======= ====== ================== ====
Unit           Strikes No effect Flagged Silent Later nibble wrong Hang
============== ======= ========= ======= ====== ================== ====
cmd_rx         200     200       0       0      0                  0
orbit_seq      200     200       0       0      0                  0
regfile        200     200       0       0      0                  0
port_rx        200     185       15      0      0                  0
group_reduce   180     158       22      0      0                  0
hist_acc       180     139       41      0      0                  0
aux_hist       180     160       20      0      0                  0
aux_hist final 220     199       21      0      0                  0
mu             180     175       5       0      0                  0
afterglow      180     171       9       0      0                  0
formatter      180     174       6       0      0                  0
err_mgr        180     164       16      0      0                  0
All            2280    2125      155     0      0                  0
============== ======= ========= ======= ====== ================== ====

The auxiliary section was on in every run, so the strikes also reached the reducer's auxiliary stages,
the slot auxiliary RAMs' access registers and the sender's section. The release 1.0 campaign (2,200
strikes on the release 1.0 RTL, 0 silent, 0 later-nibble errors, 0 hangs, 148 flagged) is not repeated
here.

An earlier run of the same campaign on this release found one hang: bit 3 of the sender's FIFO count
flipped between two records, the FIFO loaded a stale word outside a record and the sender never became
idle again. The fix is design review row R6-1, with the directed tests ``fmt_upset_idle_fifo_count``
and ``fmt_upset_record_state_copy``, and the campaign above ran after it.

With the scan mode the register table was regenerated for the step register, the scan flags and the
sequencer's two new event slots, and the campaign ran on the four control units that changed, as
``make upset UPSET_SEEDS=5 UPSET_JOBS=5 UPSET_OPTIONS='--units u_cmd_rx,u_orbit_seq,u_regfile,u_err_mgr'``.
The campaign testbench kept scan mode off then. One strike of the register file flipped bit 1 of the
coefficient scrubber's state, which wrote a stale word into all three copies and corrupted the next
nibble (design review LR-10). The scrubber's state is now triplicated, and the register file's five
runs were made again on the final RTL (row ``regfile final``). The other units were not struck again.

============== ======= ========= ======= ====== ================== ====
Unit           Strikes No effect Flagged Silent Later nibble wrong Hang
============== ======= ========= ======= ====== ================== ====
cmd_rx         100     100       0       0      0                  0
orbit_seq      100     100       0       0      0                  0
regfile        100     99        0       0      1                  0
regfile final  100     100       0       0      0                  0
err_mgr        100     85        15      0      0                  0
============== ======= ========= ======= ====== ================== ====

With the background counters the release campaign ran in full on their RTL, with both sections on in
every run: first ``make upset UPSET_SEEDS=6 UPSET_JOBS=2 UPSET_OPTIONS='--units
u_bkg_count,u_group_reduce,u_formatter --timeout 3600'`` for the three units that changed, then the
defaults with ``UPSET_JOBS=4 UPSET_OPTIONS='--keep-finished --until 04:55 --timeout 1800'`` in the
same build folder, which ran the remaining 114 of the 132 runs. Every run ended with its summary and
exit 0. The register table was the one committed with the counters. The testbench was that of the
counters' last commit, before the configuration writes were shortened.

============== ======= ========= ======= ====== ================== ====
Unit           Strikes No effect Flagged Silent Later nibble wrong Hang
============== ======= ========= ======= ====== ================== ====
cmd_rx         220     220       0       0      0                  0
orbit_seq      220     220       0       0      0                  0
regfile        220     220       0       0      0                  0
port_rx        220     207       13      0      0                  0
group_reduce   220     195       25      0      0                  0
hist_acc       220     178       42      0      0                  0
aux_hist       220     203       17      0      0                  0
bkg_count      220     124       96      0      0                  0
mu             220     209       11      0      0                  0
afterglow      220     200       20      0      0                  0
formatter      220     214       6       0      0                  0
err_mgr        220     194       26      0      0                  0
All            2640    2384      256     0      0                  0
============== ======= ========= ======= ====== ================== ====

Of the 2,640 strikes, 817 fell in a copy of a triplicated register and 162 in a flip-flop RAM, and 818
fell in the processing window of the nibble before. A strike cost 5.6 to 10.0 s of processor time.

With the afterglow templates the register table was regenerated (2,893 flip-flop registers with
94,755 bits, against 2,241 and 74,921 before, and the class RAM's 32,768 bits), and the campaign ran on
the four units whose RTL changed, as ``make upset UPSET_SEEDS=5 UPSET_JOBS=3 UPSET_OPTIONS='--units
u_afterglow,u_mu,u_regfile,u_bkg_count --timeout 3600'``. Every run ended with its summary and exit 0.
The other units and the full release campaign were not run on this RTL. A strike cost 7.2 to 14.4 s of
processor time, about twice as much in the mu and afterglow units as before.

============== ======= ========= ======= ====== ================== ====
Unit           Strikes No effect Flagged Silent Later nibble wrong Hang
============== ======= ========= ======= ====== ================== ====
regfile        100     100       0       0      0                  0
bkg_count      100     54        46      0      0                  0
mu             100     99        1       0      0                  0
afterglow      100     95        5       0      0                  0
All            400     348       52      0      0                  0
============== ======= ========= ======= ====== ================== ====

Of the 400 strikes, 86 fell in a copy of a triplicated register and 51 in a RAM word, and 111 in the
processing window of the nibble before.

The previous release ran the campaign on Verilator with one build of every unit (696 strikes) and, before
that, unit by unit on the simulator (451 strikes), with no silent corruption, later-nibble error or
hang. Before the hardening, 2,000 strikes gave 57 silent corruptions, 2 later-nibble errors and 1 hang.
