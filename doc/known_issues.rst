Known issues
============

This page lists every missed target, unbuilt step and known weakness of
release 1.2 (release 1.1 with list size 16, release 1.1 being release 1.0 with
the broadcast channel path) and of the base-station build of release 1.3,
which is in development, each with its reason. A test or proof that fails and stays in is
also listed in ``dv/known_issues.txt`` with the kind of failure expected,
which the test and proof runners read, so that CI reports that failure as
XFAIL and does not fail on it.

Missed targets
--------------

* Early termination. On noise-only jobs at A = 40, L = 8, AL 8 and 16, the mean
  decode cycles with early termination on are 0.940 of those with it off
  (0.942 at AL 8, 0.938 at AL 16), against a target of at most 0.60. Measured
  by ``make test`` (``dv/perf``, test ``et_noise``, which ``make test-full``
  runs now). The test fails on this figure and is listed as an expected
  failure. The records are identical
  in both modes except CYCLES. The reference model shows the same: of 144 such
  jobs only 3 lose every path at the first CRC node, and 103 lose their last
  path at the parity node that holds CRC rows 2 to 7, near the end of the
  decode. No exact rule can stop a list before its CRC checks, so the target
  cannot be met while outputs stay bit-identical.
* Equivalence of the routed instance (``make pnr``). The equivalence
  sign-off is made unit by unit, as the requirements allow past 40,000 cells.
  Every unit and SCL sub-unit laid out alone has a proof of its routed
  netlist, and the glue of the SCL core and of the instance is proved on its
  synthesis netlist with its units as black boxes. The routed netlist of the
  whole instance, which is the timing layout of the paths between the units,
  has no proof: three whole-instance runs of releases 1.0 and 1.1 (about
  470,000 cells) ended without an answer within 3,000 s, the instance now has
  927,683 cells in the phone build and 993,803 in the base-station build, and
  the SCL core alone had no answer on its synthesis netlist (226,742 cells)
  after 2,700 s, with 0 of 4,194 compare points decided. The glue is proved on
  a synthesis netlist only, because no block is laid out with its units as
  boxes. The check fails no block on this, and prints that the instance's
  routed netlist is not proved.
* The sign-off check reads the equivalence checker's verdict, exit status,
  compare-point and output counts, the hash of the netlist and the reference,
  and prints the checker's claim, but it does not check which cells a unit's
  proof compared only at their pins. In the phone build's run of the layout
  page the claims name boxes only where the block has macros, as many as its
  macros (42 in the soft-bit buffer, 48 in the LLR memory), and the eight
  units of each glue. That was read from the printed claims, not checked.
* CI time on two CPUs. A ``.ci/run`` of commit 90bf477 (a clean clone with an
  empty HOME, pinned to CPUs 0 and 1 with ``taskset -c 0,1``) passed in 5,624 s
  (93.7 minutes), inside the limit of 120 minutes but well above the aim of
  half an hour. Its proof lane took 2,683 CPU seconds (``tracker_spacing`` in
  138 s). CI reaches this only by leaving the runs listed below to ``make
  release``. CI has grown since (the pre-screen's tests and the one-cycle
  reset cases, 32.3 minutes on eight cores at commit eb67021 against 25.9
  before), and it has not been timed on two CPUs again.

* Early termination at L = 16. On noise-only jobs the cycle ratio is 0.947
  (``make test``, ``dv/perf``, test ``et_noise_l16``, which ``make test-full``
  runs now), for the same reason as
  at L = 8. Records are identical with it on and off.
* Noise-only rejection of the SC pre-screen. At the default thresholds the
  model rejects 0.99 % of noise-only N = 512 jobs at AL 8 (T 76) and 0.59 % at
  AL 16 (T 77), against a target of at least 90 %. Measured on the model with
  ``dv/model/screen_thresholds.py noise`` (10,000 jobs per level, see the
  verification page, section SC pre-screen thresholds), not yet on the RTL.
  At the operating points the ratio 256 P / M of noise lies inside the range
  of decodable codewords, so the threshold rule, which allows 0.02 % of them
  to be rejected, passes nearly all noise. Reaching 90 % needs T 67 or less
  at both levels, and T 68 (85 % and 88 % rejected) already gives 233 and 315
  block errors of 5,000 at AL 8 and 16 against the baseline's 55 and 58, so
  no threshold meets both screen targets at these points.

* UCI decode budget of shortened CRC11 codes. At N = 512, L = 8 and early
  termination off, shortened CRC11 codes with K near 164 take up to 831 core
  cycles against the decode budget of 800 of the interface specification
  (section List size). Measured by ``make test`` (``dv/unit/scl``, test
  ``uci_budget_short``, which fails as listed in ``dv/known_issues.txt``):
  831 at (A, E) = (150, 351) and (151, 351), 821 at (144, 345) and (152, 353),
  823 at (153, 359), 801 at (148, 345), and 743 and 655 at L = 4 and 2, within
  the budget. Their node lists are longer: (150, 351) has 55 nodes (18 rate-0,
  15 rate-1, 11 repetition and 11 parity), against at most 50 for a DCI code
  and for the unshortened K = 164 codes of ``uci_budget`` (758 to 790 cycles).
  A scan of every in-range CRC11 code of N = 512 with a cycle rule fitted to
  the core's counts (exact on the 113 DCI jobs of release 1.1, the PBCH jobs
  and 78 UCI jobs measured through the unit testbench, and not part of the
  model) puts 125 codes over 800, all shortened, with A from 136 to 153 and E
  from 319 to 359, and none above 831. The UCI latency bound of 1,000 +
  ceil(E/8) and the base-station DEADLINE_GUARD of 5,376 still hold for them.
  No change to the core was made for it. A shorter schedule per node would
  change the CYCLES that DCI and PBCH jobs keep from release 1.1 unless it
  applied to UCI jobs only.

Not built or not proved
-----------------------

* The SC pre-screen is built and integrated, and its sign-off is partial.
  Not yet done: the RTL measurements of its targets (noise-only slot within
  20,000 cycles, noise rejection and the screen-on error-rate points through
  ``make bler``, the latency targets with the screen on, the 450-cycle
  budget at the instance), the full reconfiguration stress with SCREEN_EN and
  the thresholds changed, the proofs that every job yields exactly one record,
  that a rejected job never yields a DCI or enters the core after its verdict
  and that a buffer or table set is never refilled while a reader holds it,
  and mutant rows drawn over the new lines. Both builds with the screen meet
  2.5 ns in ``make synth`` and every check of ``make pnr`` (see the layout
  page).
* A SCREENED record is a NO_DCI record with bit 57 set. Software that does not
  read bit 57 takes it for NO_DCI, with M and P in the RNTI and METRIC fields,
  which are 0 in an ordinary NO_DCI record.
* That a core token carries its slot's list code at the core start is proved
  by the scheduler proof to a depth of 18 cycles only. The unbounded tasks
  prove that the snapshot holds the slot's code, that every prepared token
  carries it and that the core token keeps the code it was prepared with. The
  missing step is that a slot stays open, and is not reopened, from a job's
  preparation to its core start, which is part of the core-start property
  that the unbounded task does not decide. A proof of the core token against
  the slot's code, with the unbounded properties assumed, had not ended after
  about 5 minutes.
* The SC pre-screen's buffer rule (no channel LLR buffer or table set is
  filled again while the screen, the core or the result unit still reads it)
  has no formal proof yet, which the design review asks for. The scheduler
  proof runs with SCREEN_EN at 0. The rule is checked by assertions in
  ``cmr_sched_seq`` and ``cmr_sched_sva`` and by the scheduler unit tests
  ``screen_*`` only.
* No proof bounds the time from ABORT to ABORT_DONE. The summary of an aborted
  slot waits until its packet has ended (TLAST or the next strobe), as
  specified, so ABORT_DONE has no bound of its own while the soft-bit stream
  stalls in mid-packet and no strobe comes.
* Eight of the scheduler's formal properties are proved to a depth of 18 cycles
  only (core start, drops and the overrun entry, summaries leaving the queue,
  close-token fields, ABORTED retirements and the bank read by expansion), and
  the FIFO is proved at a depth of 8 entries, not 64. The scheduler and result
  proofs are joined by contracts, not run as one proof, and the scheduler proof
  draws DCI sizes from four values and CCE offsets from 0 to 3.
* The coverage report leaves lines and branches unreached that have not each
  been reached by a test or proved unreachable. Most unreached lines are
  property declarations and constant functions that run at elaboration (the
  RAM wrappers' macro choice), which is why ``cmr_ram_1p`` and
  ``cmr_ram_1r1w`` are the lowest files. The unreached branches are spread over
  the register file, the soft-bit input, the scheduler's slot logic and the
  path sorter, among them the saturation arms of counters (the scheduler's
  pending skip count, the overrun count and beat counts) and arms of the
  sorter's simulation-only checks.
* No KLayout DRC, LVS or power analysis was run on the routed units.
* The sign-off of release 1.3 is partial. The UCI latency, row pass, core,
  slot and deadline targets are measured by ``dv/perf_bs`` (``make
  perf-bs``), which CI runs in the event simulator only (``make
  perf-bs-event``), because its Verilator pass adds a build of the whole
  instance, and ``make release`` runs it in both. These parts are missing or
  weaker than release 1.2's:

  * both builds are laid out and checked by one ``make pnr`` (commit
    6e2049e, see the layout page), but the base-station build lays out again
    only the units that ``UCI_EN`` changes, and the phone build's runs stand
    for the rest.
* ``make ci`` leaves these runs to ``make release``. One ``make release``
  (``JOBS=6``, commit ede1f71) passed 34 of 34 proofs, 852 of 852 suite
  tests, 136 model tests, coverage of every test and ``make compare-builds``
  (71 of 71 cases identical), then failed in ``make perf-bs``: Verilator
  refused the rate probe listed twice in ``dv/perf_bs/tb.f``. The list is
  fixed, and ``make perf-bs`` then passed 8 of 8 in both simulators.
  ``make mutants-full`` did not run in it and ran alone later (see the
  verification page). The runs left out: the event-simulator pass of ``dv/top`` and of the UCI cases of
  ``dv/top_bs``, 66 of the 77 phone cases of ``dv/top_bs`` (eleven stay in CI
  in Verilator), the Verilator pass of ``dv/perf`` and its five long cases
  (``reconfig``, ``et_noise``, ``et_noise_l16``, ``slot_l16`` and
  ``bler_subset``), one of the two passes of every ``dv/unit/scl`` test, the
  phone-build proof tasks ``generation/phone``, ``progress_core``,
  ``result/records`` and ``sched/prove``, the ``sorter_select`` tasks at
  narrowed widths, the tests of the two waived mutant rows (44 and 48), the
  proofs and tests of rows 3, 27 and 41, the Verilator lint of the other
  rows' copies, and ``make compare-builds``. A fault that shows only in one of
  these runs, for example one that only the event simulator sees on the
  instance's DCI cases, or one in the phone build's arm of an ``if (UCI_EN)``
  that only a proof would find, is found by ``make release`` and not by CI.
* In CI the event simulator runs the instance only through the eight short
  cases of ``dv/perf`` and the four of ``dv/perf_bs``. The instance cases of
  ``dv/top`` and ``dv/top_bs`` run in Verilator only.
* ``make mutants`` does not read the release-only list, so in CI a row's
  killing test can be a test that ``make test`` ran in Verilator only. A
  test that failed on the design in the event simulator, and is not listed as
  a known issue, would then count as a kill in CI. ``make release`` runs every
  test in both simulators.
* ``make compare-builds`` (``scripts/compare_builds.py`` in both simulators)
  runs in ``make release`` only, after ``make test-full``. On the records of
  the ``.ci/run`` of commit b1b167a it found 71 of 71 phone cases identical in
  Verilator in 0.14 CPU seconds, and failed in the event simulator because
  that run had left those cases out of it. CI does not compare the two builds'
  record files. The five phone cases that CI runs on the base-station build
  are checked against the same expected records, CYCLES included.
* The coverage figures of the CI selection (205 of 205 cover points, lines
  94.9% and branches 97.6%) come from merging the data files of the
  ``.ci/run`` of commit b1b167a without the left-out tests, not from a run of
  ``make coverage`` on this tree. The thresholds and the cover points are the
  same in CI and in ``make release``. The list now holds 213 cover points.
  The eight added since, ABORT and reset in the phases of a UCI job, were
  checked on the Verilator data of ``dv/top_bs`` alone, where the tests that
  CI runs hit all eight, not in a whole ``make coverage``.

Weaknesses
----------

* The result unit relies on the sequencer for two orders that it cannot check
  alone: every screened decode token gets exactly one verdict, and the verdict
  of a job that the core never starts comes before the core result of any
  later job. A missing verdict holds the record stream, and the unit tests
  only drive traffic that keeps both.
* A job of one whole-code node (UCI, N = 32) is checked against its exact
  bound in simulation only when it does not stop. No ``dv/unit/scl`` test
  aborts or resets such a job, and the two jobs of ``uci_whole`` with early
  termination on ran to the end of their only node, so the stop of such a job
  is checked by the proof ``progress_uci`` alone. That proof adds one task to
  ``make formal`` (415 s of wall time beside other jobs at a load average near
  30), whose share of the CI time has not been measured.
* The expected values of the SCL unit's UCI tests come from a restatement of
  the UCI construction and PC-leaf rules in ``dv/unit/scl/gen_cases.py``, on
  the model's own node decoders, sorter and tracker, because the model has no
  UCI construction or PC leaf yet. The unit test builds its channel buffers
  from the mother codeword by the bit selection of the rate recovery page and
  does not pass through the channel interleaver or rate recovery.
* A PC leaf keeps an empty sorter round to hold the schedule of a rate-0 leaf,
  which costs two cycles per leaf (six per PC code).
* Synthesis meets 2.5 ns in both builds (``make synth``, commit 6e2049e) with
  thin margins: +27.6 ps in the phone build, on a path from the node unit
  into the path sorter's stage-1 best mark (``s1_best_r``), with the register
  block's read path (``prdata_r``) next at +28.0 ps, and +47.0 ps in the
  base-station build, from the SCL controller into the LLR memory. The
  netlist slack is timed with ideal clocks and wires by fan-out, and
  synthesis trades spare time for area against its own estimate of the
  layout, so the worst paths move by tens to hundreds of ps with logic
  elsewhere while their RTL stays the same. At commit 25cd963 the phone build
  missed by 84.5 ps on the register block's read path and by 47.5 ps in the
  sorter's second stage. With the stage-1 best mark both meet. A rewrite of
  the register block's read select as a parallel AND-OR, tried on top of it,
  shortened that path from 36 gates to 14 but left the base-station build
  missing by 118.0 ps on the node unit's penalty select into ``next_pen_r``,
  so it was not taken. Each figure is from one run, and runs of one RTL gave
  the same worst slack with 1 to 8 threads.
* In the base-station slot model, an ABORT during expansion is taken to find
  no decoded UCI record posted yet, only RANGE records at the head of the job
  list. This follows from the specification's timing and has been seen on the
  base-station build only in ``uci_abort``.
* The model gives no cycle count for a UCI record, so the UCI cases of
  ``dv/top_bs`` and ``dv/perf_bs`` compare every record field with the model
  except CYCLES. ``dv/perf_bs`` checks a decoded UCI record's CYCLES against
  the core budgets only, and holds a CRC11 code of N below 512 to the N = 512
  budget of its K, because the budget table has no other N.
* The end of a UCI's row pass is not seen at the ports. ``dv/perf_bs`` takes
  rate recovery's ``o_done`` through a bound probe, which follows the row pass
  by the combining pass, and ties each ``o_done`` to its job by the order in
  which rate recovery takes jobs. The bound is checked only for UCIs whose
  rate recovery is not held by the core (22 UCIs, least slack 7 cycles).
* In ``uci_latency`` the 31 other descriptors are out of range, so that the
  instance stays idle while expansion takes its eight groups. The latency of a
  UCI behind decoding UCIs is not measured beyond the slot figure.
* The deadline cases of ``dv/perf_bs`` place the expiry from the large UCI's
  read start, which was read from a run of the design (1,685 cycles after its
  strobe at L = 8, 1,996 at L = 16). A change of the design's timing moves
  that start, and the test then fails until the case is placed again with
  ``perf_bs.py --calibrate``. The sink is held to the expiry or to 4,096
  cycles after it, and no longer hold was run. At the held 4,096 cycles the
  summary ended 4,161 cycles after the read start, against a guard of 5,376,
  and the slot after next still opened. The figure is at the port, not the
  cycle in which the context is freed. The guard was measured with a UCI of
  A = 53 (N = 512) only, with 20 FOUND records ahead of it.
* The wider job token (E of 14 bits and the UCI fields) and the 3-bit node kind
  add flops to every token copy and node list of the phone build. Their own
  area has not been measured. The whole phone build as integrated
  (``make synth``, two threads) has 119,529 um\ :sup:`2` and 783,622 cells,
  against 119,449 um\ :sup:`2` and 784,073 cells for release 1.2, a
  difference that also holds every other change since.
* The UCI error-rate points of ``make bler`` meet the target with a soft-bit
  scale per point that its SNR sets (see the verification page), 8 steps per
  unit of LLR at A = 12, E = 600 and A = 19, E = 120, and 4 at A = 40, E = 96.
  At the DCI scale of 8 the reference model misses 1.3 times the float baseline
  at A = 40, E = 96. At +2.3 dB Es/N0 with L = 8 and 5,000 realizations (not
  those of ``make bler``) the float baseline lost 61 blocks and the model 83
  (1.36 times), because about 42 % of the soft bits clip at that SNR. With 6 steps
  the model lost 70 and with 4 steps 60. On such runs the other two points met
  the figure at the DCI scale, A = 12, E = 600 at -11.0 dB (float 45, model
  44) and A = 19, E = 120 at -2.6 dB (float 43, model 49). These came from
  ``python -m cmrmodel.bler --uci A:E`` in ``dv/model`` (``--scale`` for the
  other scales). The instance takes the soft bits as the host scales them, so
  the figure at A = 40 holds only for a host that scales its soft bits for the
  SNR as the rule does. The model's counts at that point were known when the
  rule was set, while the instance's were not.
* Each UCI operating point comes from one scan of the baseline, 45 to 51 block
  errors deep, with no estimate of its spread. In the UCI error-rate run every
  UCI begins on a beat boundary and shares no slot with PDCCH or PBCH jobs.
  Mid-beat starts and mixed slots appear only in the ``dv/top_bs`` cases (for
  example ``uci_codes``), not in the error-rate run. No part of the UCI
  error-rate run is in ``make test``, as ``bler_subset`` is for the DCI points,
  so a change that breaks its vector writer shows only in ``make bler``.

* The node-end copy of partial sums and information bits is 95,929 cells
  (75,600 in the partial sums, 20,329 in the information bits, measured with
  the origins tied as the synthesis page describes), within 5 % of the
  100,000 cells under which they stay in flops. A form of the partial-sum unit
  written with generate blocks gave the same function in 170,617 cells, so
  the figure depends on how the unit is written, and a change to the unit must
  measure it again.
* The lower tile sets of the LLR RAMs have no write forwarding. That they are
  never read in the cycle of their write rests on the assertion
  ``a_lower_half_written_before_read`` in simulation.
* At L of 8 or less the core's cycle counts are checked against a table of
  release 1.1's counts (``dv/unit/scl/release_1_1_cycles.txt``, 172 jobs). The
  jobs that ``abort_tail`` reruns near their end have no count there, because
  release 1.1's testbench printed none for them. The cycle rule of L = 16 is
  checked on release 1.1's jobs only, and the new L = 16 jobs only against the
  model's records and the budgets.
* ``l16_first_crc`` kills every path at the first CRC bit by inverting CRC
  row 0 in the syndrome's start value, a table value the code constructor never
  gives. ``l16_high_winner`` and ``l16_upper_tie`` pick their jobs by a search
  of the model over fixed-seed draws, so a model change can pick other jobs.
  The instance case ``l16_winners`` picks its noise the same way, and the
  ports do not show which path slot a record came from, so that the winner
  sits in slots 8 to 15 rests on the model alone.
* The random banks of the scheduler's unit tests keep DEADLINE_GUARD at 2,048,
  so only the four directed deadline switch tests, the top-level tests and the
  proof change the guard at a commit.
* The result unit picks the path among 16 slots in one cycle. It meets 2.5 ns
  with +370.4 ps on that path in the unit alone, 240 ps less than at eight
  slots.
* The code constructor and the soft-bit buffer laid out alone meet hold at
  BC only with a hold margin of 50 ps. In the code constructor that adds about
  26,000 hold buffers on its registered outputs and 15 to 18 % to its area.
  Those outputs are timed against the 275 ps of ``i_clk_outputs`` while the
  unit's own tree reaches them at about 190 to 225 ps at BC, and inside the
  instance they never reach pins. The flow repairs hold on wires estimated
  from the global routes, which put the tree at BC some 20 ps later than the
  extracted wires of the sign-off do (211.9 against 189.5 ps at the register
  of the soft-bit buffer's ``o_disc_drop``), and an output loses all of that
  between global and detailed routing. With 20 ps the soft-bit buffer missed
  hold by 6.3 ps on ``o_disc_drop`` and ``o_disc_open``. The other units keep
  margins of 0 or 20 ps, and several met hold at BC by under 10 ps (see the
  layout page), so a change of their RTL or placement can make them miss in
  the same way.
* The netlist test's vector writer writes every case of the instance suite
  although ``make pnr-gate`` runs only ``regs``. It took 230 CPU seconds in
  the base-station build, and on two CPUs shared with other jobs it passed
  the runner's wall limit of 1,200 s once, hence ``PNR_GATE_TIMEOUT``.

* ``o_pready``, ``o_pslverr``, ``o_irq``, ``o_res_tvalid`` and ``o_sb_tready``
  are gated by ``i_rst_n`` so that they are low in the first cycle of a reset,
  which is a combinational path from the reset input to these outputs. It is
  timed under the port budgets in its own path group.
* The synthesis lint warns that two constant-table reads in
  ``cmr_code_crc_table`` can pass the end of their tables. Both reads are
  guarded by a range check one line above, which the tool does not follow.
* The RAM wrappers carry no run-time address assertions, because the models
  start from random state without a reset. The callers check their own
  address ranges.
* The CRC tracker's chunk counter takes events of at most 32 bits. Only the
  code constructor's node sizes keep events within that limit, which the
  tracker proofs assume and the simulation checkers assert.
* The check that no DEADLINE record leaves before its deadline is loose (the
  closest record of the tests leaves 386 cycles after its deadline), and the
  split of discarded beats around a context release is checked as a sum, not
  to the cycle.
* The CRC invariant reads the decoded codeword from the core result that a
  record was made from, through a tap bound to the result unit's ports, and
  pairs records with core results in the order that the microarchitecture
  gives. The tap cannot be bound into the synthesized netlist, so there the DCI
  records are checked only against what the record allows, what was sent and
  the model. No test makes a false alarm, so the branch that passes a DCI that
  was not sent because the model reports it too has run only on a copy of the
  checker that ignored the DCIs sent.
* ``abort_finish`` finds its ABORT cycles from a probe run of this release.
  A change of the decode timing moves the last sort and the finishing cycle,
  and the case then no longer hits them and can fail on a record that entered
  the FIFO before the ABORT. ``cp_abort_core_finish`` shows whether an ABORT
  still lands in the cycle the core's result is taken. ``abort_points_l16``
  takes its ABORT cycles at L = 16 from a probe run in the same way and has
  the same weakness.
* The rule that a record entering the FIFO at the edge of the ABORT write is
  posted normally was stated for job records only. The interface page now
  states it for the summary too (posted without the ABORTED flag), as the
  design behaves, the model reads it and ``abort_points_l16`` checks it. The
  statement was written from the design's behaviour, found by a probe.
* ``reset_l16`` places its resets in half-1 beats that were observed from the
  design. It requires ``cp_reset_half_one_apb``, so a change of the decode
  timing makes it fail until the case gets new reset cycles, rather than pass
  on a reset that hits no half-1 beat.
* ``uci_abort_phases`` and ``uci_reset_phases`` place their events in the
  phases of one UCI job by cycle. The column and row passes are placed from
  the staging timing of the rate recovery page, but the first PC leaf (706 to
  713 cycles after the strobe) and the last sort (865) were observed from the
  design, because the specification gives no cycle for them. Both cases
  require their cover points, so a change of the decode timing makes them
  fail until they get new cycles, rather than pass on an event in another
  phase. The cover points take the row pass from margins on the read stream
  (from T + 40 cycles after its last beat to ceil(E/8) cycles after it), not
  from a signal of the staging memory. If the column pass ever ended later
  than T + 40 cycles after the read, the row-pass cover point would count a
  cycle of the column pass.
* ``uci_deadline_first`` relies on windows for its read starts that follow
  from the specification's rules (UCI jobs start when appended, rate recovery
  takes one job at a time and reads one beat and one row group per cycle).
  The read starts it saw were 5, 93 and 670 cycles after the strobe, so its
  expiry at 302 has a margin of about 200 cycles on both sides.
* The ABORT points of ``uci_abort_phases`` all come before the job's record
  enters the result FIFO, so no UCI record is posted before an ABORT in that
  case. An ABORT between a UCI record and the next job's record is only
  reached by the mid-decode ABORT of ``uci_abort``, which accepts any prefix.
* ``uci_list_switch`` shows a UCI decoded under another list size through
  noise-only UCIs whose model record differs between the two list sizes. It
  does not make a noisy codeword differ, because codewords rarely do: for
  three codes (A = 20 to 30, E = 180 to 240, at -2 and -1 dB) and four pairs
  of list sizes each, 10 of the 12 searches found no realization among 200
  whose record differed. Its noise-only picks cost about 20 s of processor
  time in the generator of the suite.
* The instance testbench's file lists for ``dv/perf`` and the netlist test
  of ``make pnr`` now hold the UCI phase cover module (and ``dv/perf`` its
  probes), because ``tb_top`` instantiates it. Neither suite has been run
  since that change. The netlist has no internal names to bind, so there the
  probes are absent and the cover points are never hit, which no netlist test
  requires. The netlist tests of both builds also hold
  ``dv/tb/cmr_tb_reset_watch.sv``, which both cover modules now use, and they
  have not been run since either.
* ``uci_full_list`` of ``dv/top_bs`` takes about three times the processor
  time in Verilator that it takes in the event simulator (313.3 s against
  91.4 s in the ``.ci/run`` of the base-station build on six CPUs, as ``make
  test`` printed them), while the other UCI cases take about the same in
  both. The case places its last four strobes 60,000 cycles apart, and each
  of those slots posts its last record about 5,000 cycles after its strobe
  (5,005, 5,082 and 5,164 cycles for the first three, in a run of the event
  simulator with ``+verbose``). About 220,000 of its roughly 267,000 cycles
  are therefore idle. Verilator's processor time a cycle hardly depends on
  what the instance does (1.2 ms a cycle here and 1.3 ms in ``uci_codes``,
  with the cycles taken from the speed and wall time that Verilator printed),
  while the event simulator spends little on an idle cycle (0.34 ms a cycle
  here and 1.4 ms in ``uci_codes``, each with the test's own compile). In the
  gaps the testbench's monitors see no traffic and the case lists no read
  starts or expiries, so the testbench does the same small amount of work in
  every idle cycle. The cause is the length of the gaps, not the testbench.
  The vector writer treats older slots as finished after any gap of at least
  4,000 cycles, so gaps of about 10,000 cycles would drop some 200,000 cycles
  (about 200 s in Verilator), but whether the case's records stay the same
  with them has not been tried.
* The deadline tests place the expiry against job start cycles that were
  observed from the design in a run with the deadline far away, because the
  specification does not give them. They check that every job starts in its
  listed cycle and that the model's DEADLINE set follows from those cycles,
  but not the start cycles themselves. A design change that moves a job's
  start makes them fail until the case files get the new cycles.
* The cover-point checkers and some proof harnesses read internal signal names
  of the units, so a rename breaks their build. The include shared by the two
  expansion harnesses (``formal/cmr_fv_expand_env.svh``) also reads the
  harness's own tables and parameters by name, so a harness that renames one
  of them no longer builds.
* The branch figure of ``make coverage`` counts a branch point once for each
  module copy and testbench that holds it, as ``verilator_coverage`` lists
  it in its lcov output (for example, every arm of ``cmr_path_sorter`` is
  listed three times in the merge of the unit suites and ``dv/top_bs``).
  A branch of a unit that several suites hold therefore weighs more, and a
  branch that one suite reaches still counts as missed in the copies of the
  others. Lines are counted once per source line.
* The out-of-range cover points are hit when their rule holds, whatever the
  other rules give. The only UCI with K above 164 in the instance tests
  (``uci_range``, A = 154, E = 1,000) also has N = 1,024. The n_PC^wm points
  are taken from the job token at the start of rate recovery, not from the
  code constructor's choice of the minimum-weight position.
* Mutant waivers. Two survivors are waived (rows 44 and 48, with their
  reasons in ``dv/mutants/waivers.tsv``), which is the most the table allows.
  Both were drawn over the lines changed for list size 16. Row 44 writes two
  elements past the top of the capture register, which the simulators drop and
  so does the formal front end once the select is allowed, and row 48 changes
  a lint sink that drives nothing, so no test can tell either from the design.
  Their eqy proofs (``dv/mutants/eqy/m44`` and ``m48``) did not finish within
  20 minutes a run, twice each, while other jobs loaded the machine (load 32
  to 38 on eight cores). Row 44's first run decided 48 of its 49 partitions,
  among them the one that holds the capture register, and left the partition
  of ``o_res`` and ``metric_r`` undecided. Its second run, with that partition
  split, had proved 34 of 136 partitions and failed none when it was stopped.
  Row 48's runs spent the time reading the two designs, partitioning and
  building the proof model. Rows 54, 41 and 27, waived before, are now killed
  (row 54, by the four-state test ``l16_unknown_start``) or proved equivalent
  by eqy (rows 41 and 27, ``dv/mutants/eqy/m41`` and ``m27``), each in a run of
  ``scripts/mutants.py run --id N``.
* Mutant row 70 sets the UCI staging memory's second read stage
  (``r2_valid_r``) valid during reset instead of clear. That writes junk into
  the realigning buffer and its write count in the cycle after reset, and the
  start of the next UCI clears the count before the buffer is read, so no port
  shows it. The row survived every test of ``dv/unit/rate`` until the staging
  memory got the assertion ``a_read_in_row_pass`` (its read stages are valid
  only in the row and output states), which the row breaks in the first cycle
  after reset. It is killed by that assertion, not by a port difference.
* Mutant row 64 survived the rate suite until ``uci_restart`` was added. A
  UCI aborted in rate recovery and followed in the next cycle by another job
  was not tested in the rate suite before. Whether an instance test makes that
  timing was not checked.
* The waived mutant rows 44 and 48 survive every one of their tests in
  ``make mutants-full`` and have no finished proof (see the mutant table's
  waivers).
* The base-station rows 57 to 74 cover six units. The top's changed lines
  only pass ``UCI_EN`` and connect ports, which no operator of the mutant list
  changes, so no row tests the top's wiring of the base-station build, and
  ``rtl/common`` had not changed when the rows were drawn.
* Mutant row 22 was dropped while the line doing its job was still in the
  node unit, and a new row was drawn in its place. Its fault is back as row 56
  on that line and is killed (test ``k64``). We do not know whether row 22
  survived before it was dropped.
* Mutant row 20 was drawn on the seed read hit of the register file, a text
  that occurs nine times in that file. Since the first change of the file,
  the nearest-line search applied it to other read hits (CPMS, GUARD, then
  CFG), and a later update of the line numbers fixed it there. It is back on
  the seed read and killed (test ``reset_values``). The mutant script now
  refuses a repeated text away from the row's own line, so a row such as 19,
  20 or 25 needs its line number updated whenever lines above it move.
* One survivor of the mutant table (row 3) is proved equivalent only under
  stated conditions, at the level of the core's controller, with a written
  argument for the rest of the core. Row 1, which survived release 1.1's
  suites, is killed by the tests of list size 16, and its proof is kept. Row 27 is proved
  equivalent with the rate-recovery unit's two sub-units as black boxes, which
  both designs share unchanged.
* Two mutant rows had their text rewritten to follow a rename, with the same
  operator and fault on the line that does the same job. Row 13 follows the
  refusal decode to ``refused_nxt`` when PSLVERR became a register, and row
  15 follows its line in ``cmr_code_crc_table`` to the stage that the PBCH
  path inserted, where the same sum is now guarded by ``cut_valid_r``. The
  register file's rows (4, 13, 20, 30, 31, 32, 35 and 41) and row 27 got new
  line numbers when their lines moved, with the text unchanged, and so did
  every row whose text is unique in its file when the base-station build moved
  its lines (48 rows of 1 to 56).
* The reference model's PBCH encoder is compared with py3gpp's at every
  L_max, but only with a_29 to a_31 at zero, because py3gpp's BCH encoder
  leaves them zero. Where these bits are placed and, at L_max 64, left
  unscrambled rests on the model's own reading of TS 38.212 (section 7.1.1,
  Table 7.1.1-1, and section 7.1.2). py3gpp's BCH decoder assumes L_max 8, so
  the model's decoded payloads are compared with it at L_max 8 only.
* The model decodes a PBCH block with the channel flip, as specified.
  Freezing the known bits at their values instead is compared with it exactly
  only in the float decoder, on noisy LLRs that are never exactly zero. No
  fixed-point decoder freezes at value, and at a zero LLR the two methods can
  break a tie differently.
* In the model's tests, none of 36 blocks with a contradicting known value
  was found, so a FOUND record under a contradiction has not occurred. That
  such a record still passes its CRC rests on the check that the tracker's
  syndrome, started from the known bits, equals the syndrome of the restored
  block for any decided bits. The float baseline and the fixed-point model
  share the function that forms the transmitted known values, which is checked
  against the encoder, not against a second implementation.
* A PBCH job with no known bits whose soft bits were all written as zero is
  reported FOUND. With every LLR at zero the decoder settles on the all-zero
  CRC input, which passes CRC24C because the PBCH CRC has no leading ones and no
  RNTI, and the record carries the payload that descrambling gives it (it
  depends only on N_ID and L_max). Soft bits that were never written no longer
  lead there, because such a block is reported NOT_FOUND with INCOMPLETE set,
  but a host that sends zeros for an SS/PBCH block that was not transmitted
  cannot tell the record from a block that was sent.
* The instance testbench's CRC check of FOUND PBCH records computes the
  Gold sequence and CRC24C itself and compares them with py3gpp's once per
  run, but takes the payload interleaving G from the model through
  ``pbch.txt``. G is checked against py3gpp only through the encoder
  comparison, which covers payloads with a_29 to a_31 at zero.
* The slot model gives a PBCH job the last expansion cycle as the cycle its
  descriptor was read, because its job index is known only after the second
  pass. A deadline that expires earlier retires all of a slot's PBCH jobs
  exactly (``pbch_deadline``). That relies on no PBCH job starting before the
  expiry, which the specification implies but the ports do not show.
* ``pbch_commit_race`` shows that the commit lands before the previous slot's
  PBCH records are posted (PBCHS reads 0 at the applying strobe), not that
  those jobs are still queued rather than decoding. ``pbch_full_list`` checks
  order, skips and the 96-cycle expansion through the instance tests. The slot
  budget and the DCI latency with PBCH jobs present (review rows 15 and 17) are
  measured in ``dv/perf`` (``pbch_slot`` and ``pbch_latency``).
* The SCL core's PBCH sign flips were synthesized with the core alone only
  (``make synth TOP=cmr_scl_core SYNTH_F=rtl/scl/scl.f``), not laid out. The
  netlist slack of the core's worst path, from the step register into the LLR
  memory's flop stages, fell from 118.8 to 55.3 ps with them in runs of the
  same script, while the estimate still meets the clock.
* The proofs ``tracker_spacing`` and ``tracker_spacing_uci`` rest on 33
  lemmas in their harness. They are written for a spacing of 6 and name the
  core's internal registers (the node unit's valid flags, the sorter's two
  stages and the controller's state), so a change to the core's pipeline
  needs a change to them too. Both proofs tie the PC class table to zero.
  The table reaches only the metrics and the decided bits, not the control
  that they check. The other proofs that use pdr keep its
  anytime schedule and have not been timed under load.
* The proof ``tracker_spacing`` keeps the SCL core's sign flips off. With
  free flip bits it passed in 2,251 s against its 2,400 s limit, and with them
  tied off in 80 s (``formal/run_formal.py --only tracker_spacing``, both with
  pdr before the proof moved to induction). The
  channel words are free inputs, so a flip adds no value that they do not
  already take, but the flip registers themselves are not in that proof.
  A run with free flip bits and without pdr's anytime schedule was stopped
  after 8 minutes at a load average between 14 and 28, still lowering
  processes in its front end (``proc_mux``).
* Both PBCH points of ``make bler`` are at L_max 8 with known values that
  agree with the payload, and each DCI and PBCH SNR point comes from one scan
  of the baseline, about 50
  block errors deep, with no estimate of its spread. The generators of both
  error-rate suites start one process per CPU.
* The error-rate judge stops with a Python traceback (exit 1) when a batch's
  folder or ``frames.txt`` is missing, as after a generation that timed out,
  instead of naming the batch as it does for a missing ``received.txt``. The
  run still fails. ``dv/bler/run_bler.py --check-only`` does not check that
  the records came from the current generator. It draws the realizations and
  the baseline again from the current model, so a changed payload or noise
  draw shows as block errors, but a changed baseline decoder changes the
  baseline count silently. The UCI part alone prints the ratio to the
  baseline on its point lines. We kept that difference when the judges were
  merged, so that the output did not change.
* The early-termination comparison with PBCH jobs (``et_pbch``) runs four
  slots per mode, 54 records of which 16 are PBCH records, so its cycle ratio
  is a small sample.
* Mutant row 41's wider part-select is truncated when it is assigned to the
  10-bit N_ID field, and eqy proves it equivalent (``dv/mutants/eqy/m41``).
* ``make mutants`` runs the proof of row 41 after the row has passed its whole
  suite. The proof took between 2.7 and 16 minutes of wall time (235 to 282 s
  of process time) on a machine shared with other jobs, which adds to the CI
  time. Row 27's proof, which runs the same way, took 21 s of wall time (37 s
  of process time).
* The (512, 164) decode takes 790 of its 800-cycle budget.
* The ASAP7 macros have one typical timing view, which stands in at both
  corners.
* The scheduler stops preparation one cycle ahead of a slot's deadline because
  rate recovery starts the soft-bit read exactly one cycle after its token
  (its idle state goes straight to the read request). No assertion ties the two
  units, so a change of that latency would break the deadline rule unseen by
  the scheduler's own checks. The top-level deadline tests should then fail,
  because their listed read-start cycles would move.
* In the cycle that loads a slot's deadline, preparation for that slot is held
  whatever the value, because the value is computed from the bank in the same
  cycle. This costs one cycle of preparation per strobe, and with V = 1 a job
  that the rule would let start in that cycle waits and is retired instead.
  The unit tests do not check V = 1 with rate recovery freed in that cycle.
* A read takes three cycles (setup, one wait state and the completing cycle),
  because the address is decoded at the end of the setup phase and the read
  data is loaded from that decode. Writes keep no wait state.
* The INCOMPLETE bit is checked at the ports only against the model's records.
  The invariant checker does not see the soft-bit stream's written length, so
  it only refuses the bit on a FOUND PBCH record and on DEADLINE and ABORTED
  records. Incomplete slots come from directed cases only, because the
  reconfiguration stress of both builds always sends whole packets, so no UCI
  job of the base-station stress is incomplete either. In
  ``incomplete_retired`` the deadline part accepts DEADLINE from any job on,
  because the specification leaves the start cycles to the design.
* The base-station reconfiguration stress sends a UCI only where no DCI, PBCH
  block or earlier UCI of the packet took its soft bits. Of the in-range UCI
  jobs, 47 of 122 were not sent in ``reconfig_bs``, 670 of 1,205 in
  ``reconfig_full_bs_a`` and 761 of 1,299 in ``reconfig_full_bs_b``. No
  DEADLINE record was expected in any of the three runs, so the stress does
  not mix UCI jobs with deadline retirement. Such a job decodes the soft bits of
  the other job, and the model decodes them in the same way, so its record is
  checked but carries no codeword of its own.
  Its slots at numerology 2 and 3 have a deadline near enough that the model
  accepts DEADLINE for any tail of their jobs, as in the phone stress.
* The stress packets place their DCIs on jobs drawn from the whole job list of
  the slot, so a PBCH job can be taken as a DCI candidate (read in
  ``packet_dcis``, not seen among the 36 DCIs of the phone ``reconfig``). The
  DCI then takes the block's CCEs, and the block is not sent.
* The result unit compares a job's last beat with its bank's written length
  when it takes the core's result, which is exact only because a job starts
  after its soft bits are written or the length is frozen, and a context is
  not released before its summary. ``a_incomplete_settled`` checks this in
  simulation only. No proof covers it.
* The expansion's skip decision moved to stage 1. The new expansion was
  compared with the release 1.1 one cycle by cycle under random traffic in a
  harness that is not committed (four seeds of 20,000 walks, no difference),
  and a formal comparison at a small size had no answer after 3,000 s. The
  expansion proofs of ``make formal`` and the scheduler tests pass on it.
* ``make lint`` reads the RTL only. The checkers of ``dv/sva`` and the proof
  harnesses of ``formal/`` are compiled by the simulators and by the proofs,
  but no lint runs over them.
* The netlist slack of the instance moves by tens of ps between runs, and its
  margin is thin. The scheduler's summary take, from the head of the close
  queue through the result unit's ready decision, missed 2.5 ns by 84.4 ps on
  release 1.0 and by 81.2 ps at 132 endpoints in the synthesis step of
  ``make pnr`` on release 1.2 as it landed, after an earlier run of that RTL
  had met with +47.2 ps. The ready decision now comes from registers (see the
  synthesis page), and every endpoint of that path had at least +331.5 ps in
  ``make synth`` of the whole instance of release 1.2, which met 2.5 ns with
  +42.2 ps, its worst path in the SCL node unit. With the base-station build
  integrated, the worst path of both builds was the path sorter's second
  stage, and after its change it is again that node unit's penalty select
  (see above). The whole-instance layout and the netlist
  tests of ``make pnr`` ran on the RTL before this change, whose netlist the
  layout's repair closed (+354.9 ps at WC). The scheduler and the result unit
  were laid out and proved again on the changed RTL (see the layout page), but
  the instance was not laid out again.
* Every proof of ``make pnr`` holds under the settings of its job, which the
  checker names in its verdict: mode ``replace`` (each power-up of the netlist
  acts as some power-up of the RTL), registers matched freely rather than one
  to one, the reference's clock and reset logic not checked for its form, and
  the glitch and crossing guard as a best effort. No reset was named to the
  checker in any run.
* The port budgets have one insertion delay a virtual clock, while the clock
  tree is about 170 ps faster at BC than at WC. The maximum input delays count
  from the slow corner's figure and the outputs from the fast corner's, so the
  output hold check at WC is loose and the output setup check at WC strict by
  about as much.
* The minimum input delays count from the clock pin of the first flip-flop by
  name and follow the tree at each corner. That pin is one leaf of the tree,
  so the input hold check is as close to a neighbour's launch as that leaf is
  (the instance's tree spread over 230 to 311 ps at BC). In a unit laid out
  alone, a path from an input straight to an output is launched at the unit's
  own tree (about 220 ps at BC) and captured at the outputs' 275 ps, which is
  about 55 ps stricter than a neighbour on that tree would make it. Before the
  tree the inputs launch at its root, so the floorplan and placement reports
  show input hold failing by about the ideal latency. No step repairs hold
  there. The whole instance has not been laid out under this form, and its
  figures on the layout page are from the virtual clock.
* Two races of the screen against the core have not been reached at the
  instance ports: a reject in the cycle the core first presents the job's
  result, and a cancel in the second stage of the core's last sort. The screen
  takes about 90 cycles at N = 128 and 260 to 375 at N = 512 and starts every
  job no later than the core, while a whole core decode takes at least 134
  cycles, so only a job whose paths all die early at N = 128 ends near the
  verdict. Over the 600 jobs of ``screen_race_sweep`` (early ends from 68 to
  134 cycles) the closest verdicts came 1 cycle before the core's result (the
  cancelled result followed one cycle later) and 2 cycles after it, and no
  verdict reached a last sort. The record rule is the same for these races and
  their neighbours, which the cases do reach. Their two cover points of the instance testbench
  (``cp_screen_reject_at_result`` and ``cp_screen_cancel_last_sort``) are
  counted but are not among the test plan's cover points, for that reason.
