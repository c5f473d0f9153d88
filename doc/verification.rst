Verification
============

The block is checked against one transaction-level reference model in Python
(``dv/model/cmrmodel``), written from the specifications without reading the
RTL. Test vectors come from py3gpp's polar encoding and rate matching where it
covers the case, and from the model's own encoder where it does not, with NumPy
noise on fixed seeds. Every expected decision, metric and record comes from the
model or from py3gpp, never from the design.

The model's PBCH path (``pbch.py``) has its own BCH encoder, written from TS
38.212 section 7.1 and TS 38.211 section 7.3.3, which ``test_pbch.py`` compares
with py3gpp's BCH and PBCH encoders. It decodes a PBCH job as the
microarchitecture specifies: the applied known bits are frozen, the channel
LLRs are negated where the codeword of the known values is 1, and the
fixed-point decoder runs with one RNTI hypothesis of value 0. A float list
decoder that freezes the known bits at their values instead, without the flip,
serves as the independent baseline. The model's tests run with
``dv/model/tests/run_all.py``.

The model's UCI path (``uci.py``) has its own uplink encoder, written from TS
38.212 sections 5.3.1, 5.4.1 and 6.3.1, because py3gpp gives only the
reliability sequence and the CRC6 and CRC11 polynomials. It places the PC bits
with the five-cell cyclic register of the standard, while the decoder takes
their values from the class masks of the constructor, so the two forms check
each other. The float list decoder treats a PC bit as a frozen bit whose value
is the parity of the path's own earlier bits in its class, and ``bler.py
--uci A:E`` runs it beside the fixed-point model. ``test_uci.py`` decodes
noiseless codewords at every list size and checks the PC rule, the n_PC^wm
switch, the T boundaries of the channel interleaver, early termination on and
off and the absolute metric. ``test_uci_fixture.py`` compares the encoder with
the cases of an encoder written separately from the standard,
``dv/tests/cases/uci_encoder.jsonl``, and fails when that file is missing.
All 296 encoded cases of that file (u, d, e and f, the CRC bits and the
information and PC positions) and its 23 out-of-range cases agree with the
model. The same module runs that encoder's own checks
(``dv/xcheck/test_uci_encoder.py``).

Testbenches
-----------

Each suite is a folder with a file list ``tb.f`` and a test list ``tests.txt``.
The test list names the testbench module (``top``), the module that starts from
a random state (``dut``), optional generator commands (``gen``, run from the
repository root with ``{build}`` replaced by the suite's build folder) and one
``test`` line per test with its plusargs. ``scripts/run_tests.py`` runs a suite
in the event simulator or in Verilator. A test passes when the simulator exits
with 0 and the log holds ``TEST PASSED`` and no ``TEST FAILED``. Every
testbench has a cycle watchdog that fails the test.

A reset may last one cycle, and ``disable iff (!i_rst_n)`` only switches a
property off in the reset cycles themselves. A property that looks back from
its first cycle (``$past``, ``$fell``, ``$rose``, ``$stable`` or a checker
register compared with design state) would then compare a value from before
the reset edge with one after it. Such a property takes ``$past(i_rst_n)`` into
its antecedent, one term for each cycle it looks back, and a ``|=>`` property
takes ``i_rst_n``, because the event simulator judges ``disable iff`` on the
current value of a reset that a testbench releases at the clock edge. The
one-cycle reset cases of ``dv/top``, ``dv/top_bs``, ``dv/unit/sched`` and
``dv/unit/screen`` exercise this.

The event simulator runs the ``dut`` module in two states, so a read past the
top of a vector gives 0 there, where the standard gives x. A test can name its
own random-start module with ``dut=MODULE`` right after the test name.
``l16_unknown_start`` of ``dv/unit/scl`` names the RAM wrapper: the RAM
contents start random, and every register of the core starts unknown and runs
in four states. It decodes L = 16 jobs with a reset in mid-job. Its testbench,
like every test of the suite, fails when ``o_ready``, ``o_res_valid`` or
``o_llr_release`` is unknown after a reset, and compares every record field
with ``!==``, so an unknown value that reaches a record fails it. In Verilator
it is one more run from a random start.

=================== =========================================================
Suite               What it covers
=================== =========================================================
dv/unit/regs        register map, reset values, PSLVERR rules, commit timing,
                    read wait state and read timing, PBCH fields, PBCHS
                    counter and PBCH interrupt cause, and in both builds
                    (tests with ``+uci`` check an instance with ``UCI_EN`` =
                    1) CAPS, the UCI tables, UCIS and the UCI interrupt cause
dv/unit/sched       expansion, merging, issue order, deadline, abort, overrun
dv/unit/softbit     stream framing, discards, read stream behind the writer
dv/unit/rate        descrambling, combining, puncturing, shortening, PBCH
                    second descrambling at every v, and in the base-station
                    build the UCI staging memory, its aborts and a UCI
                    restarted in the first ready cycle after its abort
dv/unit/code        N, pre-freezing, information set, node list, CRC tables
dv/unit/sorter      2L-to-L selection, ties, normalization
dv/unit/tracker     syndromes, RNTI hypotheses, path deaths
dv/unit/scl         the SCL core against the fixed-point decoder
dv/unit/result      record packing, payload placement, PBCH restore, FIFO and
                    backpressure
dv/top              the instance through its ports: APB, slot timing,
                    soft-bit source with gaps, result sink with backpressure,
                    same-cycle commit and deadline cases, PBCH blocks
dv/top_bs           the base-station build (``UCI_EN`` = 1) through its ports:
                    every ``dv/top`` case, then the UCI cases (see below)
dv/perf             the stated targets, the early-termination comparisons,
                    reconfiguration under traffic and an error-rate subset
dv/perf_bs          the UCI targets of the base-station build (``make
                    perf-bs``, not in ``make test``, see Base-station
                    measurements). CI runs it in the event simulator
=================== =========================================================

Base-station build
~~~~~~~~~~~~~~~~~~

``dv/top_bs`` runs the instance testbench with ``+define+CMR_TB_UCI_EN``, which
sets ``UCI_EN`` on ``cmr_top``. Its generator is the one of ``dv/top`` with
``--build bs``: the slot model then holds the UCI descriptors in both banks,
runs the UCI pass ahead of the PDCCH passes (96 + G expansion cycles), and
expects a UCI record for every VALID descriptor, in job order before the PDCCH
records. A case whose ``builds`` list is ``["bs"]`` is generated for this suite
only. Every other case runs in both suites with the same stimulus and seed.

We check the rule that the base-station build without a VALID UCI descriptor
gives the phone build's records, CYCLES included, by comparing what the two
builds post. The testbench writes every record it received to
``records_<simulator>_<seed>.txt`` in the case's build folder, and
``scripts/compare_builds.py`` compares the files of every test that both suites
hold, after both have run. A missing file fails the comparison.

The UCI cases are:

================= ============================================================
Test              What it checks
================= ============================================================
``uci_regs``      VERSION, CAPS and UCIS, the UCI descriptors in the register
                  sweep, refusal while a commit is pending, active copies
``uci_range``     a RANGE record for each out-of-range rule, in job order, the
                  96 + G expansion at a strobe 101 and 102 cycles after opening
``uci_abort``     ABORT in the first expansion cycle, later in expansion, in
                  mid-decode and in a strobe cycle, with RANGE jobs present
``uci_deadline``  expiry at once in a slot without packet (RANGE never retired), a
                  short deadline racing the decoder, the base-station guard
``uci_codes``     A = 12, 19, 20, 53 and 153, N = 32 to 512, bit-selection,
                  n_PC^wm and T boundaries, E = 8,192, descriptor 31
``uci_noise``     noise-only UCIs found by CRC6 with their absolute metric,
                  early termination on and off
``uci_short``     packets ending before, inside and at a UCI, no packet
``uci_full_list`` 32 UCI and 4 PBCH jobs with PDCCH pairs skipped, then
                  mixed slots with backpressure and stream gaps
================= ============================================================

The requirements list the error cases and modes that the base-station build
must pass at its top level, each against the model. We read the eight cases
above in full and mapped each item to the case that covers it. Where no case
covered an item, or covered it only in part, a new case was added:

======================================== ===================================================
Item                                     Case
======================================== ===================================================
every out-of-range reason                ``uci_range`` (A = 11, A = 154, N = 1,024,
                                         K + n_PC above E, E = 8,193, soft bits past the bank)
short packet ending before, inside and   ``uci_short``
at a UCI
ABORT at the staging pass, the row       ``uci_abort_phases`` (new). ``uci_abort`` aborts in
pass, a PC leaf and the last sort        expansion, at 1,500 cycles and in a strobe cycle,
                                         none of them placed at a phase
reset of the instance in each of those   ``uci_reset_phases`` (new). No UCI case reset the
                                         instance before
deadline retirement with UCI first       ``uci_deadline_first`` (new). ``uci_deadline``
                                         accepts any run of DEADLINE records at the end of
                                         its slot, so it does not show which jobs started
commit at the strobe changing UCI        ``uci_list_switch`` (new). ``uci_codes`` and
descriptors and the list size, every     ``uci_full_list`` change UCI descriptors at L = 8
switch among 2, 4, 8 and 16              only, and ``list_switch`` has no UCI job
full job list with UCI, PBCH and PDCCH   ``uci_full_list``
jobs
E at every bit-selection boundary        ``uci_codes`` (E = N with shortening at N = 64,
                                         16 K = 7 E at N = 128, the 9/8 rule at N = 128 to
                                         256 and 256 to 512) and ``uci_boundaries`` (new,
                                         E = N with puncturing at N = 128 and 256, and PC
                                         codes at N = 32 and 64)
E at the n_PC^wm switch                  ``uci_codes`` at K = 18 (E = 207 and 208),
(E - K + 3 = 192 and 193)                ``uci_boundaries`` at K = 25 (E = 214 and 215)
E at T boundaries and E = 8,192          ``uci_codes`` (E = 210 and 211, 8,128 and 8,129,
                                         and 8,192)
A = 12, 19, 20, 53 and 153               ``uci_codes``
N = 32 and 64                            ``uci_codes`` (N = 32 twice, N = 64 three times),
                                         ``uci_boundaries`` (two more of each)
noise-only UCIs with the absolute metric ``uci_noise``
random slots mixing UCI, PDCCH and PBCH  ``uci_random`` (new). The later slots of
with backpressure                        ``uci_full_list`` mix them with backpressure, but
                                         on fixed descriptors
======================================== ===================================================

The new cases are:

======================== =====================================================
Test                     What it checks
======================== =====================================================
``uci_abort_phases``     ABORT in a UCI job's column pass, row pass, first PC
                         leaf and the second stage of its last sort, each
                         followed by a whole slot
``uci_reset_phases``     reset in the same four phases, with reads of the reset
                         values in the first cycle after each reset
``uci_deadline_first``   an expiry between the UCI jobs' read starts and the
                         first PDCCH read start, which retires exactly the
                         PDCCH and PBCH jobs
``uci_list_switch``      all 12 list size switches at commits that also change
                         the UCI descriptors, on noise-only UCIs whose record
                         differs between the list sizes
``uci_boundaries``       the bit-selection and n_PC^wm boundaries above that
                         ``uci_codes`` lacks, noiseless and through noise
``uci_random``           three random slots of UCI, PDCCH and PBCH jobs with
                         backpressure and stream gaps
``uci_single``           slots opened with a single VALID UCI descriptor
                         (descriptor 9, A = 53, E = 320), noiseless and through
                         noise, for the cover point ``cp_uci_table_one``
======================== =====================================================

The ABORT and reset cases hit an internal phase of the job, so they place the
event by cycle and require a cover point of ``dv/tb/cmr_tb_uci_cover.sv``,
which fails the test when the phase was not hit. A change of the design's
timing then makes the case fail rather than abort or reset somewhere else.
The eight points are cover points of the test plan as well, so ``make
coverage`` fails when one of them is not hit.
The cover points read the instance through bound probes: rate recovery's
start, job token and ``o_done``, the soft-bit buffer's read stream, and the
SCL core's node start and kind, its sorter's second stage and its first sight
of the abort flag. The column pass is taken as the cycles between the fourth
and the last beat of a UCI's read stream. The row pass is taken from T + 40
cycles after the read's last beat (the latest end of the column pass that the
staging timing of the rate recovery page allows) to ceil(E/8) cycles after
it (the fewest row groups). The PC leaf and the last sort come from the core.
The reset cover points of this module and of the instance's other cover
module take the state that a reset interrupted from the same latch
(``dv/tb/cmr_tb_reset_watch.sv``), which holds it until the first cycle
after the reset and then looks for an APB setup phase.
The testbench run with ``+uci_phases`` prints these phases against the latest
strobe, which is how the cycles of the two cases were found. The required
cover points of a case are bits of its ``covers`` value:

========= ==========================================================
Bit       Cover point required
========= ==========================================================
17        12 of 12 list size switches between decoded UCI records
18 to 21  ABORT in the column pass, the row pass, a PC leaf and the
          second stage of the last sort of a UCI job
22 to 25  reset in the same four phases, with an APB setup phase in
          the first cycle after reset
========= ==========================================================

``uci_deadline_first`` bounds the read starts of its slot by windows from the
specification's cycle rules, as ``deadline_guard_down`` does: the two UCI jobs
within 200 and 250 cycles of the strobe, because they may start once appended,
and the PDCCH jobs no earlier than 500 cycles, because rate recovery takes one
job at a time and the second UCI (E = 2,000) reads 250 beats and then 250 row
groups. The expiry at 302 cycles lies between them.

``uci_list_switch`` and ``uci_random`` need two options of the vector
generator: a noise-only or noisy UCI can pick the first realization whose
model record differs between list sizes (``pick`` and ``differs_from``, as for
DCIs), and ``random_slots`` takes ``uci`` for up to that many random UCI
descriptors per slot.

The six new cases passed in both simulators. Their run times below are the
per-test figures of ``scripts/run_tests.py`` (``make test-event`` and ``make
test-verilator`` with a test list that held only these six tests and the
suite's file list, two jobs at a time, on the eight-core machine at a load
average of 25 to 60 from other work). In the event simulator each figure
includes the test's own compile, and in Verilator the suite is built once.

======================== ================ ================
Test                     Event simulator  Verilator
======================== ================ ================
``uci_abort_phases``     28.0 s           29.6 s
``uci_reset_phases``     15.0 s           24.2 s
``uci_deadline_first``   27.5 s           28.6 s
``uci_list_switch``      68.1 s           42.7 s
``uci_boundaries``       36.5 s           25.4 s
``uci_random``           86.0 s           64.2 s
total                    261.1 s          214.7 s
======================== ================ ================

The generator of the suite takes about 30 s of processor time more for them
(``uci_list_switch`` 20.3 s, ``uci_random`` 5.4 s, the others 1 to 2 s each),
while the whole suite's generator took 447.6 s of wall time before them, in a
run at the same load.

``make test`` runs the UCI cases and five of the cases shared with ``dv/top``
in Verilator only, and ``make test-full`` runs every case in both simulators
(see Continuous integration).

The unit testbenches share their failed-check task through
``dv/tb/cmr_tb_pkg.sv``. The sched row also covers a summary presented in the
cycle right after the previous summary was taken, with beats discarded while
the first one waits, in the take cycle and after it (``summary_after_take``
and its three variants). A beat belongs to the first summary presented after
its cycle, and ``gen_cases.py`` derives the BEATS of all three summaries of the
case from that rule. The sched row covers the exact deadline cycle. A job
prepared in cycle t reads its soft bits from t + 1, so no preparation may come
from X - 1 on, where X = s + 2 + max(V, 0) is the expiry cycle. Rate recovery is
held not ready until two cycles before, one cycle before or exactly at X. A job
free in X - 2 must start there (V = 40) and none may start from X - 1 on, for
V = 40, 1, 0, -1 and -2000 at every numerology, and with ABORT in the expiry
cycle.

Invariants
----------

The requirements rest correctness on three invariants. Every simulation of
``dv/top`` and ``dv/perf`` checks each of them in ``dv/tb/cmr_tb_invariants.sv``,
written in the testbench and sharing no code with the model or the design:

* No DCI is reported without a full CRC match under the reported RNTI. A
  record carries the payload but not the CRC bits, so the checker takes the
  decoded codeword from the core result that the record was made from. A tap
  bound into the result unit (``dv/tb/cmr_tb_decode_tap.sv``) pairs each record
  that enters the FIFO with its close token and, for a decoded job, with the
  oldest core result taken, and the checker pairs the records at the port with
  these in order. For a DCI record it picks the live path of best metric (the
  lower slot on a tie), puts the path's bits back in CRC-interleaver order with
  its own copy of the interleaver pattern of TS 38.212 (Table 5.3.1.1-1), and
  requires that the payload bits equal the record's and that the 24 CRC bits
  equal the CRC24C of the payload under the reported RNTI (24 leading ones, the
  RNTI on the last 16 CRC bits), computed in SystemVerilog. It also requires
  that RIDX is the lowest index left in that path's RNTI mask. None of this looks
  at what was sent, so a DCI that passes its CRC by chance passes here.
* What the record alone allows is checked too: RNTI equals RNTI[RIDX] of the
  slot's generation, A is from 12 to 140 with ceil(A/64) payload beats, and no
  payload bit past A is set.
* Apart from the invariant, the DCIs found are compared with the DCIs sent in
  their slot and with the model. A DCI record that was sent must also be
  expected by the model. One that was not sent is a false alarm, which passes
  (and is logged) only when the model reports the same record for that job,
  and fails otherwise. The checker first checks its own CRC against py3gpp's
  for every DCI sent. Missed DCIs are left to the record scoreboard, which
  compares every record with the model.
* Early termination never changes a record. ``et_noise`` and ``et_dci`` run the
  same jobs with ET_EN off and on (``et_dci`` on random slots with real DCIs at
  list sizes 8 and 2) and compare every record field except CYCLES.
* Every record's GEN and SLOT equal those of the configuration that the
  testbench itself committed for its slot, replayed from the strobes and the
  COMMIT, CANCEL and shadow writes seen at the ports. The checker also fails a
  DEADLINE record that leaves before its slot's deadline.

On the synthesized netlist (``dv/gate``, and ``dv/gate_bs`` for the
base-station build) the result unit is not there to
bind the tap into, so the DCI records of those runs are checked only against
what the record allows, what was sent and the model, and the log says so.

The same checker covers PBCH records and the order of every slot's records.
The testbench has no model of its own, so it checks what the record, the
port history and a few tables allow:

============================== ============================================== ==========================================
Check                          How                                            Reference
============================== ============================================== ==========================================
a record per job, in order     JOB counts up from 0 in every slot, no PDCCH   the records received
                               record follows a PBCH record, PBCH records
                               come in PBCH descriptor order, nothing of the
                               slot follows its summary
summary after its records      JOBS, DCIS, DEADLINE, ABORTS and PBCHS equal   the records received
                               the counts of the slot's records
configuration                  PDESC names a valid descriptor of the slot's   the PBCH fields replayed from the writes
                               generation with that CCE and V (bit 2 cleared  seen at the ports
                               at L_max 4), LMAX is the slot's, MASK is the
                               applied mask and a FOUND payload holds the
                               asserted values of the applied known bits
CRC of a FOUND record          the decoded path, with the known values put    G from ``pbch.txt``, the Gold sequence
                               back at their CRC-input positions, carries     and CRC24C computed in SystemVerilog,
                               the CRC input that the payload gives after G   the interleaver pattern of the DCI check
                               and the first scrambling, and its CRC24C
found against sent             a FOUND payload was sent in its slot with the  ``pbch.txt``: py3gpp's chips and CRC
                               slot's N_ID and L_max, or the model reports
                               it too
retired records                DEADLINE and ABORTED carry no mask, metric,    the specification
                               cycles or payload, NOT_FOUND no metric or
                               payload, and DEADLINE leaves after the
                               deadline
============================== ============================================== ==========================================

The generator writes ``pbch.txt`` beside ``dci.txt``. It holds G(i) for every
payload bit, c(0) to c(127) of every N_ID used from py3gpp's ``nrPRBS``, and
for each block sent its slot, N_ID, L_max, payload and the CRC that py3gpp's
``nrCRCEncode`` gives over the model's CRC input. When it loads the file, the
checker compares its own Gold sequence with py3gpp's chips and its own CRC
with py3gpp's for every block. Every channel block comes from the model's
encoder, which the generator compares with py3gpp's ``nrBCH`` and the second
scrambling wherever py3gpp carries the payload (a_29 to a_31 zero). The values
of every record field, the payload included, are compared with the model's by
the record scoreboard.

At the ports the expiry of a deadline is pinned exactly through ERR_STATUS:
DEADLINE reads 0 in an access phase at s + 2 + V (s + 2 when V is below 1),
ABORT in that cycle leaves no DEADLINE event, and ABORT one cycle later always
shows one. The start of a job is not visible at the ports.

Same-cycle tests of the instance
--------------------------------

The player in ``dv/tb/tb_top.sv`` places every timed access to the cycle. An
access "at" n cycles after a strobe in cycle s has its access phase in s + n
and its setup phase in s + n - 1, and the test fails if the APB thread cannot
start it in time. An access timed from the strobe before, at gap - 1, has its
access phase one cycle before the strobe.

``commit_race`` places shadow writes, COMMIT and CANCEL against a strobe that
applies a commit, with the access phase one cycle before the strobe and the
setup phase one cycle before, in, and one and two cycles after it. It also
writes COMMIT and then a shadow write back to back into a strobe with nothing
pending, and a shadow write set up in a strobe cycle with nothing pending.
After every strobe it reads STATUS and both banks' DCI_SIZE0 and RNTI1, and
every slot carries a DCI under RNTI1 at DCI_SIZE0, so each record's GEN, A,
RNTI and payload show the bank it was decoded with. PSLVERR, the read data and
the records all come from the model.

``deadline_boundary`` and ``deadline_at_start`` place a slot's deadline expiry
one cycle before, in and one cycle after the cycle in which its next job
starts to read its soft bits, for an early and a late job of the slot. The
specification does not give that cycle, so we observe it from the design. A
probe bound to the soft-bit buffer (``dv/tb/cmr_tb_read_probe.sv``) reports
every pulse of ``i_rd_start``, the read request of the soft-bit read stream.
The first run of each test, with the deadline far away, gave the start cycles
that the case files list, and every run checks that each job that starts does
so in exactly its listed cycle and that no other job starts. The model then
takes the expiry cycle and those start cycles and retires exactly the jobs that
would start in or after the expiry. Only this boundary rule is checked against
the model, not the start cycles. When a design change moves them, the tests fail
at the first start that moved, and ``+verbose`` prints every read start for a
new calibration.

An abort during the last sorting stage, a corner case of the requirements, is
tested by ``abort_finish``. It writes ABORT once per slot, with its access
phase in each cycle from the first cycle of a job's last sort to the cycle
before the job's record enters the FIFO: 652 to 669 cycles after the strobe for
job 0 (AL 8) and 989 to 1006 for job 1 (AL 2). These cycles were read once from
a probe run on the sorter's valid flags, the core's ``o_res_valid`` and the
close tokens. The last sort of job 0 takes its input at 652 and gives its
survivors at 654, the core presents the result at 664 and the record enters the
FIFO at 670. Each ABORT therefore lands before the record of the job it hits,
and the case tells the model how many job records of the slot were posted
before it. Every record of the slot and the summary are then compared exactly,
with no alternative records and no masked counts. ``abort_finish_core_flag``
runs the same case and also requires that a core result presented while its
context's abort flag has been set for at least one cycle carries the core's own
aborted flag, which the ports cannot show.

One-cycle resets of the instance
--------------------------------

The specification sets no minimum length for ``i_rst_n``, so a reset that is
low for one cycle, with its clock edge, is legal at any time. The cases below
hold it low for exactly one cycle at points timed from the latest strobe, on
the same player as the same-cycle tests. After every reset a read has its setup
phase in the first cycle after it and sees reset values, the configuration is
written again, and the next slot decodes and is compared with the model. A
packet still streaming when the reset comes is held after the beats that the
jobs of interest need, and its rest arrives after the reset, to be discarded
and counted after the next strobe, so that the model knows every beat taken.
The decode points use the slot of ``abort_finish``, whose job timing that case
lists, and the screen points the screen's timing that ``+screen_timing``
printed once for the slot of ``reset_one_screen``. Every case runs in both
builds, and CI runs them in Verilator.

======================= ==========================================================
Test                    Reset points (cycles after the strobe)
======================= ==========================================================
``reset_one_expansion`` expansion of a slot with one candidate: 2, 1 and 96
``reset_one_screen``    four AL 8 jobs screened at the reset thresholds on random
                        soft bits: 150 (rate recovery of job 0), 250 and 350
                        (screen of job 0), 424 (its verdict) and 450 (screen of
                        job 1)
``reset_one_decode``    120 (mid-packet), 150 (rate recovery of job 0), 400 (SCL
                        decode of job 0), 653 (its last sort), 800 (SCL decode of
                        job 1)
``reset_one_result``    with random backpressure: 670 (record of job 0 enters the
                        result FIFO), 676 (six cycles later), 1,008 (summary
                        after the record of job 1), 1,100 (sink held off since the
                        strobe, the whole slot waiting in the FIFO)
``reset_one_control``   1 (after a COMMIT in the strobe cycle), 501 (after a
                        COMMIT in mid-decode), 401 and 403 (after an ABORT in mid-
                        decode), 656 (after an ABORT in the last sort)
``reset_one_edges``     a strobe and a read setup phase in the first cycle after
                        a reset at 400, two resets one cycle apart at 500, and a
                        reset in the cycle after a strobe dropped 50 cycles into
                        an expansion
======================= ==========================================================

Broadcast channel measurements
------------------------------

``dv/perf`` measures the PBCH targets through the ports in the same way as the
DCI ones. ``pbch_latency`` decodes one PBCH job alone in a full packet of
random soft bits, with its block first (CCE 0) or last (CCE 88), once without
known bits and once with the ten SFN bits and the half-frame bit known. The
latency runs from the beat that holds the block's last soft bit to the last
beat of its record. The same test measures a CSS DCI at CCE 0 in a slot that
also holds four PBCH jobs, which come after it. ``pbch_slot`` runs two slots of
4 PBCH and 36 PDCCH jobs, all at N = 512 and L = 8 with early termination off.
The first has exactly 36 pairs on CCE 0 to 63 and the four blocks on CCE 64 to
95. The second has 40 pairs, so four are skipped, its blocks overlap
candidates, and the SFN and half-frame bits are known. Its figure runs from the
packet's TLAST to the end of the summary.

The reconfiguration runs (``reconfig`` in ``make test-full`` and both halves of
``make perf-full``) also draw the PBCH fields at random: N_ID, L_max, one of a
few known masks (none, the SFN and half-frame bits, the same without a_25, or
the unscrambled bits only) or a random one, random known values, and the four
descriptors with random VALID, CCE and V. A tenth of the partial changes holds
one refused value (N_ID above 1007, LMAX code 3 or a CCE above 88). Each packet
carries a block at every valid PBCH descriptor whose units no DCI uses, sent at
1 dB under the slot's own configuration, and one block in five contradicts the
known values. Every record is checked against the model.

``make bler`` runs the two PBCH points after the DCI points, from their own
suite (``dv/bler/bler_pbch``). The realizations are at L_max 8 in groups of
four, one slot each, and a group shares a random N_ID and random known values,
as the blocks of one half frame would. Each block has a random payload that
carries those values under the mask and a random V. The baseline is the
model's floating-point CA-SCL decoder with the known bits frozen at their
values, fed with py3gpp's rate recovery of the unquantized LLRs after the
second descrambling. The operating points were chosen from the baseline
alone (``perf.py bler-snr``, the point's 5,000 realizations) as the 0.1 dB step
nearest 1e-2 inside 0.8e-2 to 1.25e-2:

==================================== ========== ==============================
Point                                Es/N0      Baseline block errors
==================================== ========== ==============================
PBCH, no known bits                  -7.9 dB    52 of 5,000 (1.04e-2)
PBCH, SFN and half-frame bits known  -8.8 dB    51 of 5,000 (1.02e-2)
==================================== ========== ==============================

On the RTL with the PBCH path, every one of the 20 PBCH batches passed
against the fixed-point model, and the instance's block errors were within the
target at both points:

==================================== ============================ ============
Point                                Instance                     Baseline
==================================== ============================ ============
PBCH, no known bits, -7.9 dB         54 of 5,000 (1.04 times)     52
PBCH, SFN and half-frame bits known  55 of 5,000 (1.08 times)     51
==================================== ============================ ============

The first such run was made batch by batch, one or two batches at a time,
because the machine was shared. The PBCH half of ``make bler``
(``dv/bler/run_bler.py --sim event --only pbch``, three simulator jobs) then
gave the same block errors at both points and passed its check in 2,405 s of
wall time on a machine shared with CI and the layout's equivalence proof. A
batch of 500 blocks takes 30 to 60 s to simulate and about a minute to write,
and the writer handles one batch at a time.

PBCH tests of the instance
--------------------------

==================== ============================================================== ==========
Test                 What it does                                                   Review row
==================== ============================================================== ==========
``pbch_basic``       four blocks a slot, every V at L_max 4, 8 and 64, with and
                     without the SFN and half-frame bits known, PBCH interrupt,
                     PBCHS, RECORDS and DCIS
``pbch_known_chips`` N_ID 2, L_max 8, SFN 8 with every SFN bit and the half-frame    13
                     bit known, so a known bit is sent inverted. The payloads the
                     model expects must also be what py3gpp's ``nrBCHDecode`` reads
``pbch_full_list``   36 PDCCH jobs and four PBCH jobs, the pairs beyond 40 - P       15, 17
                     skipped, and a strobe 96 cycles after an opening strobe
                     dropped while one 97 cycles after it opens
``pbch_fill_bank``   a CORESET of 64 CCEs and four blocks fill all 96 CCE units      16
``pbch_commit_race`` a commit of new N_ID, L_max and known bits applied while the    14
                     previous slot's PBCH jobs are queued (PBCHS reads 0 at that
                     strobe), twice
``pbch_errors``      refused PBCH writes, V bit 2 at L_max 4 whichever register is
                     written last, contradicting known values, masks without a_25
                     or a_26, blocks on a candidate's CCE units
``pbch_abort``       ABORT during expansion, in mid-decode and in the next strobe
                     cycle with PBCH jobs queued
``pbch_deadline``    a deadline that expires before the PBCH jobs are appended,
                     and one that retires a suffix of a slot's jobs
==================== ============================================================== ==========

The INCOMPLETE rule is checked against the model by the top-level cases
``pbch_end_before``, ``pbch_end_inside``, ``pbch_end_at_block``,
``pbch_short_slot``, ``pbch_no_packet``, ``incomplete_example``,
``incomplete_wait`` and ``incomplete_retired``, by the model tests of
``test_incomplete.py``, and in the units by ``incomplete`` and
``incomplete_backpressure`` of ``dv/unit/result`` and ``incomplete`` of
``dv/unit/softbit``. ``et_pbch`` in ``dv/perf`` runs random slots with four
PBCH jobs each and real DCIs with early termination on and off and compares
every record field but CYCLES.

Each of them sets a ``covers`` mask, so that it fails when a cover point that
it exists for is not hit: a block found at every L_max, a full list with four
PBCH jobs, a PBCH record retired by the deadline or by ABORT, a partly applied
mask, a slot with both a DCI and a PBCH block found, and a NOT_FOUND record.

SC pre-screen tests of the instance
-----------------------------------

The screen's instance cases set ``screen`` in a configuration's ``cfg`` and
the five thresholds in ``screen_thr``, and the model gives every record, the
SCREENED ones with P and M included. Most of them decode one packet in pairs
of slots, the screen off and then on, and ``+cycles_pairs=ON:OFF`` makes the
testbench require that every job decoded in slot ON (a DCI, NO_DCI, PBCH or UCI
record) carries the CYCLES of the same job in slot OFF. Random soft bits give
256 P / M of about 11 to 25 at AL 1, 42 to 53 at AL 2 and 65 to 75 at AL 4 to
16 for A = 40 (30 to 42 at A = 140), and a noiseless codeword gives P = 0, so
most cases screen at 8, 32, 56, 56 and 56 (AL 1 to 16), which rejects the
random jobs and passes the codewords.

======================== ============================================================ ==========
Test                     What it does                                                 Review row
======================== ============================================================ ==========
``screen_mixed``         real DCIs and random jobs in one slot, merged pair and two   30
                         sizes on a candidate, screen off, on, on at 0/0/255/255/0,
                         off, with CYCLES compared
``screen_lists``         L = 2, 4, 8 and 16 with early termination off and on, each   30
                         as a pair of slots, CYCLES compared
``screen_thresholds``    every threshold at 255 (nothing rejected, CYCLES compared)
                         and at 0 (only P = 0 passes, zero soft bits included), and
                         T_16 = 72 and 73 either side of one job's 256 P / M
``screen_races``         rejects of queued jobs behind a long L = 16 decode, rejects  29, 31
                         during a decode, early termination on noise and on
                         codewords with the first CRC bit inverted, whole AL 1
                         decodes at L = 2, 4 and 8
``screen_race_sweep``    600 AL 1 jobs at L = 2, 4 and 8, where the core can end      29, 31
                         before the verdict: rejects and passes after the core's
                         result
``screen_abort``         ABORT 250 to 1,700 cycles after the strobe, in the screen
                         and the core
``screen_commit_strobe`` SCREEN_EN and thresholds committed in the strobe cycle and
                         one cycle before it, and written without a commit
``screen_deadline``      expiry before any rate recovery, and a short deadline
                         racing a slot of mostly rejected jobs
``screen_reset``         reset at 420, 520 and 620 cycles with jobs in the screen,
                         and an access in the first cycle after it
``screen_pbch``          PBCH jobs decoded at threshold 0, CYCLES compared
``screen_uci``           UCI jobs decoded at threshold 0 (``dv/top_bs`` only)
``screen_heavy_l16``     the load-limit slot of ``heavy_l16`` with the screen on,     33
                         where no job is retired (its own expectation)
======================== ============================================================ ==========

Probes bound into the result unit (``cmr_tb_verdict_probe``), the screen
(``cmr_tb_screen_probe``) and the SCL core (``cmr_tb_core_probe``) tell the
testbench module ``cmr_tb_screen_cover`` which race happened, and a case's
``covers`` value requires some of them, one bit each from bit 32 on: a reject
of a job that the core never starts (32), during its decode (33), in the cycle
the core first presents its result (34), after it (35), a pass after it (36),
a core result ended by early termination before the verdict (37), a cancel in
the second stage of the last sort (38), ABORT while the screen holds a job of
the context (39), and reset while it holds one with an APB setup phase in the
first cycle after (40). The record is the same whichever came first, so each
race is checked by the same comparison with the model. ``+screen_timing``
prints every screen start, verdict, core result and cancel with its cycle,
which is how the cases were aimed. Bits 34 and 38 are required by no case,
because no case reaches them yet (see the known issues page).

The cases were run on the integrated instance in the event simulator, with
the result listed on the known issues page: every record but the STATUS of
SCREENED records matched the model, CYCLES of every compared pair were equal,
and ``screen_abort`` also fired the screen's node-walk assertion.

Base-station measurements
-------------------------

``dv/perf_bs`` measures the UCI targets on the base-station build. It runs the
measurement testbench of ``dv/perf`` with ``+define+CMR_TB_UCI_EN`` and its own
generator, ``dv/model/perf_bs.py``, which writes the scenarios through the
slot model, so every record is compared with the model's, every field but
CYCLES. The model gives no cycle count for a UCI record. A missed target
fails the test, as in ``dv/perf``. All slots are at L = 8 with early
termination off unless the test says otherwise.

================== ==========================================================
Test               What it measures
================== ==========================================================
``uci_latency``    one UCI at A = 12, 19, 20, 53 and 153, each at a small E
                   (24, 32, 32, 72, 176) and a large one (8,192, or 576 at
                   A = 153, the largest E that keeps N at 512), once as
                   descriptor 0 at the start of a full packet and once as
                   descriptor 31 at its end. The other 31 descriptors are
                   VALID and out of range (A = 1), so expansion takes all
                   eight groups while the core stays idle. The sink is
                   always ready.
``uci_slot``       32 UCIs of A = 53 and E = 320 (N = 512) that fill 10,240
                   soft bits of the packet, from TLAST to the summary, then a
                   slot with one UCI of A = 53 and E = 8,192, reported
``uci_deadline``   a UCI of A = 53 and E = 8,192 behind 20 UCIs of E = 64 at
                   numerology 3, whose deadline expires one cycle after, or
                   in, the cycle in which it reads its first soft bit, with
                   DEADLINE_GUARD at 5,376
``uci_deadline_``  the same at L = 16 with DEADLINE_GUARD at 6,912
``l16``
================== ==========================================================

Latency follows the rule of the interface specification, from the beat that
holds the UCI's last soft bit to the last beat of its record. Each decoded
UCI record's CYCLES is also checked against the core budget, 450 cycles for a
PC code and the DCI budget of N = 512 for the same K for a CRC11 code (650 up
to K = 64, 800 up to 164). A CRC11 code with N below 512 is held to that
budget too, because the budget table has only N = 512.

The end of a UCI's row pass is not seen at the ports. A probe bound to the rate
recovery unit (``dv/tb/cmr_tb_rate_probe.sv``) takes its ``o_done``, and the
testbench counts the cycles from the beat that holds the UCI's last soft bit
to that job's ``o_done`` against ceil(E/8) + T + 32, as the rate recovery
testbench does. ``o_done`` follows the row pass by the combining pass, so the
figure is above the row pass's own end. Rate recovery takes one job at a time
in job order, so the testbench takes the job's own ``o_done`` as the n-th one
after the packet's first beat, n being the job's place in the slot. Only a UCI
whose rate recovery is not held by the core gets this bound, which in
``uci_slot`` is the first of the 32.

Each deadline test runs four trials of three slots. The first slot holds the
UCIs and its packet, the second strobe comes 1,604 cycles after the first and
loads the deadline, and the third comes one period later and must open its
slot. The sink is held from the first strobe to the expiry, or to 4,096 cycles
after it, so that the 20 small records (60 of the FIFO's 64 beats) wait in the
FIFO when the large UCI starts. CYCLES_PER_MS places the expiry either in the
cycle of the large UCI's read start, which retires it, or in the cycle after,
which leaves it the last cycle in which it may start. The read start (1,685
cycles after the strobe at L = 8, 1,996 at L = 16) was read from a run of the
design with the deadline far away (``perf_bs.py --calibrate``) and is only
stimulus timing. The model accepts DEADLINE or the decoded record for a job
that races its deadline, and the testbench fails the test when no job read its
first soft bit exactly one cycle before its expiry, when a job read it at or
after its expiry, or when a summary is late enough to drop the third slot,
which the record comparison shows. Its figure runs from that read start, taken
through the soft-bit buffer's read probe, to the last beat of the slot's
summary at the port, against DEADLINE_GUARD less one cycle.

``make perf-bs`` runs the suite in both simulators, which give the same
figures. With ``JOBS=2`` on a machine at a load average of 30 to 45 on eight
cores, the event simulator took 2 min 56 s of wall time for the four tests.
In Verilator the four tests took 5 min 53 s summed (about 4 minutes of wall
time), and the build of the whole instance about 12 minutes, after a first
build had stopped at the runner's 1,200 s limit and left part of its objects
in the compiler cache. A build from an empty cache was not timed. The suite
is therefore not in ``make test``. ``make ci`` runs it in the event simulator
only, after coverage (``make perf-bs-event``), and ``make release`` runs
``make perf-bs``.

Reconfiguration stress on the base-station build
------------------------------------------------

``make perf-full`` runs the reconfiguration stress in both builds. The
base-station suite, ``dv/perf_bs/reconfig_full_bs``, uses the testbench of
``dv/perf_bs`` and the generator of ``dv/perf``: ``stress`` in
``dv/model/perf.py`` draws the slots, commits, aborts, bank fields, PDCCH
descriptors and PBCH fields in the same way for both builds, and the
base-station form (``UciStress`` in ``dv/model/perf_bs.py``) adds the UCI
descriptors and their soft bits. Every record (UCI, PDCCH, PBCH and summary)
is compared with the model's, every field but CYCLES, and the invariant
checks of the instance testbench run as in ``dv/perf``. The suite has three
tests:

====================== ========================================================
Test                   Length
====================== ========================================================
``reconfig_bs``        12 slots, 10 commits and 2 aborts, a short run that
                       shows a broken flow in a few minutes
``reconfig_full_bs_a`` 108 slots, 100 commits and 10 aborts
``reconfig_full_bs_b`` the same with another seed, so the two halves give 200
                       commits and 20 aborts, as on the phone build
====================== ========================================================

The first configuration writes all 32 UCI descriptors, about a third of them
VALID (none at all in one draw of ten), and each later change rewrites up to
six descriptors, half of them VALID. A descriptor has A from 12 to 153, so
CRC6 and CRC11 codes with and without PC bits, E from K + n_PC to 700 (to
4,096 in one draw of ten) and a random START inside the bank. One descriptor
in eight breaks exactly one rule of the out-of-range list (A below 12, K above
164, E above 8,192, K + n_PC above E, N above 512, or soft bits past the
bank), and one in ten is written with its reserved bits set. Three changes in
ten also hold a UCI descriptor write that must be refused, either to the
active copy or with PSTRB other than 4'hF. A change of LIST always writes the
base-station DEADLINE_GUARD for that list size (5,376, or 6,912 at L = 16).

Each packet starts as in ``dv/perf``, with up to three DCIs and the PBCH
blocks. Then every in-range UCI job of the slot whose soft bits no DCI or PBCH
block takes gets a codeword from the model's uplink encoder at an Es/N0 drawn
from -4 to +3 dB, or noise only in about one case in seven. A UCI that lies
under a DCI or a PBCH block is not sent, and its job decodes whatever soft
bits are there. The generator logs how many UCI records it expects of each
status and how many UCIs it sent.

In these runs a RANGE record may be retired as ABORTED while the other jobs
of the slot take ABORTED as their first alternative, so the testbench checks
the order of retired records (no DEADLINE after an ABORTED in the same slot)
by the status it receives.

Each half has 108 slots of 40 jobs, so 4,428 records. On the release 1.3 RTL
the three tests passed in the event simulator, run with the command line of
``make perf-full`` and the base-station suite alone at ``JOBS=2``:

====================== ======= ===================================== ==========
Test                   Records UCI records (FOUND / NOT_FOUND /      CPU
                               ABORTED / RANGE)
====================== ======= ===================================== ==========
``reconfig_bs``        492     45 / 69 / 10 / 29                     84 s
``reconfig_full_bs_a`` 4,428   382 / 785 / 49 / 326                  481 s
``reconfig_full_bs_b`` 4,428   392 / 877 / 37 / 276                  533 s
====================== ======= ===================================== ==========

No UCI record was expected DEADLINE. Each half followed 11 of the 12
list-size switches with a decoded record (``reconfig_full_bs_a`` missed 8 to
4 and ``reconfig_full_bs_b`` 2 to 8), so the two halves cover all 12. The
generator took 768 s of CPU time for the three runs and the simulator 1,097
s, the build included.

A whole ``make perf-full JOBS=3`` then ran on the final state, pinned to
three CPUs of the shared machine, and passed its five tests in 2,960 s. The
phone halves checked 4,426 and 4,402 records, the counts of release 1.2, and
followed 11 and 12 of the 12 list-size switches with a decoded record. The
base-station tests gave the records of the table above again (492, 4,428 and
4,428). The runner printed 3,879 CPU seconds, 1,575 of them for the vectors.

List size 16
------------

Release 1.2 adds list size 16. The model decodes at L = 16 by the same rules
(``decoder.py``), and its output at L of 8 or less was compared with release
1.1's on every generated case file of the unit suites, the instance cases and
the default measurements, with no difference. The floating-point baseline takes
the list size as a parameter.

=================== ================================================================ ===========
Suite               Tests of list size 16                                            Review row
=================== ================================================================ ===========
``dv/unit/scl``     ``l16_random``, ``l16_budget``, ``l16_small_n``, ``l16_et``,     19, 20
                    ``l16_two_rnti``, ``l16_upper_tie``, ``l16_pbch``,
                    ``l16_pbch_budget``, ``l16_switch``, ``l16_abort``,
                    ``l16_abort_tail``, ``l16_first_crc``, ``l16_high_winner``,
                    ``l16_range`` and their job-noise and reset forms, against the
                    model. Every test
                    checks the cycle count of each job at L of 8 or less against
                    ``release_1_1_cycles.txt``, which ``release_cycles.py``
                    generated by running release 1.1's own suite (commit fdce4f8)
                    in both simulators. ``cycle_rule`` runs each job at L = 8 and
                    L = 16 and checks the difference against B + 2 dR from
                    ``cmrmodel/cycles.py``.
``dv/unit/sorter``  ``directed_l16``, ``ties_l16``, ``random_l16``, ``sparse_l16``,  21
                    ``stream_all_sizes``, ``reset_mid_traffic_all_sizes``
``dv/unit/tracker`` ``wide``, ``wide_step``, ``wide_stream``, ``narrow``: events of
                    16 parents, paths across the halves, every path killed by the
                    first CRC bit, two RNTIs
``dv/unit/result``  ``wide``, ``wide_backpressure``, ``pbch16``, ``latency16``,
                    ``pbch_latency16``: the pick among 16 slots, ties across the
                    halves
``dv/unit/sched``   ``deadline_switch_16_to_8``, ``deadline_switch_8_to_16`` and     18
                    their late forms, ``list16_strobe_commit``,
                    ``list16_random_commits``
``dv/unit/regs``    ``list``: codes 1 to 4 taken, 0 and 5 to 7 refused, every
                    switch committed at a strobe
``dv/top``          ``list_switch`` (every switch among 2, 4, 8 and 16 under         18, 23
                    traffic), ``deadline_guard_down``, ``deadline_guard_up``,
                    ``heavy_l16`` (a slot past the PBCH load retires its PBCH jobs
                    first), ``abort_l16``, ``first_crc_l16``, ``two_rnti_l16``,
                    ``pbch_l16``, ``l16_codes``, ``l16_extremes``,
                    ``l16_pbch_lmax``, ``l16_winners``, ``reset_l16``,
                    ``abort_points_l16``, ``commit_boundary_l16``,
                    ``backpressure_l16``, ``mixed_l16``, ``random_l16``
``dv/perf``         ``latency_l16``, ``slot_l16``, ``et_noise_l16``, and
                    ``reconfig`` and ``reconfig_full`` over the four list sizes
=================== ================================================================ ===========

``heavy_l16`` sets CYCLES_PER_MS to 180,280 so that its slot of 36 PDCCH jobs
of A = 140 and four PBCH jobs is just past the load that the slot can hold,
because at the reset value the whole slot finishes. It accepts one to eight
DEADLINE records and checks that they are the tail of the job order. The read
start windows of ``deadline_guard_up`` and ``deadline_guard_down`` come from
the start cycles observed on release 1.1 plus the cycle rule.

``l16_range`` takes E to the edges of the code construction that E = 108 AL
does not reach: N = 64 with E = 63 and 64, E = N - 1 and N at N = 128 and 512,
16K = 7E at N = 256 and 512, E = 288 and 289 across the first rule of N, K = E at
AL 1, saturated soft bits (one job stores metrics clipped at 4,095) and all-zero
soft bits. Each job runs with early termination on and then off.

Four instance cases widen the decoding at L = 16, each with pairs of slots
that decode one packet with early termination on and off, so that the model
requires the same records apart from CYCLES. ``l16_codes`` runs A = 23, 24, 70
and 71 at every AL, which puts N = 128, 256 and 512 under puncturing, shortening
and repetition, in random soft bits with DCIs from 8 dB down to -11.5 dB.
``l16_extremes`` decodes all-zero soft bits, where every decision is a tie, and
saturated soft bits beside two DCIs whose metric passes 4095. ``l16_pbch_lmax``
runs PBCH blocks at L_max 4, 8 and 64 with and without known bits, including a
V with bit 2 set at L_max 4 and a block that contradicts its known bits.
``l16_winners`` picks its noise with the model so that the winning path sits in
slots 8 to 15, and, for codewords under two RNTIs that tie, so that live paths
of both RNTIs remain. The packet option ``noise_of`` repeats an earlier
packet's soft bits, and the DCI option ``winner`` (with ``job_rntis`` and
``two_rntis``) searches at most 400 noise draws for the wanted winner slot.

``reset_l16`` resets the instance twice while an L = 16 job decodes, each time
in a cycle in which the core issues a beat of path half 1, the first also in
mid-packet, and reads the reset values in the first cycle after each reset. A
probe bound to the SCL core (``dv/tb/cmr_tb_half_probe.sv``) reports the half-1
beats, and the case requires the cover point ``cp_reset_half_one_apb``, so it
fails when a design change moves the beats away from its reset cycles.

``abort_points_l16`` writes ABORT once per slot at the first beat of each of
two jobs, in mid-decode, in both stages of the last sort, in the cycle in which
the result unit takes the core result, in the cycle before and the cycle in
which the record enters the FIFO, and in the cycle in which the summary enters
and the one after. As for ``abort_finish``, these cycles were read once from a
probe run, and the case tells the model how many records were posted before
each ABORT, so every record and summary is compared exactly. We read the rule
that a record entering at the same edge as the ABORT write is posted normally
as covering the summary, so an ABORT in the summary's entry cycle leaves it
without the ABORTED flag, and the model takes that case as the summary posted
too. Two of its slots add a commit, one written earlier in the slot and one in
the same CTRL write as ABORT, which switches the next slot to L = 8.

``commit_boundary_l16`` repeats the cases of ``commit_at_boundary`` with every
commit switching the list size between 8 and 16 and changing A. Each slot
carries a DCI through noise on a realization whose model record differs between
the two list sizes (found at L = 16, not at L = 8), so the record shows which
list size decoded it.

``backpressure_l16`` fills the result FIFO with A = 140 records at L = 16 under
a long stall, with a record waiting for room and the decoder waiting behind it,
and in a second slot fills the 64 beats exactly with job and PBCH records, so
that the summary waits across the next strobe. ``mixed_l16`` runs three slots
that mix PDCCH jobs of several kinds with PBCH jobs under three PBCH
configurations, with early termination on. ``random_l16`` does the same on five
slots that a ``random_slots`` event of the case draws from a generator seeded
by the case name (``random_slot_events`` in ``cmrmodel/topvec.py``): DCI sizes,
RNTIs, scrambling seeds, descriptors of random aggregation level, masks and CSS
flag, some repeated so that they merge, up to four PBCH descriptors with a
random N_ID, L_max and known mask, and DCIs and blocks placed on random soft
bits, half of them through noise near their decoding threshold.

The progress checkers of the SCL core count the walk at every list size, and
the cover points of the test plan include a half-1 beat, a reset in a half-1
beat, a read from the other half's tile set, a sort of more than 16 candidates,
a multi-beat capture at L = 16, every node kind at L = 16, the pick in the
upper half, and every list-size switch in the register file and at the ports.

``make bler`` runs the DCI points at L = 16 as a third part
(``dv/bler/bler_l16``, alone with ``dv/bler/run_bler.py --only dci16``), with
LIST = 16 and DEADLINE_GUARD 0xC00, against the floating-point CA-SCL decoder
at L = 16. The points were chosen from that baseline alone as the 0.1 dB step
nearest 1e-2: AL 8 at -7.5 dB (42 of 5,000) and AL 16 at -10.6 dB (54 of
5,000). The instance gave 43 and 57 block errors, 1.02 and 1.06 times the
baseline.

Uplink control error rate
-------------------------

``make bler`` runs the three UCI points of the base-station build as its
fourth part, from the suite ``dv/bler/bler_uci``, whose file list sets
``UCI_EN`` as ``dv/top_bs`` does. ``make bler BLER_ONLY=uci`` (or
``dv/bler/run_bler.py --only uci``) runs that part alone. Each point has 5,000
realizations on fixed seeds, in ten batches of 500, decoded at L = 8 with early
termination off and DEADLINE_GUARD 5,376. A slot holds as many UCIs of the
point as fit in its packet (17 at E = 600, 32 at E = 120 and E = 96), one VALID
descriptor each, side by side from START 0, and no PDCCH or PBCH descriptor.
The packet ends with the beat that holds the last UCI's last soft bit. Every
record is checked against the fixed-point model, as in the other parts, so a
batch fails when the instance differs from the model in any field but CYCLES.

The judge (``bler_uci.py check``) counts a block error for every UCI record that
is not FOUND with the sent payload. Its baseline is the model's floating-point
CA-SCL decoder at L = 8 with PC bits, on the unquantized LLRs after channel
deinterleaving and rate recovery by the model's own tables, because py3gpp's
rate recovery handles repetition only. The realizations of a point come from
one generator named after the point, so a point sees the same payloads and
noise draws at every SNR, scaled to it.

Soft-bit scale
~~~~~~~~~~~~~~

A soft bit is round(s x LLR) clipped to 6 bits, where s is the point's scale in
steps per unit of LLR. At the DCI scale (s = 8) most soft bits of the
A = 40, E = 96 point clip, because that point sits at a high SNR, and the model
then misses the target (see the known issues). We therefore fixed a rule before
any instance run of the UCI points. The scale is the largest of 8, 6 and 4
whose expected fraction of clipped soft bits at the point's SNR is below 5 %,
or 4 when none is. At Es/N0 = 1/n0 the exact LLR of a QPSK bit is Gaussian with
mean 2/n0 and variance 4/n0, and a soft bit clips when s x LLR is above 31.5 in
magnitude, so the fraction has a closed form, which ``bler_uci.py scale``
prints. The rule depends on the SNR alone. The 5 % limit and the three scales
were set from these fractions, and no error count of the instance went into
them. Note that the model's counts at A = 40, E = 96 for scales 8, 6 and 4, on
other realizations, were known when the rule was set (see the known issues).
The instance and the fixed-point model get the same soft bits, while the float
baseline decodes the LLRs before scaling, so the scale does not change the
baseline.

=============== ========== ============ ============ ============ =====
Point           Es/N0      Clipped, s=8 Clipped, s=6 Clipped, s=4 Scale
=============== ========== ============ ============ ============ =====
A = 12, E = 600 -10.9 dB   below 0.01 % below 0.01 % below 0.01 % 8
A = 19, E = 120 -2.6 dB    2.81 %       0.26 %       below 0.01 % 8
A = 40, E = 96  +2.3 dB    42.02 %      23.89 %      4.29 %       4
=============== ========== ============ ============ ============ =====

Operating points
~~~~~~~~~~~~~~~~

As for the DCI points, each SNR was chosen from the float baseline alone
(``bler_uci.py snr``, the point's 5,000 realizations) as the 0.1 dB step whose
block error rate lies in 0.8e-2 to 1.25e-2 and is nearest 1e-2.

=============== ========== ====================================
Point           Es/N0      Baseline block errors of 5,000
=============== ========== ====================================
A = 12, E = 600 -10.9 dB   45 (0.90e-2), 57 at -11.0 dB
A = 19, E = 120 -2.6 dB    51 (1.02e-2), 45 at -2.5 dB and 64
                           at -2.7 dB
A = 40, E = 96  +2.3 dB    45 (0.90e-2), 59 at +2.2 dB
=============== ========== ====================================

Results
~~~~~~~

Every one of the 30 batches passed against the fixed-point model in the
simulator, so the instance's block errors are also the model's, and each point
met the target:

=============== ========== ===== ===================== ========== =====
Point           Es/N0      Scale Instance              Baseline   Ratio
=============== ========== ===== ===================== ========== =====
A = 12, E = 600 -10.9 dB   8     47 of 5,000 (0.94e-2) 45         1.04
A = 19, E = 120 -2.6 dB    8     54 of 5,000 (1.08e-2) 51         1.06
A = 40, E = 96  +2.3 dB    4     43 of 5,000 (0.86e-2) 45         0.96
=============== ========== ===== ===================== ========== =====

The run (``make bler BLER_ONLY=uci JOBS=3``) took 42.7 minutes of wall time,
of which the vectors took under 13, on a machine shared with other jobs (load
10 to 50 on eight cores). A batch took 73 to 252 s to simulate.

A whole ``make bler JOBS=3`` then ran on the final RTL of release 1.3, pinned
to three CPUs of the shared machine, in 110 minutes. Every batch of the four
parts passed against the fixed-point model, and every point gave the block
error counts of its earlier run: AL 8 and AL 16 at L = 8 59 and 61 (baseline
55 and 58), at L = 16 43 and 57 (42 and 54), PBCH 54 and 55 (52 and 51), and
the UCI points 47, 54 and 43 (45, 51 and 45). ``dv/bler/run_bler.py
--check-only`` judged the same records again with the shared judge below and
printed the same counts.

Error-rate judge
----------------

Every part of ``make bler`` is judged by the same code in ``dv/model/perf.py``.
A part names its points and gives their realizations, the float baseline's
verdict on one realization, the check of the instance's record of one, and the
label of each point. The judge, the baseline's SNR search and the batch writer
are shared, and so is the command line of ``bler_l16.py`` and ``bler_uci.py``.
The DCI and PBCH points keep ``perf.py bler-check`` and ``bler-snr``.

The judge matches each record to its realization through the batch's
``frames.txt``, counts the instance's block errors and the baseline's over the
same realizations, and prints one line and two ``FIGURE`` lines per point. A
run fails when a batch has no ``received.txt`` or lacks records, when a point
has fewer judged realizations than its count, or when a point misses the
target. A run of only the first batches (``--first``) ends in ``BLER
PARTIAL``, which is no pass. ``dv/bler/run_bler.py --check-only`` judges the
records of an earlier run again without simulating. The model's test
``test_bler_judge`` runs the judge on hand-written records for a pass, a missed
target, a batch without records and a partial run.

When the judges were merged, the old and the new code gave the same output,
byte for byte, on the records of the first batch of ``dv/bler/bler_l16``
(``al8_l16_batch00``) and of ``dv/bler/bler_uci`` (``uci_a12_e600_batch00``),
each run in the event simulator and judged as one batch of 500. The L = 16
batch passed (7 block errors against 6 of the baseline). On its 500
realizations the UCI batch is short of the target (5 against 3), which says
nothing about the point's 5,000. All
three judges were also compared on records written from the model's
expected records of small runs (100 realizations per point for L = 16 and UCI,
40 for DCI and PBCH), with and without changed payloads and a missing batch. The batch
writer of each script wrote the same files as before for the first two
batches of such small runs.

Measured figures
----------------

The README gives one figure per target. The tables below hold the rest of
what the measurement tests printed, each with the make target and the test
that measured it. A measurement test prints every figure as a ``FIGURE`` line
and fails when a figure is above its target. A figure without a target (shown
as reported) is only printed. The budgets of rate recovery and the code
constructor are measured on their own pages, the PBCH and UCI decode cycles of
the SCL core on the microarchitecture page, and the early-termination ratios
on noise on the known-issues page, so they are not repeated here.

``make test`` measured the figures of ``dv/perf``. The figures of
``slot_l16``, ``et_noise`` and ``et_noise_l16`` were measured while ``make
test`` still ran those cases, and ``make test-full`` runs them since they
moved to the release run. Latency runs from the beat that holds the job's last
soft bit to the last beat of its record, with the instance idle and the sink
ready, and a slot figure runs from the packet's last soft bit (its TLAST) to
the end of the summary. Every DCI job below has N = 512, and the slots run
with early termination off.

.. list-table::
   :header-rows: 1
   :widths: 46 26 12 16

   * - Figure
     - Measured
     - Target
     - Test of ``dv/perf``
   * - Latency at L = 8, A = 40, AL 4 / 8 / 16, job first in a full slot
     - 614 / 565 / 565 cycles
     - 1,000
     - ``latency``
   * - The same, job last in the slot
     - 514 / 514 / 514 cycles
     - 1,000
     - ``latency``
   * - Latency at L = 8, A = 140, AL 8 and 16, job first / last
     - 866 / 815 cycles
     - 1,000
     - ``latency``
   * - Latency at L = 16, A = 40, AL 4 / 8 / 16, job first and job last
     - 884 / 835 / 835 and 784 / 784 / 784 cycles
     - 1,500
     - ``latency_l16``
   * - Latency at L = 16, A = 140, AL 8 and 16, job first / last
     - 1,270 / 1,219 cycles
     - 1,500
     - ``latency_l16``
   * - Slot of 40 jobs at L = 8
     - 29,919 cycles
     - 45,000
     - ``slot``
   * - Slot of 40 jobs at L = 16, A = 40 / A = 140
     - 29,743 / 45,551 cycles
     - 45,000 at A = 40, A = 140 reported
     - ``slot_l16``
   * - Early termination on and off, random slots with real DCIs at list
       sizes 8 and 2, every record field but CYCLES
     - identical, cycle ratio 0.936
     - identical
     - ``et_dci``
   * - The same with four PBCH jobs in each slot (no known bits, SFN and
       half-frame bits known, a partial mask, L_max 64 with a_29 to a_31)
     - identical, cycle ratio 0.947 over the 54 records and 0.962 over the
       16 PBCH records
     - identical
     - ``et_pbch``
   * - PBCH latency at L = 8, block first (CCE 0) / last (CCE 88) in a full
       packet, no known bits
     - 585 / 487 cycles
     - 1,000
     - ``pbch_latency``
   * - The same with the SFN and half-frame bits known
     - 579 / 481 cycles
     - 1,000
     - ``pbch_latency``
   * - Latency of a CSS DCI of AL 8 at CCE 0 in a slot that also holds four
       PBCH jobs
     - 517 cycles
     - 1,000
     - ``pbch_latency``
   * - Slot of 4 PBCH and 36 PDCCH jobs at L = 8: 36 pairs / 40 pairs with
       4 skipped
     - 26,498 / 28,749 cycles
     - 45,000
     - ``pbch_slot``

The unit figures come from ``make test`` too:

.. list-table::
   :header-rows: 1
   :widths: 46 26 12 16

   * - Figure
     - Measured
     - Budget
     - Suite and test
   * - SCL core cycles at L = 8, early termination off, (512, 64) /
       (512, 164)
     - 498 / 790
     - 650 / 800
     - ``dv/unit/scl``, ``budget``
   * - SCL core cycles at L = 16, early termination off, (512, 64) /
       (512, 164)
     - 768 / 1,138 to 1,194
     - 1,000 / 1,400
     - ``dv/unit/scl``, ``l16_budget``
   * - SCL core cycles at L of 8 or less against release 1.1 on the same jobs
     - identical on all 172 jobs of release 1.1's SCL tests
     - identical
     - ``dv/unit/scl``, every test, against ``release_1_1_cycles.txt``
   * - SCL core cycles at L = 16 against the cycle rule (the L = 8 count
       plus B + 2 dR from the node list)
     - exact on all 117 jobs
     - exact
     - ``dv/unit/scl``, ``cycle_rule``
   * - SCL core cycles of a PBCH job at L = 16, early termination off: no
       known bits / SFN and half-frame bits known / all 32 known
     - 735 / 732 / 481
     - 1,000
     - ``dv/unit/scl``, ``l16_pbch_budget``
   * - UCI rate recovery at E = 8,192, last soft bit written to ``o_done``
     - 1,154 to 1,155 cycles
     - 1,184
     - ``dv/unit/rate``, ``uci_cycles``
   * - Core result to the record's last beat: DCI of A = 140 / PBCH / UCI of
       A = 153
     - 19 / 12 / 19 cycles
     - 40
     - ``dv/unit/result``, ``latency``, ``pbch_latency`` and ``uci_latency``

``make perf-bs`` measured the UCI figures of the base-station build with the
tests of ``dv/perf_bs`` described under Base-station measurements, at L = 8
unless a row says otherwise. In ``uci_latency`` the UCI is descriptor 0 or
descriptor 31 of 32 VALID descriptors, and the target is 1,000 + ceil(E/8)
cycles.

.. list-table::
   :header-rows: 1
   :widths: 46 26 12 16

   * - Figure
     - Measured
     - Target
     - Test of ``dv/perf_bs``
   * - UCI latency at E = 8,192 as descriptor 0 / 31: A = 12, 19, 20 and 53
     - 1,458 / 1,445, 1,466 / 1,453, 1,467 / 1,454 and 1,664 / 1,651 cycles
     - 2,024
     - ``uci_latency``
   * - UCI latency at small E as descriptor 0 and 31: A = 12, E = 24 /
       A = 19, E = 32 / A = 20, E = 32 / A = 53, E = 72 / A = 153, E = 176 /
       A = 153, E = 576
     - 224 and 161 / 237 and 176 / 127 and 68 / 300 and 250 / 411 and 382 /
       935 and 922 cycles
     - 1,003 / 1,004 / 1,004 / 1,009 / 1,022 / 1,072
     - ``uci_latency``
   * - UCI rate recovery at the instance, last soft bit to the job's
       ``o_done`` (bound probe), over the 22 UCIs whose rate recovery the
       core does not hold
     - 1,143 to 1,156 cycles at E = 8,192, least slack 7 cycles (E = 24 and
       72)
     - ceil(E/8) + T + 32, 1,184 at E = 8,192
     - ``uci_latency`` and ``uci_slot``
   * - SCL core cycles of UCI records at the instance, early termination
       off: PC codes (N = 32 to 256) / CRC11 at K = 31 to 64 / CRC11 at
       K = 164
     - 131 to 302 / 37 to 498 / 314 to 790
     - 450 / 650 / 800
     - ``uci_latency`` and ``uci_slot``
   * - Slot of 32 UCIs of A = 53 and E = 320 (N = 512), TLAST to summary
     - 14,825 cycles
     - 45,000
     - ``uci_slot``
   * - Slot of one UCI of A = 53 and E = 8,192, TLAST to summary / latency
     - 1,666 / 1,664 cycles
     - reported / 2,024
     - ``uci_slot``
   * - UCI of A = 53 and E = 8,192 that reads its first soft bit one cycle
       before its deadline at numerology 3, sink held to the expiry / to
       4,096 cycles after it, from the read start to the summary's last beat
     - 2,685 / 4,161 cycles at L = 8 and 2,955 / 4,161 at L = 16, the next
       slot opened and every record as the model gives it
     - below DEADLINE_GUARD, 5,376 at L = 8 and 6,912 at L = 16
     - ``uci_deadline`` and ``uci_deadline_l16``

DCI error rate
~~~~~~~~~~~~~~

``make bler`` runs the DCI points at L = 8 as its first part
(``dv/bler/run_bler.py --only dci``). Both points are at A = 40 with 5,000
realizations on fixed seeds, against the model's floating-point CA-SCL
decoder at L = 8. AL 8 is at -7.3 dB and AL 16 at -10.4 dB, where the
baseline lost 55 and 58 blocks (1.10e-2 and 1.16e-2). The instance lost 59
and 61 (1.18e-2 and 1.22e-2), 1.07 and 1.05 times the baseline, in the whole
``make bler JOBS=3`` on the final RTL of release 1.3 given above. These are
the counts of release 1.1, the L = 16 counts are those of release 1.2, the
PBCH counts those of release 1.1 and the UCI counts those of the first UCI
run.

SC pre-screen thresholds
------------------------

The default thresholds of the pre-screen and its two statistical targets are
measured on the model first, because the screen's rule is defined there bit
for bit. ``dv/model/screen_thresholds.py`` holds all of it, and its results
are written below with the commands that produced them. The figures are
model-level: the RTL's screen-on error rate comes later through ``make bler``.

Operating points
~~~~~~~~~~~~~~~~

The threshold rule of the decoding specification (section SC pre-screen)
trains each aggregation level at the SNR where the floating-point L = 8
baseline has a block error rate near 1e-2. AL 8 and 16 use the DCI points of
``make bler``. For AL 1, 2 and 4 we chose the points in the same way, as the
0.1 dB step whose baseline rate lies in 0.8e-2 to 1.25e-2 and is nearest
1e-2, from 3,000 realizations per level on the search seeds
(``screen_thresholds.py snr``, after a coarse pass of 1,000 at 0.4 to 1 dB
steps). py3gpp's rate recovery handles repetition only, so at these levels
the baseline decodes LLRs combined at the model's own codeword positions,
with punctured positions at 0 and shortened ones certain, as for the UCI
points. At AL 8 and 16 it is exactly the baseline of ``make bler``. The
codes at A = 40 have N = 128 (shortened) at AL 1, N = 256 (punctured) at AL 2
and N = 512 at AL 4 (punctured), 8 and 16 (repeated).

===== ======== ================================= ==============================
Level Es/N0    Baseline block errors             Neighbours
===== ======== ================================= ==============================
AL 1  +3.1 dB  29 of 3,000 (0.97e-2)             42 at +3.0 dB, 25 at +3.2 dB
AL 2  -0.9 dB  31 of 3,000 (1.03e-2)             45 at -1.0 dB, 21 at -0.8 dB
AL 4  -4.2 dB  28 of 3,000 (0.93e-2)             34 at -4.3 dB, 22 at -4.1 dB
AL 8  -7.3 dB  55 of 5,000 (1.10e-2)             the point of ``make bler``
AL 16 -10.4 dB 58 of 5,000 (1.16e-2)             the point of ``make bler``
===== ======== ================================= ==============================

Seeds
~~~~~

Every generator of the script is ``np.random.default_rng(seed)`` with a seed
in 0x5C310000 to 0x5C33FFFF:

============== ======================================= ===================
Set            Seed                                    Size
============== ======================================= ===================
SNR search     0x5C310000 + AL                         one per level
training       0x5C320000 + 256 AL + chunk             500 codewords each
noise-only     0x5C330000 + 256 AL + chunk             500 jobs each
============== ======================================= ===================

The error-rate realizations of ``make bler`` and the noise sets of the other
measurements take the CRC-32 of their names as seed (``channel.rng``), for
example 0x7773DD32 for ``perf/bler/al8`` and 0x04DAE300 for
``perf/bler/al16``. The script refuses to run when one of the named seeds of
the targets falls in its range, and the model's test
``test_screen_thresholds`` checks that the three sets of the script do not
overlap. A new target set must keep its seed out of this range. A search
generator gives the same payloads and noise draws at every SNR, scaled to it,
as the error-rate realizations do.

Threshold rule
~~~~~~~~~~~~~~

``screen_thresholds.py thresholds`` (``make screen-thresholds``)
draws each training codeword as ``make bler`` draws a realization: a random
A = 40 payload, the RNTI 0x4601, c_init 0, QPSK over AWGN at the level's
point, and soft bits at the DCI scale. The bit-exact L = 8 model decodes it
with early termination off, and the codeword counts as decoded when the
record is a DCI of RNTI index 0 with the sent payload. For each decoded
codeword the model's screen gives P and M, and the smallest threshold that
passes it is ``ceil(256 P / M)`` (0 when P = 0, none when M = 0 and P > 0).
The script checks every such value against the model's verdict one step
either side. Chunks of 500 are taken in seed order until at least 50,000
codewords of the level are decoded, and the default is the smallest T from 0
to 255 under which at most one in 5,000 of those is rejected, that is
``5000 x rejected <= decoded``.

The generator writes ``dv/model/screen_thresholds.txt`` and prints the five
thresholds with the SCREEN_THR0 and SCREEN_THR1 values that hold them. It
writes the file only when every level has its 50,000 decoded codewords, and
``--cached-only`` gives a figure of whatever part has run, which is never the
rule's result. Chunks are kept in ``build/screen_thresholds`` with hashes of
the model sources that made them, so a stopped run resumes and a changed
model recomputes.

Default thresholds
~~~~~~~~~~~~~~~~~~

The full run (``screen_thresholds.py thresholds --processes 3``) took about
4,540 s of wall time with three processes on a machine shared with layout
and simulation jobs (load 7 to 30 on eight cores), in two parts that the
chunk cache joined. A bit-exact L = 8 decode at
N = 512 takes 25 to 40 ms on one core of that machine. Run again on the
kept chunks, the generator wrote the same file in under a second.

===== ======== ====================== ========================== ===== ==================
Level Es/N0    Codewords drawn        Decoded                    T     Rejected at T (T-1)
===== ======== ====================== ========================== ===== ==================
AL 1  +3.1 dB  51,000 (0x5C320100 to  50,269                     32    3 (13)
               0x5C320165)
AL 2  -0.9 dB  51,000 (0x5C320200 to  50,422                     52    9 (30)
               0x5C320265)
AL 4  -4.2 dB  50,500 (0x5C320400 to  50,111                     72    10 (29)
               0x5C320464)
AL 8  -7.3 dB  50,500 (0x5C320800 to  50,019                     76    8 (21)
               0x5C320864)
AL 16 -10.4 dB 51,000 (0x5C321000 to  50,364                     77    5 (11)
               0x5C321065)
===== ======== ====================== ========================== ===== ==================

The registers holding these are SCREEN_THR0 = 0x4C483420 and SCREEN_THR1 =
0x0000004D.

Noise-only rejection
~~~~~~~~~~~~~~~~~~~~

``screen_thresholds.py noise`` (with the next run, ``make
screen-model``) screens 10,000 noise-only A = 40 jobs per level. Their soft
bits are AWGN alone at the noise power of the level's point, quantized as in
``perf.py`` (``noise_soft``), and pass through the model's rate recovery, so
M is that of the job as the instance forms it. The jobs are N = 512 at AL 4,
8 and 16, and N = 128 and 256 at AL 1 and 2, because that is the code of
A = 40 there. The run took 334 s with three processes.

===== ======== ============ =========================================================
Level T        Rejected     Rejected at other thresholds
===== ======== ============ =========================================================
AL 1  32       0 %          64 % at T 16, none from T 32 up
AL 2  52       0.17 %       99.95 % at T 32, 5.8 % at T 48, none from T 56 up
AL 4  72       1.33 %       99 % at T 60, 82 % at T 64, 28 % at T 68
AL 8  76       0.99 %       99.4 % at T 64, 85 % at T 68, 29 % at T 72
AL 16 77       0.59 %       99.6 % at T 64, 88 % at T 68, 35 % at T 72
===== ======== ============ =========================================================

The target of at least 90 % at AL 8 and at AL 16 is missed by far (see the
known issues). At the operating points the ratio 256 P / M of a decodable
codeword and that of noise lie close together (noise-only jobs at AL 8 have
their median at 71, decoded training codewords reach 79), so a threshold
that keeps rejections of decoded codewords to 0.02 % passes nearly all
noise.

Screen-on error rate
~~~~~~~~~~~~~~~~~~~~

``screen_thresholds.py bler`` decodes the 5,000 realizations of each DCI
point of ``make bler`` (``perf.bler_frames``, the same payloads and noise)
with the bit-exact L = 8 model, screens each job, and counts a block error
for every job that is not decoded or is rejected. The float baseline is that
of ``make bler``. The run took 416 s with three processes.

===== ===== ========== ============================ ======== ==============
Level T     Screen off Screen on                    Baseline Ratio on (off)
===== ===== ========== ============================ ======== ==============
AL 8  76    59         60 (1 decoded but rejected)  55       1.09 (1.07)
AL 16 77    61         61                           58       1.05 (1.05)
===== ===== ========== ============================ ======== ==============

Both points meet the target of at most 1.3 times the baseline at the model
level. The screen-off counts and the baseline equal those of the last
``make bler`` run on the RTL. The errors only grow as T falls, and at T 68,
which still rejects less than 90 % of noise at both levels, they are 233 and
315, so no threshold meets both screen targets at these points.

Coverage
--------

Verilator builds every suite with line, branch and user coverage
(``--coverage-line --coverage-user``), and each test writes its own data file
beside its log. The Verilator pass of ``make test`` is therefore also the
coverage run, and nothing is built or simulated twice for coverage. Beside the
data the runner writes a manifest with a digest of the suite's sources, test
list, vector inputs and build command.

``make coverage`` merges the data of every passing test of every unit and
top-level suite with ``verilator_coverage`` and reports each file under
``rtl/`` and the total. A line is a source line inside one of Verilator's line
blocks, taken from the tool's lcov output of the line points. A branch is one of
Verilator's branch points (an if or else arm, a case item or an arm of a
conditional operator), taken from its lcov output of the branch points. Note
that Verilator counts no continuous assignment and no line of a package
function. The run prints the total, the lowest file for lines and for branches,
and the hit count of every cover point.

Both builds go into the one merge. ``dv/top_bs`` runs the instance with
``UCI_EN`` = 1, and the testbenches of the register file, the scheduler, rate
recovery, the code constructor, the SCL core and the result unit hold a
base-station instance beside the phone one. Verilator makes a copy of a module for each set of parameter values,
so the lines inside an ``if (UCI_EN)`` generate block exist only in the
base-station copies, and the merge counts them with the rest of their file. A
line is counted once, however many copies hold it, and is reached when any
copy reaches it. A branch point, on the other hand, is listed by the tool's
lcov output once for each module copy and testbench that holds it, and the
report counts each of these on its own. A branch of a unit that several suites
hold is therefore counted several times, and each count is reached only by its
own suite.

The targets are the requirements' figures: at least 90% of the lines and at
least 90% of the branches over ``rtl/``. The run fails when either is missed,
when a suite has no data or its digest no longer matches (stale data), when a
test of the suite has no data file, when a line of the tool's output cannot be
parsed, and when a cover point is never hit or is not in the data. Run alone,
``make coverage`` first runs the suites whose data is missing or stale. Within
``make ci`` it fails instead (``COVERAGE_RUN=never``), because the data must be
that of the run just made. A test that fails in Verilator as listed in
``dv/known_issues.txt`` is left out of the merge and named in the report.

``dv/coverage/exclusions.txt`` holds every exclusion with its reason, one a
line. A rule names a path pattern and either ``*`` (the whole file), ``none``
(a shipped file that has no coverage points and must keep none) or the text of
a line. The behavioural models of the memory macros under ``rtl/models`` are
excluded because they are not shipped logic. A rule that matches nothing fails
the run, and so does a shipped file of ``rtl/top/top.f`` that has no points and
no rule.

The cover points are listed by name in ``dv/coverage/cover_points.txt``. Each
is a labelled ``cover property`` (the label is the name) in a testbench or in a
checker module under ``dv/cover/`` bound into the unit, and it must be listed in
the suite's ``tb.f``. Its count is read from the merged data, summed over every
instance, because ``get_coverage()`` returns 0 in Verilator.

The cover points of UCI jobs (the last group of the list) exist in the
base-station build only. ``cmr_sched_uci`` and ``cmr_rate_staging`` are built
only there, the checkers bound into rate recovery, the SCL core and the
register file take the unit's ``UCI_EN`` and hold their cover properties in a
generate block under it, and the UCI points of the instance testbench are
compiled under ``CMR_TB_UCI_EN``, the define of ``dv/top_bs``. An out-of-range
point is hit when its rule holds for a UCI, whatever the other rules give. In
``uci_range`` the UCI with K above 164 (A = 154, E = 1,000) also has N = 1,024,
so no test shows the K rule alone. ``cp_uci_realign_full`` is a row-pass group
written while 15 soft bits wait in the realigning buffer, the most that its
assertion allows before a write. The INCOMPLETE count that every instance test
prints at its end counts UCI records too.

The eight points of ABORT and reset in the phases of a UCI job
(``cp_uci_abort_*`` and ``cp_uci_reset_*``) are labelled in
``dv/tb/cmr_tb_uci_cover.sv``, which ``tb_top`` instantiates in both builds.
Only a UCI job has these phases, so only ``dv/top_bs`` hits them:
``uci_abort_phases`` the four ABORT points, ``uci_reset_phases`` the four
reset points, and ``uci_abort`` the ABORT in the column pass once more. All
three are UCI cases, which ``make test`` runs in Verilator, so none of the
eight rests on a release-only test. We checked this on ``dv/top_bs`` alone.
The 20 tests that ``make test`` runs there in Verilator
(``scripts/run_tests.py --sim verilator --skip-release-only --suite
dv/top_bs --jobs 2``) passed, and ``make coverage SUITES=dv/top_bs
COVERAGE_RUN=never JOBS=2`` on their data hit each of the eight points, the
ABORT in the column pass twice and every other point once. That run fails as
a whole, as a run of one suite must, because 72 points of the list are hit
only in other suites (it hit 141 of 213). The list holds 213 points, the 205
of the table below and these eight, and no whole ``make coverage`` has run
with all of them.

The reports are left in ``build/coverage``: the merged data (``merged.dat``)
and lcov files of the lines and branches, which ``genhtml`` can show.

The figures of the last whole ``make coverage``, run on the Verilator data of
the ``make test`` pass of a clean-clone ``.ci/run`` of release 1.2, before the
base-station build:

======================= ==================== ==================
Figure (make coverage)  Measured             Target
======================= ==================== ==================
Lines over ``rtl/``     1,632 of 1,719,      at least 90%
                        94.9%
Branches over ``rtl/``  5,799 of 5,959,      at least 90%
                        97.3%
Lowest file, lines      ``cmr_ram_1p``,
                        25.0%
Lowest file, branches   ``cmr_ram_1r1w``,
                        35.0%
Cover points hit        169 of 169           all
======================= ==================== ==================

With the base-station build and the UCI cover points, the whole ``make
coverage`` of the ``.ci/run`` of this state (a clean clone with an empty HOME)
merged the Verilator data of every suite of ``make test``, both builds'
unit runs, ``dv/top``, ``dv/top_bs`` and ``dv/perf`` among them, and gave:

======================= ==================== ==================
Figure (make coverage)  Measured             Target
======================= ==================== ==================
Lines over ``rtl/``     2,072 of 2,183,      at least 90%
                        94.9%
Branches over ``rtl/``  8,752 of 9,011,      at least 90%
                        97.1%
Lowest file, lines      ``cmr_ram_1p``,
                        25.0%
Lowest file, branches   ``cmr_ram_1r1w``,
                        35.0%
Cover points hit        205 of 205, the 36   all
                        UCI points and 39 of
                        list size 16 among
                        them
======================= ==================== ==================

The branch count is larger than in the merge of release 1.2 because branch
points are counted once per module copy (see the known issues). The UCI point
``cp_uci_table_one`` (a slot opened with exactly one VALID UCI descriptor) is
hit by the case ``uci_single`` of ``dv/top_bs``, which was added for it after
a first merge of the unit suites and ``dv/top_bs`` alone had left it unhit.

The RAM wrappers are the lowest files because most of their lines are the
macro choice, a constant function that runs at elaboration. The unreached
lines and branches that remain have not each been reached by a test or proved
unreachable, and the known-issues page says which kinds they are.

Formal proofs
-------------

``make formal`` runs every task of every SymbiYosys file in ``formal/``
(``formal/run_formal.py``, ``FORMAL_JOBS`` at a time, by default one per core,
at most ``FORMAL_TIMEOUT`` seconds each, 2,400 s unless set). A task passes only when
it ends in PASS. The limit is wall time on a shared machine: the sorter at
L = 8 took 843 s in a ``.ci/run`` pinned to two CPUs, close to the old limit of
900 s, so the limit was raised. A failed or undecided proof, a time-out, a missing engine or a
missing status line fails the target, unless the proof is listed as a known
issue of that kind (see Known issues below). Each proof reads the RTL with
``SYNTHESIS`` defined, so the RTL's own concurrent assertions are left out, and
puts its properties in a harness module as clocked assertions of one
expression each. Free harness inputs play the neighbouring units, and every
harness starts in reset from an arbitrary state and may assert reset again in
any later cycle.

We prove the order of jobs and records in pieces, each small enough for the
property-directed reachability engine (``abc pdr``), and join them by contract:

* The scheduler proof replaces the expansion with a model
  (``formal/cmr_fv_expand_model.sv``) that keeps the walk and pipeline timing
  and lets the solver grow each list by up to four jobs in a stage-2 cycle,
  and by up to four PBCH jobs more in the last one.
  ``expand.sby`` proves that the real expansion meets this contract.
* In the base-station build the model also holds the walk at its start for a
  UCI pass of up to three cycles, and the harness gives each entry a UCI flag
  and a range flag, which keep their values while the entry is in the list.
  ``expand_uci.sby`` checks the real expansion with ``UCI_EN`` set against
  this: the growth and the walk length with G, UCI jobs first and in
  descriptor order, and a UCI entry that does not change once it is in the
  list. Both expansion harnesses include ``formal/cmr_fv_expand_env.svh``,
  which holds the reset, the open rule, the expansion instance and the
  contract's growth and bound properties, so that both builds are checked
  against the same contract text.
* The scheduler proof checks close tokens where the sequencer pushes them.
  ``close_queue.sby`` proves that the queue hands them on unchanged and in
  order, and that the decoded fields it gives beside the head are always
  those of the head token. The queue looks into a token only for those
  fields, so the proof tags tokens with two bits and leaves the kind, status,
  PBCH flag and A of each token free.
* The scheduler proof plays the result unit by releasing a context when its
  summary token is taken, or later when an overrun entry is pending. The result
  proof shows that the result unit releases a context in exactly those cycles.
* The result proof plays the scheduler with a token stream that follows the
  rules the scheduler proof establishes: slots alternate between the contexts,
  jobs come in job order before their summary, at most two decode tokens hold
  code tables, and abort flags and overrun entries last until the release.
  Any job of the stream can be a PBCH job. The PBCH buffers and the core's
  decided bits are free inputs, so the proof covers the order, length and
  counts of PBCH records but not the payload they restore, which the result
  suite checks against the model.
* The register proof shows that the active bank and generation change only
  after an accepting strobe, which the scheduler proof assumes of its bank
  input. It also shows that a write of LIST code 0 or 5 to 7 to the shadow CFG
  word ends with PSLVERR and leaves the shadow bank as it was. The master is
  free in this proof, so the harness counts a write as completing only in an
  access phase that follows its own setup phase or wait state, as APB requires.

The sizes are four jobs per list and two descriptors per pass (eight
expansion cycles) in the scheduler proof, four jobs and one descriptor in its
bounded task, and an eight-beat FIFO in the result proof. The scheduler proof
draws DCI sizes from (0, 20, 72, 140), CCE offsets from 0 to 3 and counts
generations modulo four, which still tells apart the at most two slots in
flight. Descriptors, timing and backpressure are otherwise free. The UCI
tasks of the scheduler proof use the same sizes, with G up to 3. The UCI
harness of expansion has four jobs per list, one descriptor per pass, four UCI
descriptors (0, 1, 6 and 29, so up to three groups) and two PBCH descriptors.
Its UCI fields are fixed values, so it says nothing of K, N, the PC bits or the
range tests, which the unit tests check. It assumes that the list holds the UCI
and PBCH jobs of a walk, as the full list does (32 + 4 of 40 entries). The deadline
and the queue of prepared jobs waiting for their core start come from shared
modules in ``dv/sva`` (``cmr_sched_deadline_track``, with a five-bit count in
the proof and the full width in ``cmr_sched_sva``, and
``cmr_sched_prep_track``), which the scheduler checker and the scheduler proof
both instantiate. Both check DEADLINE retirements where the sequencer pushes
them into the close queue (``s_deadline_retire`` and ``f_deadline_retire``).

The same properties run in simulation as concurrent SVA in the checker modules
of ``dv/sva``, which are bound into ``cmr_regs``, ``cmr_sched``,
``cmr_result`` and ``cmr_top`` and listed in the ``tb.f`` of every suite that
instantiates those units.

.. list-table::
   :header-rows: 1
   :widths: 50 12 16 14 8

   * - Property
     - Unit
     - Size
     - Depth
     - Result
   * - Job tokens are pushed in job order
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - Every close token belongs to the oldest open slot not yet closed and carries its generation, and the summary carries the list's final length
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - Summary tokens leave the close queue in slot order
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - No token leaves the close queue while an overrun entry is being posted
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - The close queue hands on every token once, unchanged and in order
     - close queue
     - 4 entries
     - unbounded
     - pass
   * - The decoded fields beside the close queue's head are those of the head token
     - close queue
     - 4 entries
     - unbounded
     - pass
   * - The core starts prepared jobs once each, in preparation order
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - The core starts a job only in an open slot, after its expansion, within the list
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - An LLR buffer or code-table buffer is held by at most one token
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - A context is busy exactly while its slot is open and reopens only after its release
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - The abort flag is set from the cycle after ABORT until the release, and no job of an aborted slot is prepared
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - No job is prepared in the cycle before its slot's deadline expiry or later (its soft-bit read would start at or after the expiry), and DEADLINE retirements come only from the expiry on
     - scheduler
     - 4 jobs, 2 descriptors, V from -3 to 15
     - unbounded
     - pass
   * - Job tokens pushed after an ABORT, or in its cycle, are ABORTED retirements
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - Dropped slots join the latest open slot, and its overrun entry is pending exactly when it had drops
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - No strobe is accepted during expansion, and the snapshot holds while the slot is open
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - The snapshot of an open slot holds the LIST code of the bank that the slot opened with, every prepared token carries that code, and every core token carries the code it was prepared with
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - Every core token carries the LIST code of its slot at the core start
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - Expansion reads the bank of its slot's snapshot
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - Expansion contract: list emptied at the open, growing by at most four jobs in a stage-2 cycle (four more PBCH jobs in the last) up to its length, done at a fixed time, final list unchanged
     - expansion
     - 4 jobs, 2 and 1 descriptors
     - unbounded
     - pass
   * - PDCCH jobs stay below the list length minus P during the walk, and a finished list ends with exactly the P PBCH entries, in descriptor order, with their fields
     - expansion
     - 4 jobs, 2 and 1 descriptors, 4 PBCH descriptors
     - unbounded
     - pass
   * - A PBCH entry's preparation token carries K = 56, E = 864, log2 N = 9, RNTI mask 8'h01 and the entry's v, its core token K and E, and its close token the entry's PBCH flag
     - scheduler
     - 4 jobs, 2 descriptors
     - unbounded
     - pass
   * - Base-station build: UCI jobs fill the first entries of the list in descriptor order, an entry is a UCI job or not from the cycle it enters the list, PDCCH jobs follow, PBCH jobs end the finished list, and a finished list holds every UCI and PBCH job of its tables
     - expansion
     - 4 jobs, 1 descriptor, 4 UCI and 2 PBCH descriptors
     - bounded, 20 cycles
     - pass
   * - Base-station build: a UCI entry and its UCI fields do not change while it is in the list, the list is emptied at the open and grows as the scheduler proof's model lets it, the walk takes 2 x DESC_LEN + G cycles and the list is final 3 cycles later
     - expansion
     - 4 jobs, 1 descriptor, 4 UCI and 2 PBCH descriptors
     - bounded, 20 cycles
     - pass
   * - Base-station build: every scheduler property of the unbounded rows above, except that the prepared and core tokens carry their slot's LIST code, which is checked for this build by the bounded task only
     - scheduler
     - 4 jobs, 2 descriptors, G up to 3
     - unbounded
     - pass
   * - Base-station build: every scheduler property of the bounded rows above except the core start after expansion, which the two UCI core start rows below replace
     - scheduler
     - 4 jobs, 1 descriptor, G up to 3
     - bounded, 17 cycles
     - pass
   * - Base-station build: a token is a UCI token exactly when its entry is a UCI job, no out-of-range job is prepared, a RANGE token closes only an out-of-range UCI job and has status NO_DCI, and only a UCI token starts the core before its expansion has ended
     - scheduler
     - 4 jobs, 2 descriptors, G up to 3
     - unbounded, assuming the unbounded scheduler properties
     - pass
   * - Base-station build: a UCI token that starts the core is within the list of an open slot, and before the end of expansion its entry is still a UCI job
     - scheduler
     - 4 jobs, 1 descriptor, G up to 3
     - bounded, 17 cycles
     - pass
   * - The active bank and generation change only after an accepting strobe, the generation by one. PREADY is low exactly in each read's wait state, and PSLVERR and read data appear only where a transfer completes. A shadow CFG write of LIST code 0 or 5 to 7 completes with PSLVERR and leaves the shadow bank unchanged
     - register file
     - full size
     - unbounded (3-step induction)
     - pass
   * - Records enter the FIFO whole, with room for every beat and TLAST on the last beat only
     - result unit
     - 8-beat FIFO
     - unbounded
     - pass
   * - One record per close token, in token order, a decode record with its own core result, a three-beat PBCH record exactly for a PBCH job, summary counts (PBCHS included) equal to the slot's records
     - result unit
     - 8-beat FIFO
     - unbounded
     - pass
   * - The overrun summary follows its slot's summary with the entry's fields, and a context is released exactly with its last record
     - result unit
     - 8-beat FIFO
     - unbounded
     - pass
   * - A job or PBCH record of a context whose abort flag is set is ABORTED, and a retired or aborted PBCH record has beat 2 zero
     - result unit
     - 8-beat FIFO
     - unbounded
     - pass
   * - The FIFO loses, duplicates and reorders no beat, and its free count is exact
     - FIFO
     - 8 entries, 2-bit beats
     - unbounded
     - pass

The results are those of ``make formal``. The properties of the bounded rows
run in the bounded engine (``abc bmc3``) to the depth it reaches in two to four
minutes. The property-directed engine did not decide four of them (core start,
drops, overrun entry and summaries leaving the queue) within ten minutes. It
decided the other four in eight minutes in one run and not within fifteen in
the next, which is too long and too uneven for CI. The proofs are composed by the
contracts above and not run as one proof of the scheduler and result unit
together, which did not finish. The harnesses assume what the neighbouring
units do: rate recovery and the code constructor give one done pulse per
prepared job, the core gives one LLR release and one result per started job
in start order, and the result unit takes a decode token only after its core
result. No proof covers progress, so a fault that only stalls the scheduler
(for example a buffer that is never released) passes them.

The prepared and core tokens' LIST codes did not end in the unbounded task
either, so each has a task of its own (``prep_list`` and ``core_list``) that
assumes the properties the unbounded task proves at the same sizes. Those hold
in every reachable state, so assuming them leaves out no behaviour. The core
token is proved against the code its job was prepared with, through a second
copy of the preparation-order tracker. That the code also matches the slot at
the core start needs the slot to stay open, and not reopen, between the
preparation and the core start, which only the bounded task checks.

The base-station rows come from ``formal/run_formal.py --only sched`` and
``--only expand_uci``, and for ``uci_bmc`` from ``sby -f formal/sched.sby
uci_bmc`` after its depth was cut, not from a whole ``make formal`` run.
With the UCI properties in it, the unbounded scheduler task had not ended
after ten minutes, so ``uci_prove`` proves the phone build's unbounded set on the
base-station build and ``uci_props`` proves the UCI properties with that set
assumed, as the list tasks do. That the core token's entry is still a UCI job
at an early start is checked only by ``uci_bmc``, beside the bounded set, to
17 cycles (its 18th had not ended after four and a half minutes). With G = 3 a
slot opened in cycle 1 has its list final in cycle 9, and its first UCI job
can be prepared from cycle 4, so the window of an early start lies inside that
bound.

The last whole ``make formal`` before the base-station build passed 25 of 25
tasks at release 1.2. The base-station tasks were first run by file, the
scheduler's seven tasks (three of them for UCI jobs) and ``expand_uci`` as
above, and the tracker spacing tasks as given below. The ``.ci/run`` of commit
b1b167a then passed the 30 tasks that ``make formal`` ran at the time, and one
``make release`` (commit ede1f71) passed all 34 tasks of ``make formal-full``
(see the known issues).

The expansion proof of the base-station build is bounded too. On a first
version of its harness, with fewer properties, the property-directed engine
had decided only 4 of its outputs after ten minutes.
With one descriptor and G up to 3, a walk takes at most 5 cycles and its list
is final 8 cycles after the open, so 20 cycles from reset give two whole walks
at G = 3 (more at smaller G), the second opened while the first drains
stage 2, and the reopening of a context that holds a final list. A fault that
needs a longer history, or more than four UCI descriptors, is not covered by
it. In simulation the same rules are the assertions ``s_uci_*`` of
``cmr_sched_sva``: on close tokens (UCI jobs first, in descriptor order, one
per VALID descriptor), on the lists (kind and order of the entries, no UCI or
PBCH job lost, UCI entries unchanged, growth and done time) and on the tokens
(kind, early core start, RANGE closes).

Sorter selection and SCL progress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~


Each proof is a SymbiYosys job in ``formal/`` that runs alone from the
repository root, for example ``sby -f formal/sorter_select.sby stage2``. The
open flow takes no implication or sequence operators, so the harnesses state
every property as an immediate assertion. The same properties are written a second time as concurrent SVA in the
checkers of ``dv/sva/``, which are bound into the same modules and run in every
simulation that builds them (``dv/unit/sorter``, ``dv/unit/scl``, ``dv/top``
and ``dv/perf``).

=================== ========================================= ===================== =======================
Proof               Property                                  Method                Checker in simulation
=================== ========================================= ===================== =======================
``sorter_select``   Two cycles after every input the sorter   k-induction, depth 2  ``cmr_path_sorter_sva``
(``stage1``,        gives the candidates of rank 0 to L - 1   (bitwuzla)
``stage2``,         in slots 0 to L - 1, their metrics minus
``pipeline``,       the best one saturated, their tags, zero
``stage1_full``,    in absent slots, and the best metric, at
``norm_full``,      16 slots and 32 candidates with the list
``stage2_full``,    code free. Each stage is checked within
``pipeline_full``)  its cycle and the pipeline tasks assume
                    both. The first three tasks narrow
                    metrics to 3 bits, penalties to 5 and
                    sums to 6, and the ``_full`` tasks run at
                    the package widths.
``progress_core``   Every phase of a job in the SCL core ends k-induction, depth 6  ``cmr_scl_progress_sva``
                    within its bound (below), the nodes start (yices), unbounded    and
                    one after another exactly as listed, and                        ``cmr_scl_progress_inv_sva``
                    an abort stops the job in the cycle it is
                    seen.
``progress_uci``    The same on the base-station build        k-induction, depth 6  the same
                    (``UCI_EN`` = 1), where a UCI job may     (yices), unbounded
                    hold one node of the whole code.
=================== ========================================= ===================== =======================

The sorter harness checks the stage-1 registers against the candidate sums and
their order, and then the survivors against a ranking of those registers. It
gathers the survivor of rank r with an OR over the candidates of that rank,
because in a strict total order exactly one candidate holds each rank below the
number of competing candidates. The solver therefore never has to prove that
counting argument.

The second stage selects the best metric with the mark that the first stage
registers in two halves. Its check holds only where the AND of the halves is
the mark that the registered compare matrix gives (the competing candidate
that no other goes ahead of), so the ``stage2`` tasks assume that, and the
pipeline tasks take the second stage's logic as given only in such states.
The pipeline tasks also prove the mark register against the mark computed from
the inputs one cycle earlier, so the chain still covers every cycle with valid
data. In simulation the sorter asserts the same agreement (``a_best_matrix``).

At the package widths the second stage did not end within 13 minutes as one
task, so we split off its 17-bit normalization. ``norm_full`` proves that each
candidate's 12-bit metric is its sum minus the sorter's best metric, saturated
at 4,095 (and at 4,095 when the sum is below the best), with the best metric
cut to a free value, so the lemma holds whatever the ranking gives.
``stage2_full`` assumes the lemma and proves the ranks, the compaction, the
tags and the best metric. The checker in simulation asserts the same lemma
(``a_sort_norm``) in every cycle in which the second stage holds valid data.

Progress bound of the SCL core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We count the phases of a job from the cycle in which ``i_start`` is taken. The
first node starts 3 cycles later. Node i then runs for at most P_i cycles, and
its done pulse starts the next node in the same cycle. After the last node the
result is ready at most 7 + c cycles later, where c is the number of 8-bit
chunks of the last node's CRC event (1 to 4). ``o_res_valid`` follows one cycle
after that, so a job takes at most

    T = 11 + c + P_0 + P_1 + ... + P_(n-1)

cycles from its start to its result, for a node list of n entries.

P_i is the walk W_i plus the node's own cycles. The walk is one cycle per beat
of every f or g step from the common ancestor down to the node, where a step
whose parent sits at stage s has max(1, 2^(s-4)) beats, plus one bubble after
the two-beat step at stage 5 when another step follows. At L = 16 every beat is
issued twice (half 0 and half 1), so it counts two cycles, and the bubble stays
one cycle. A rate-0 or repetition node adds 5 cycles, and a rate-1 or parity
node adds 4 cycles plus 2 per round (min(L - 1, M) rounds for rate-1 and
min(L, M) - 1 for parity, M being the node size). For example, the first node
of a code with N = 512 that is a rate-0 node of 256 positions walks one f step
from stage 9 (32 beats) and takes P = 37, or P = 69 at L = 16.

In the base-station build a UCI code of N = 32 can be a single rate-1 or
parity node of all 32 positions. The core reads it from the root as a g step
whose parent is one stage above the root (stage 6, four beats), so its walk is
W = 4, or 8 at L = 16. Both kinds take L - 1 rounds, which gives P = 2L + 6 at
L of 8 or less and P = 42 at L = 16. The event has 31 or 32 bits (c = 4), so
such a job takes T = 15 + P cycles: 25, 29, 37 and 57 at L = 2, 4, 8 and 16.
The checker asserts that a job of one whole-code node finishes exactly at its
bound unless it stops (``a_whole_at_bound``), so this bound is tight. ``make
test`` (``dv/unit/scl``, test ``uci_whole``) measures 25, 29, 37 and 57 cycles
for these jobs at the four list sizes.

When a job stops (abort, or early termination with no path alive), the result
is ready at most 11 cycles after the stop. An abort of the job's context stops
it in the same cycle while nodes are being walked. During the drain the drain
bound applies.

The proof runs on the whole core with three parts cut to free values: the LLR
memory, the partial sums and the PE array are black boxes, and the tracker's
alive flags are free, which allows any early-termination stop. None of these
parts feeds the control. The harness assumes a start only while ``o_ready`` is
high, N from 32 to 512, any list size (2, 4, 8 or 16), a node count from 1 to
64, and legal nodes (aligned, inside the code, rate-1, repetition and parity
nodes up to 32 positions). A rate-1 or parity node of the whole code is legal
only in a UCI job of the base-station build. The node table may change at any
time. The checker in simulation asserts the same legality and also sums the
phase bounds of every job and checks the job against the sum.

``progress_core`` runs the phone build (``UCI_EN`` = 0), whose core never
plans a whole-code walk. ``progress_uci`` runs the same harness and script on
the base-station build, with ``job.uci`` and the PC table free, so that PC
leaves and nodes of the whole code are in the proof. The proof does not check
the whole-code bound as exactly met, which ``a_whole_at_bound`` does in
simulation.

The bound alone is not inductive, because a state reached only by induction
can hold a node half-way through the pipeline with no trace of how it got
there. The harness therefore also asserts invariants that pin every stage of
the schedule to the age of its phase, and with them k-induction closes at
depth 6:

* Each phase matches the controller state, and a job in progress holds a legal
  N and list size. While a node is walked, the walk registers sit above the
  node and at or below the root (one stage above it for a node of the whole
  code), and the age plus the walk cycles still to come equals W. At L = 16
  the cycles to come count the pending half 1 of the current beat. Half 1 is
  pending only while a node is walked at L = 16, and never together with the
  bubble.
* Counting from the cycle in which the node's last capture beat was issued (its
  half 1 at L = 16), the beat reaches the node unit one cycle later and every
  later stage follows in a fixed cycle: the penalty sums or the position order,
  the first round, and then the sorter, one round every two cycles with the
  round counter in step. The node unit holds the node's kind and round count.
  Between nodes the node unit and the beat pipeline are empty, and after a stop
  the sorter drains within two cycles.
* The harness counts the cycles since each of the last two node decisions and
  keeps the chunk count of their events. The info stage, the event register,
  the tracker's queue (its count, pointers and the bit count at its head), its
  chunk counter and its read, syndrome and check stages are then each a fixed
  function of those counts. Two decisions are at least six cycles apart, so at
  most one event is queued at a time.

The same invariants run in simulation in ``dv/sva/cmr_scl_progress_inv_sva.sv``,
which is bound into ``cmr_scl_core``. The phase and decision counters are one
module, ``dv/sva/cmr_scl_progress_track.sv``, which this checker,
``cmr_scl_progress_sva`` and the proof harness all instantiate. The proof
also maps the tracker's event queue to flops and splits wide registers and
multiplexers by the bits in use before the unused logic is swept, so that the
datapath of the node unit, the sorter and the tracker, which feeds no property,
leaves the proof and only the bit counts of the queue entries stay. Both read
registers of the controller, node unit, sorter and tracker by name, so a
renamed register or a stage added to the schedule (for example a third sorter
cycle per round) fails them until the invariants and the phase bounds follow
the change.

The runner of ``make formal``, run for this proof alone
(``formal/run_formal.py --jobs 1 --only progress_core``), passed it on the
16-slot core in 616 s of wall time and 180 s of CPU time, on a machine with a
load average near 36 on its 8 cores. Reading and preparing the design took
164 s of that CPU time and the solvers 33 s of wall time, with the base case
and the induction step side by side. The task was not timed on an idle
machine, and its CPU time is our estimate of its wall time on one free core.
The split of registers and multiplexers leaves 123 register cells and 1,569
cells in all in the model. Without it, about 34,000 register bits of the
datapath stayed, and the same proof took 792 s of wall time and 478 s of CPU
time on the same busy machine, 252 s of wall time of them in the solvers.

With the whole-code node in the model, ``formal/run_formal.py --jobs 2
--only progress_core`` passed in 252 s of wall time and ``--only
progress_uci`` in 415 s, each beside other jobs at a load average near 30 on
the eight cores.

The proof is unbounded and holds for the full-size core with the cuts above:
N from 32 to 512, list sizes 2, 4, 8 and 16, and node lists of 1 to 64 legal
nodes. A cover run of the same harness and script at depth 16, which is not
part of ``make formal``, reached an issued half 1 at step 6, the last capture
beat of a node at L = 16 at step 7 and a node's done pulse at L = 16 at step
12, so the assumptions leave L = 16 jobs in the proof. A cover run of a copy
of the harness on the base-station build at depth 20, with three covers added
and not committed, reached the start of a whole-code node at step 5, the done
pulse of a PC leaf of a UCI job at step 11 and the done pulse of a whole-code
node at step 15, so ``progress_uci`` holds both kinds of node. The checkers in
simulation count the same walk, and every ``dv/unit/scl`` test at L = 16 runs
them. The sum T is a written argument from the proved phase bounds. The proof
does not check it as one number, which the checker in simulation does, and it
does not cover the wait for ``i_res_ready`` once the result is offered.

Open points of these proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

No proof covers the time from ABORT to ABORT_DONE yet. The core's part of it is
proved by ``progress_core``: an abort seen while nodes are walked stops the job
in that cycle, and the core finishes at most 11 cycles after the stop, with
``o_res_valid`` one cycle after that. The summary of an aborted slot still waits until the slot's packet is
frozen, by its TLAST or by the next strobe, so ABORT_DONE has no bound of its
own while the soft-bit stream stalls in mid-packet and no strobe comes.

Tracker keeping up with the core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core offers each tracker event for one cycle only and no longer holds a
node back for the tracker, so we prove in two halves that the tracker is always
ready. The tracker clears an event of n information bits in ceil(n / 8)
cycles, one cycle when n is 0, so at most four cycles for 32 bits.
``tracker_ready`` assumes events of at most 32 bits, none in the first cycle
after reset (``o_ev_ready`` is low in that cycle), and at least D cycles
between two events of a job, a start restarting that count. It proves for
D = 6 and D = 4 that every event is taken and that the queue never holds more
than one event. Two covers show that the bound is tight: at D = 4 a 32-bit
event arrives while the previous one is still queued, and at D = 3 the queue
fills and an event is refused.

A node takes at least six cycles from one decision to the next. The shortest
case is a rate-0 or repetition node whose only capture beat is issued with the
node start. The beat is captured two cycles later, the first round goes to the
sorter two cycles after that, and the survivors and the done pulse come back
two cycles later still. ``tracker_spacing`` proves on the whole core that two
node events are never closer than six cycles, and that the event stage gives
the tracker exactly what ``tracker_ready`` assumes. ``tracker_spacing_closest``
reaches two events exactly six cycles apart, from two rate-0 nodes.
``tracker_spacing_uci`` proves the same five assertions on the core of the
base-station build (``UCI_EN`` set), whose walk also has PC leaves and nodes
that cover the whole code. In these proofs the tracker, the LLR memory, the
partial sums and the PE array are black boxes, so any early termination and
any drain length are allowed, and jobs, aborts and LLRs are free. The node table may change in any cycle but keeps the
code constructor's kinds and sizes (rate-1 up to 32 positions, repetition from
2 to 32, parity from 4 to 32, rate-0 up to 512). That size rule is needed.
The tracker's chunk counter has two bits, so an event of more than 32 bits
would never leave its queue, and a parity node above 32 positions would give
one of 63 bits. The simulation checker ``dv/sva/cmr_scl_tracker_sva.sv``
asserts the same spacing, the 32-bit limit and that every event is taken in
the cycle it is offered.

.. list-table::
   :header-rows: 1
   :widths: 50 12 16 14 8

   * - Property
     - Unit
     - Size
     - Depth
     - Result
   * - The tracker takes every event offered at least 6 cycles after the previous event of its job, and its queue holds at most one event (``tracker_ready``, ``prove_spacing6``)
     - CRC tracker
     - full size, 4-entry queue
     - unbounded
     - pass
   * - The same with events at least 4 cycles apart (``prove_spacing4``)
     - CRC tracker
     - full size, 4-entry queue
     - unbounded
     - pass
   * - Cover: at 4 cycles apart a 32-bit event finds the previous one still queued (``queued_spacing4``)
     - CRC tracker
     - full size, 4-entry queue
     - reached, step 7
     - pass
   * - Cover: at 3 cycles apart the queue fills and an event is refused (``refused_spacing3``)
     - CRC tracker
     - full size, 4-entry queue
     - reached, step 39
     - pass
   * - Node events come at least 6 cycles apart, and the tracker gets events at least 6 cycles apart, of at most 32 bits, never in the first cycle after reset or with its start (``tracker_spacing``)
     - SCL core
     - full size, tracker and datapath cut
     - unbounded
     - pass
   * - The same on the base-station build's core (``tracker_spacing_uci``)
     - SCL core, ``UCI_EN``
     - full size, tracker and datapath cut
     - unbounded
     - pass
   * - Cover: two node events exactly 6 cycles apart (``tracker_spacing_closest``)
     - SCL core
     - full size, tracker and datapath cut
     - reached, step 19
     - pass

This is why the core's wait for a pending tracker event was removed, with the
assertion ``a_tracker_keeps_up`` at the end of ``cmr_scl_core`` in its place,
and why the test plan has no cover point for that wait.

Both tracker files lower the core's processes pass by pass and leave out
``proc_prune``, which took three fifths of the front end and does not change
the model that the engine reads. ``tracker_spacing_closest`` runs the SMT
engine and took 245 s with a load average between 13 and 16, 200 s of them in
the front end and 12 s to reach its cover at step 19.

``tracker_spacing`` is proved by k-induction with the SMT engine (yices, depth
8). The five assertions alone are not inductive. A state that no run reaches,
for example one with a sorter round in flight while the controller still
walks towards the node, keeps them true for many cycles before it breaks
them. pdr had to find the missing invariant by itself, and its time spread
from 116 s to more than an hour, likely because the anytime schedule that
SymbiYosys turns on gives each assertion a time-out in wall-clock time. In a
``.ci/run`` pinned to two CPUs neither of two racing pdr runs had an answer at
3,600 s, and proved one at a time, the node spacing assertion had no answer
after 10 minutes. The harness now adds 33 lemmas, which the induction proves
together with the five assertions. Two counters give the cycles since the
last node start and since the last node end, and the lemmas state these
facts:

* A node's work comes no earlier than its pipeline allows after its start:
  the capture in cycle 2, the sums or the order in cycle 3, the ranks and the
  first round in cycle 4, the sorter's stage in cycle 5 and its result in
  cycle 6. A busy node started no earlier than the last node end.
* From a node's last beat on, its steps (the last beat, its capture, the sums
  or the order, the ranks, the first round, the sorter's stage and its result)
  come one at a time, with no beat or capture behind them, and the controller
  waits in its node state meanwhile.
* Nothing of a node is in flight when the next one starts, apart from the
  sorter result that ends the last one, and nothing is in flight between jobs.
  Sorter results of a flushed node are gone by the third cycle of the drain.
* The info unit's update, the node event and the tracker event come exactly
  1, 2 and 3 cycles after a node end, and the two event gaps are bounded from
  the cycles since that end.
* Parity nodes keep 32 positions or fewer in the fetch register, in the
  controller and in the info unit, so an event has at most 32 bits.

The induction, which the engine tries back from step 8, succeeds from step 5,
so a window of four cycles is enough, and the base case covers all 8. Each
lemma only adds a proved fact, and the assumptions are those of the earlier
form (a reset in the first cycle and the code constructor's node kinds and
sizes). The lemmas hold for a spacing of 6, the
only one the file proves.

We timed the task with ``taskset -c 0,1 formal/run_formal.py --only
tracker_spacing --jobs 2``, whose task is the one ``make formal`` runs. CPUs 0
and 1 were shared with other jobs all the time (load average of 28 to 37 on
the eight cores), so the wall time says little and the runner's CPU seconds
are the figure. For the run under load a ``yes`` pinned to CPU 0 ran beside
it, and for most of its time so did the run of ``tracker_spacing_uci``. Both
runs proved every assertion by the same induction from step 5 of 8.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - CPU time
     - Front end (CPU)
     - Wall time
   * - Alone on CPUs 0 and 1
     - 157 s
     - 151 s
     - 1,007 s
   * - With ``yes`` on CPU 0
     - 154 s
     - 149 s
     - 901 s

Almost all of the time is the front end, which reads and lowers the whole SCL
core before the cut logic is removed. The engine's part is a few seconds.
``tracker_spacing_uci`` took 146 CPU seconds (140 of them in the front end,
847 s of wall time) with ``taskset -c 0,1 formal/run_formal.py --only
tracker_spacing_uci --jobs 2``, beside the run under load above, and its
induction also succeeded from step 5 of 8.
The harness then took the ``UCI_EN`` parameter, and on that final file
``tracker_spacing`` passed again in 147 CPU seconds and
``tracker_spacing_closest`` reached its cover at step 19 in 164 CPU seconds,
side by side on CPUs 0 and 1.

Mutants
-------

``make mutants-draw`` draws one-line faults with ``shuf`` on a fixed random
source, half on control lines and half on datapath lines, and appends them to
``dv/mutants/mutants.tsv`` (old text, new text and the suite that must catch
it). Rows are never redrawn. ``make mutants`` applies every row of the table
to a copy of the tree and runs its suite. These are deliberate test bugs and
never part of the product. A copy that does not build is reported as such and
is not counted as killed, and so is a wall-clock time-out. A test listed as a
known issue fails on the design too, so it is not run on a mutant. The run
ends with the counts of killed, proved equivalent, waived and surviving rows,
and it fails on any row that ends otherwise and on more than two waived rows.

A row finds its line by its old text, nearest to the line number in the
table, because later changes move lines. When the text occurs more than once
in the file, the row is taken only at its own line number and is reported as
``LINE-AMBIGUOUS`` (not killed) anywhere else, so such a row must get its new
line number whenever its file changes above it.

The table holds 72 rows, numbered 1 to 74 without 21 and 22. Row 22 put ``-=`` for
``+=`` on the sum of positive LLR magnitudes of the node unit
(``else beat_sum1[q] += ...``). It was dropped when the timing change of that
unit split the sum into two half-beat sums, although the line that now does
its job, ``beat_sum1[q][lane/(LANES/2)] += ...``, was still there, and row 31
was drawn in its place. We do not know whether row 22 survived before it was
dropped. Its fault is back on the new line as row 56 (row 55 was already
taken), and row 31 stays. ``scripts/mutants.py run --id 56`` killed row 56
with the test ``k64`` in both of two runs.

Row 21 (``llr_rel_r <= !llr_rel_r``, the LLR release pointer of the
sequencer) was dropped when the sequencer took one busy flag per reader of
each buffer pair for the SC pre-screen, because its line is gone. The release
now goes to the oldest pair whose core reader is set, a different rule with
no line of the old text, so no row takes its place yet, and the table holds
72 rows until the next draw.

Rows 1 to 30 were drawn first. Rows 32 to 43 were drawn for the broadcast
channel path with ``scripts/mutants.py draw --count 12 --seed pbch
--changed-since aaf2ba4``, which takes only the RTL lines that differ from
release 1.0. Rows 44 to 55 were drawn for list size 16 with
``scripts/mutants.py draw --count 12 --seed l16 --changed-since fdce4f8``,
over the RTL lines that differ from release 1.1 as it landed, before any of
them was run. Rows 57 to 74 were drawn for the base-station build with
``scripts/mutants.py draw --count 18 --seed uci --changed-since 5525157
--spread --uci-build``, over the RTL lines that differ from release 1.2.
``--spread`` takes one line from each unit in turn, alternating control and
datapath lines, and ``--uci-build`` leaves out the lines that only the phone
build elaborates (the arms of a generate ``if`` on ``UCI_EN`` that
``UCI_EN`` = 1 does not take). Six units had candidate lines and got three
rows each: regs, sched, rate, code, scl and result. The top's changed lines
only pass ``UCI_EN`` and connect the new ports, so no operator of the list
applies to them, and no file of ``rtl/common`` changed. Every unit suite of
these rows runs the phone build and the base-station build side by side, so
each row is run against both.

Some rows were edited after their draw, and no other row was dropped or had
its fault changed:

================================ ============================================
Rows                             Edit
================================ ============================================
13                               Old and new text follow the rename of the
                                 refusal decode to ``refused_nxt`` when
                                 PSLVERR became a register. The line, the
                                 operator and the fault are the same.
15                               Follows its line in the CRC table to the
                                 stage that the PBCH path inserted, where the
                                 same sum is guarded by ``cut_valid_r``
                                 instead of ``s1_valid_r``. The operator and
                                 the fault are the same.
4, 13, 20, 30, 31, 32, 35 and 41 New line numbers after the register file's
                                 read wait state, with the text unchanged.
27                               New line number after a change of rate
                                 recovery, with the text unchanged.
20                               Drawn on ``result.hit = 1'b1`` of the CINIT
                                 seed read, a text that occurs nine times in
                                 the register file. From the first change of
                                 that file the nearest-line search took it to
                                 the CPMS, then the GUARD and then the CFG
                                 read hit, and the new line number above
                                 fixed it on the CFG hit. It is now back on
                                 the seed read (line 212). Its earlier kills
                                 were of the other read hits.
25                               Its text occurs twice, so it now gives its
                                 current line (150), the same statement as
                                 drawn.
1 to 56, except 8, 14, 18, 19,   New line numbers after the base-station
20, 25 and 29                    build moved their lines, with the text
                                 unchanged. Rows 19, 20 and 25, whose texts
                                 occur more than once, were still on their
                                 own lines.
================================ ============================================

Rows 44, 48 and 54 survived the two-state runs of their suite. Row 54 indexes
the flip order with ``index[ORDER_W+1:0]``, one bit past the top of the 5-bit
index. The standard reads that bit as x, which makes the whole order entry
unknown, while a two-state run reads it as 0, and the suite's two-state runs
could not tell that from the design. The four-state test ``l16_unknown_start``
kills it (``scripts/mutants.py run --id 54``), with unknown info bits in the
first record. Row 44 writes the upper half of the capture register through
``cap_data_r[LMAX+1:GROUPS]``, two elements past its top. A write through a
partly out-of-range select changes only the elements in range, so elements 8
to 15 take the same value. Row 48 changes the reduction of ``unused_inputs``,
a lint sink of the partial-sum unit that drives nothing. No test can tell
either from the design, and their eqy proofs in ``dv/mutants/eqy`` did not
finish within the 20 minutes we gave each run (see the known issues), so both
stay waived. Row 41, waived on release 1.1, is proved equivalent by eqy
(``dv/mutants/eqy/m41``), because its wider select is cut to the 10-bit N_ID
field. Row 27, also waived on release 1.1, widens the rate-recovery
accumulate register by two lanes that nothing reads, and eqy proves the unit
equal with and without it (``dv/mutants/eqy/m27``, with the unit's two
sub-units as black boxes). On release 1.1 rows 1 and 3 survived their suites
and were proved equivalent by eqy under stated conditions
(``dv/mutants/eqy``). Row 1 is now killed by the tests of list size 16, and
its proof stays in the tree. A row whose tests all pass runs its proof again,
so row 1 is proved again if a later change lets it survive.

Of the base-station rows, 16 were killed in their first run and rows 64 and 70
survived. Row 64 moves the flush of the UCI staging memory from the abort of a
UCI job (rate recovery leaving its read state for idle) to the idle cycles
after it. The flush then comes one cycle late, and not at all when the next
job starts in the first cycle that rate recovery is ready, which no test did.
The staging memory then keeps the aborted job's state. The rate suite's new test
``uci_restart`` (the UCI cases of ``uci``, with every aborted UCI started again
in that cycle and its LLR buffer compared with the reference of
``gen_cases.py``) kills it with an assertion of the staging memory and the
watchdog. Row 70 sets the staging memory's second read stage valid during
reset. It writes its junk into the realigning buffer and its write count in
the cycle after reset, and the start of the next UCI clears the count before
anything is read, so no port shows it. The staging memory now asserts that its
read stages are valid only in the row and output states
(``a_read_in_row_pass``), and the row breaks that in the first cycle after
reset.

The runs of the table, the latest last:

=================================================== ===========================
Run                                                 Result
=================================================== ===========================
``make mutants`` in the ``.ci/run`` of release 1.2  48 killed (row 1 among
                                                    them), row 3 proved
                                                    equivalent and 5 waived
                                                    (27, 41, 44, 48, 54) of 54
``scripts/mutants.py run --id N``, N = 54, 41, 27   54 killed, 41 and 27
                                                    proved equivalent
``.ci/run`` with rows 54 and 41 in place         49 killed, 2 proved
                                                    equivalent (3, 41) and 3
                                                    waived of 54, before row
                                                    27's proof was added
``scripts/mutants.py run --id 56`` (twice)          killed by ``k64``
``scripts/mutants.py run --id 20 --id 25 --id 19``  killed by ``reset_values``,
                                                    ``straddle`` and
                                                    ``boundaries``
``scripts/mutants.py run --unit result``            rows 9, 33, 34 and 37
                                                    killed, after the change
                                                    of the result unit's
                                                    payload beat count
``scripts/mutants.py run --id N --jobs 2``,         16 killed, rows 64 and 70
N = 57 to 74                                        survived
``scripts/mutants.py run --id 64 --jobs 2``         killed by ``uci_restart``
``scripts/mutants.py run --id 70 --jobs 2``         survived all 12 tests,
                                                    ``uci_restart`` among them
``scripts/mutants.py run --id 70 --jobs 2``, with   killed by ``boundaries``
``a_read_in_row_pass`` in the staging memory        (the assertion)
``make mutants`` (``--all --ci``) in the            68 killed, 3 proved
``.ci/run`` of the base-station build with the      equivalent (3, 27, 41)
assertion                                           and 2 waived (44, 48) of
                                                    73, none surviving
=================================================== ===========================

The counts of the table are those of the last CI run, the whole table in one
run. It took the CI form, so the waived rows were built and not tested and the
proved rows were decided by their proofs. ``make mutants-full JOBS=3`` then
ran the whole table once on commit fc25df7, in 27 minutes of wall time (78
CPU minutes): 68 rows killed, rows 3, 27 and 41 proved equivalent, and rows
44 and 48 waived after every one of their tests ran and passed, none
surviving.

Continuous integration
----------------------

``.ci/run`` installs the packages it needs, makes a Python environment with
``dv/requirements.txt`` and calls ``make ci``, which runs two lanes at once.
One runs ``lint``, ``elab`` and ``formal``, which read only the RTL and the
proof harnesses. The other runs ``test``, ``coverage``, ``perf-bs-event`` and
``mutants`` in that order, because coverage merges the data of the Verilator
pass of ``make test`` and the mutants reuse its vectors and coverage. ``JOBS``
sets the number of parallel jobs of each lane and defaults to the number of
cores, so the lanes share the cores while both run. On two CPUs or fewer the
lanes run one after the other, because there the longest proof ran past its
time limit while it shared the CPUs with the simulations. A failing step stops
its own lane, and ``make ci`` fails when either lane fails.

CI has a limit of 120 minutes on a machine of two CPUs. We aim at about
10,000 CPU seconds for the whole of ``make ci``, which is about 83 minutes
on two fully used CPUs. ``make ci`` therefore leaves some runs to ``make
release``, which runs the same lanes with ``make test-full``, ``make
formal-full`` and ``make mutants-full`` in place of ``make test``, ``make
formal`` and ``make mutants``, merges the coverage of every test, and compares
the records of the two builds (``make compare-builds``). Nothing is dropped,
only moved, and a release must pass ``make release``:

=============================== ================================ =========================
Run                             ``make ci``                      ``make release``
=============================== ================================ =========================
``dv/top``                      Verilator only                   both simulators
The 15 UCI cases of             Verilator only                   both simulators
``dv/top_bs``
The 77 cases of ``dv/top_bs``   eleven of them in Verilator:     all, in both simulators
that ``dv/top`` also runs       ``merge_short``, ``abort``,
                                ``deadline_boundary``,
                                ``l16_winners``, ``pbch_basic``
                                and the six one-cycle reset
                                cases
``dv/perf``                     eight cases in the event         all 13 cases in both
                                simulator, not ``reconfig``,     simulators
                                ``et_noise``, ``et_noise_l16``,
                                ``slot_l16``, ``bler_subset``
``dv/unit/scl``                 each test in one simulator:      both simulators
                                ``cycle_rule`` and
                                ``l16_abort_tail`` in the event
                                simulator, the other 56 in
                                Verilator
``dv/perf_bs``                  event simulator only             both simulators
``make compare-builds``         not run                          both simulators
Phone-build proof tasks         not run                          run
``generation/phone``,
``progress_core``,
``result/records``,
``sched/prove``
``sorter_select`` tasks         not run                          run
``stage1``, ``stage2`` and
``pipeline``
Waived mutant rows              applied and linted, tests not    every test of the suite
                                run
Mutant rows with an             applied and linted, proof and    the tests first, and the
equivalence proof and no        tests not run                    proof when all pass
listed killing test
Lint of a mutant row's copy     the two kinds of row above only  every row
=============================== ================================ =========================

The tests are listed in ``dv/release_only.txt``, one line per test and
simulator with its reason, and ``make test`` passes ``--skip-release-only`` to
``scripts/run_tests.py``, which prints how many tests it left out of each
simulator. A line that matches no test fails the run. ``make test-plan``
prints what ``make test`` would run and leave out, with the CPU seconds that
the last run recorded for each test in ``build/tests/test_cpu.json``. The
proof tasks are listed in ``formal/release_only.txt``, and ``make formal``
prints each task that it leaves out with its reason.

The reasons are these:

* ``dv/top`` and the UCI cases of ``dv/top_bs`` keep their Verilator pass
  because ``make coverage`` merges the Verilator data and the event simulator
  counts no coverage. The event simulator still runs the whole instance in CI,
  the phone build through the eight short cases of ``dv/perf`` and the
  base-station build through ``make perf-bs-event``.
* The phone cases of ``dv/top_bs`` repeat the stimulus, seeds and expected
  records of ``dv/top`` on the base-station build. The five cases of the
  sample cover DCI merging, an abort, the deadline at a read start, list size
  16 and a PBCH block, so every landing still checks that the base-station
  build without VALID UCI descriptors gives the phone build's records, CYCLES
  included, against the expected files of the model.
  The six one-cycle reset cases also run there, so that CI puts every
  one-cycle reset point to both builds.
* No cover point is hit only by ``dv/perf``, so CI runs eight of its cases
  in the event simulator and saves the Verilator build of ``tb_perf``. The
  five cases left out are the slot time and the early-termination check at
  list size 16, the early-termination ratio on noise at list size 8, the
  error-rate subset and the reconfiguration stress. ``make bler`` and ``make
  perf-full`` run longer forms of the last two.
* In ``dv/unit/scl`` every test runs once in CI. The two longest cases run in
  the event simulator, where they take about half the CPU time of Verilator,
  and the others in Verilator for their coverage.
* Each of the four phone-build tasks proves the same properties with the same
  harness as a task on the base-station build (``generation/station``,
  ``progress_uci``, ``result/uci`` and ``sched/uci_prove``). They are not
  strict duplicates, because the phone build elaborates the other arm of each
  ``if (UCI_EN)``, so in CI the phone build's arms of these four harnesses are
  checked in simulation only.
* The three ``sorter_select`` tasks prove the sorter's selection with the
  metrics narrowed to 3 bits. ``stage1_full``, ``norm_full``, ``stage2_full``
  and ``pipeline_full`` prove the same properties at the package widths, which
  are the widths that are built.
* A waived row ends as waived or killed, whatever its tests do, so its tests
  can fail CI only by a time-out. CI still applies the row and lints the copy
  in Verilator, which fails on a moved line or a copy that does not build.
* The Verilator lint of every other row's copy took most of a row's CPU time
  (26.6 s for a copy of ``dv/unit/scl`` and 31.7 s for ``dv/unit/code``,
  against 3 s or less for most killing tests). In CI the event simulator's
  own compile of the row's first test stands in for it, and a copy that fails
  there is reported as NO-BUILD, never as killed. A fake row with a line that
  does not compile ended as NO-BUILD this way.
* A row with an equivalence proof and no listed killing test (rows 3, 27 and
  41) is a mutant that no test can kill, and its proof is the costly part of
  ``make mutants``: ``scripts/mutants.py run --id 41 --id 4 --ci`` took 469
  CPU seconds, most of them in row 41's proof. CI applies and lints such a row
  and reports it as LEFT, and ``make mutants-full`` runs its tests and proof.
  ``dv/mutants/killers.tsv`` holds the killing test of each row killed in the
  last whole run of the table. Row 1 has a proof but is killed by ``abort``,
  so CI runs that test first and never reaches its proof.

``make coverage`` merges the data of the tests that ``make test`` ran and
notes each test it leaves to the release run. It requires every cover point
of ``dv/coverage/cover_points.txt`` in CI too. We checked that the tests that
CI keeps reach them by merging the per-test data files of the ``.ci/run`` of
commit b1b167a on six CPUs without the Verilator runs that CI now leaves out
(``verilator_coverage`` and the exclusion rules of ``scripts/coverage.py``,
not a run of ``make coverage``). That merge hit 205 of 205 cover points,
2,072 of 2,183 lines (94.9%) and 6,931 of 7,100 branches (97.6%). Its branch
count is smaller than that of the whole merge because the build of
``tb_perf`` adds branch points of its own. A cover point that only a
release-only test reaches would fail ``make coverage`` in CI, and the test
must then come back into CI. The eight points of ABORT and reset in the
phases of a UCI job joined the list after that run, and the UCI cases of
``dv/top_bs`` that CI runs in Verilator hit them (see Coverage).

The CPU time of each step is in the table below. The test and proof runners
print the CPU seconds (user and system, with the children they waited for) of
every test, build, generator and proof task, and their sums. The "before"
column is the ``.ci/run`` of commit b1b167a, pinned to six CPUs of the
eight-core machine and sharing three of them with a layout run, as its
runners printed it. That run passed in 68.8 minutes. Its model tests,
coverage and mutants printed no CPU time, so the model figure is the sum of
the model tests' own times in its log, and the coverage and mutant figures
were measured on this tree with ``/usr/bin/time``, pinned to CPUs 0 and 1,
which other jobs also used (load average 20 to 40 on eight cores). The
"after" column takes the same per-test figures without the runs that CI now
leaves out (``make test-plan`` on a record made from that log gives 7,086
CPU seconds for the test runner without ``dv/perf``).

=============================================== ============= =============
Step                                            Before, CPU s After, CPU s
=============================================== ============= =============
``make lint`` and ``make elab``                 101           101
Model tests (their own times)                   720           720
Vector generators                               840           840
Verilator builds                                2,833         2,402
Unit suites but ``dv/unit/scl``                 543           543
``dv/unit/scl``                                 2,128         929
``dv/top``                                      3,548         1,771
``dv/top_bs``, phone cases                      1,931         59
``dv/top_bs``, UCI cases                        942           544
``dv/perf``                                     1,177         289
``make formal``                                 3,413         2,839
``make coverage``, the merge                    13            13
``make perf-bs-event``                          105           105
``make mutants``                                about 1,840   about 300
In all                                          about 20,130  about 11,460
=============================================== ============= =============

The ``dv/perf`` figure after is what the test runner printed for its eight
short cases in the event simulator, in a run of the CI selection of
``dv/perf`` and ``dv/unit/sorter`` on this tree (``scripts/run_tests.py
--jobs 2 --sim event --sim verilator --skip-release-only``, pinned to CPUs 0
and 1): ``latency`` 14.5, ``pbch_latency`` 10.0, ``latency_l16`` 15.9,
``et_first_crc`` 19.1, ``et_dci`` 46.4, ``slot`` 59.7, ``pbch_slot`` 60.5 and
``et_pbch`` 63.3 CPU seconds. The same cases took 415 CPU seconds in
Verilator in the six-CPU run, without the build. All 34 tests of that run
passed, and it left 5 tests of ``dv/perf`` out of the event simulator and 13
out of Verilator. ``scripts/coverage.py --skip-release-only --run never`` on
the same two suites then noted that the Verilator pass of ``dv/perf`` was left
to the release run and merged the sorter's data. It failed, as it must on two
suites, because most shipped files had no data.

The mutant figures come from one row of each suite run alone with ``--ci``
(``scripts/mutants.py run --id N --ci --jobs 2``), which took 3 to 35 CPU
seconds in the ten rows run. The Verilator lint of the copy took most of it
(31.7 s for a row of ``dv/unit/code``, 26.6 s for ``dv/unit/scl``, 0.6 to
7.2 s for the other suites), and the killing tests of all 68 killed rows took 173 CPU seconds in
the event runs of the ``.ci/run`` above. Before, every row was linted (about
1,170 CPU seconds over the 73 rows) and the proofs of rows 3, 27 and 41 ran,
of which only row 41's was measured: 458 CPU seconds for the row, its lint
included, run alone with ``--ci`` before this change (2,972 s of wall time).
The figure before therefore leaves out the proofs of rows 3 and 27. With
this change rows 3 and 27 took 9 and 32 CPU seconds, their lint alone. After, five rows are linted
and the 68 killed rows run their killing tests. Run alone, a row's second
test starts beside its first on the second CPU and is stopped at the first
kill. In five of the ten rows run alone the second test reported the kill
first (the listed test failed too in three of them and was stopped in two).
In the whole table the second tests of all rows queue behind the first tests.

The six-CPU run of commit b1b167a (a clean clone with an empty HOME, ``JOBS``
of 6, sharing CPUs 5 to 7 with a layout run) passed in 4,130 s: lint and elab
of both builds, 30 proof tasks (``tracker_spacing`` in 201 s, three narrowed
tasks left to the release run), 768 suite tests (342 in the event simulator
and 426 in Verilator), 132 model tests, coverage (205 of 205 cover points),
the four UCI targets of ``dv/perf_bs`` in the event simulator and all 73
mutant rows. A second run of that commit, pinned to CPUs 0 and 1 with nothing
else on them, failed after 5,089 s, when ``tracker_spacing`` reached the task
limit of that run (3,600 s) after the other 29 tasks had passed (see the known
issues).

``make coverage`` merged the 426 data files of the six-CPU run in 13 CPU
seconds. The lint took 94 CPU seconds and the synthesis lint 7.

On two CPUs the projection is the "after" total over two CPUs, plus half of
the steps that use one CPU only (the lint and the merge, about 110 CPU
seconds), which gives about 96 minutes with the figures of the six-CPU run. The proofs of ``make formal`` took 15% less CPU time in the
two-CPU ``.ci/run`` of the same commit (2,809 against 3,303 CPU seconds
without ``tracker_spacing``), and with that ratio for every step the
projection is about 82 minutes. Neither includes the installation, which
that log does not time. ``make ci`` has not been run as a whole on two CPUs
with this selection. The proof ``tracker_spacing``, whose time had ranged
from 116 s to more than 3,600 s, is now proved by induction in about 150 CPU
seconds, and ``tracker_spacing_uci`` adds about 146 CPU seconds for the same
proof on the base-station build's core (see the formal section).

``make test`` runs the model's own tests beside one call of the test runner,
which runs every suite in both simulators but for the tests of
``dv/release_only.txt``. The runner keeps a queue of jobs
across all suites: each suite's generator runs once and feeds both simulators,
the generators and Verilator builds of different suites run in parallel, and a
test starts as soon as its vectors (and, for Verilator, its build) are ready.
Builds go first, then the tests with the longest run times of the last run
(``build/tests/times.json``). Without such a record, as in a fresh clone, the
size of a suite's sources stands in for its run time. A generator runs again
only when the suite folder, ``dv/model``, ``dv/tests`` or ``dv/tb`` changed.
When ``ccache`` is installed the Verilator builds share the compiled runtime
library through it.

The simulator compiles a test in about 3 s. Its batch mode compiles once for
all rows only while they share one random start state, and each of our tests
has its own (``--two-state=random:SEED``), so every test stays a compile and a
run of its own.

``make mutants`` generates each suite's vectors once, in the same folder as
``make test``, and runs every row's tests in the event simulator until one
fails. The row's test in ``dv/mutants/killers.tsv`` goes first, then the tests
that executed the drawn line in the last coverage run, the shortest first, and
the rows share one queue of parallel jobs. In that queue a row's second test
waits behind every queued first test, and a kill cancels the row's other
tests. A row whose
tests all pass runs all of them, and then its equivalence proof if it has one.
``make mutants`` differs from ``make mutants-full`` for waived rows, rows
with a proof and the lint of the copies, as the table above says. It does not
read ``dv/release_only.txt``, so a row's killing test runs in the event
simulator even where ``make test`` runs that test in Verilator only, and a
test without Verilator data in the last run is ordered among the tests whose
reach is unknown. ``scripts/mutants.py run
--record-killers`` adds the kills of its run to ``dv/mutants/killers.tsv``.

Verilator compiles the model code of every build at ``-O1`` (``OPT_FAST``)
instead of its default ``-Os``. The builds of ``dv/top`` and ``dv/perf`` hold
about 30 MB of such code each (``dv/unit/scl`` 15 MB and ``dv/unit/ram``
8 MB), and GCC compiles it about three times faster at ``-O1``. The coverage data does not depend on it: the 34 tests of
``dv/unit/sched`` wrote byte-identical data files at ``-Os`` and ``-O1``.
``-O0`` compiles faster still, but the same tests ran about five times longer.
We tried ``-O0`` for ``dv/unit/regs``, whose tests ran for 5 CPU seconds in
all against a build of 305, pinned to two CPUs at a load average near 40
with the compiler cache off. The build at ``-O1`` reached the runner's limit
of 1,200 s, which undercounts its CPU time, so the try gave no figure and
every suite still builds at ``-O1``.

The figures below were measured with the runner of ``make test``
(``scripts/run_tests.py --sim verilator --jobs 2`` on one suite) or with its
build command alone, and the first row with g++ on one generated file, pinned
to two CPUs with ``taskset`` and with the compiler cache off, while other jobs
loaded the machine. CPU time (user and system) is
therefore the figure to compare, and wall time is only indicative.

============================================== ======= ======= =======
Measured                                       ``-Os`` ``-O1`` ``-O0``
============================================== ======= ======= =======
One 2.8 MB file of the ``dv/top`` build, CPU   128 s   38 s    7 s
``dv/top`` build alone, CPU                    1,058 s 363 s   not run
``dv/top`` build alone, wall                   811 s   252 s   not run
``dv/unit/ram``, build and its test, CPU       324 s   136 s   not run
``dv/unit/sched``, build and its 34 tests, CPU 119 s   119 s   140 s
``dv/unit/sched``, its 34 tests, summed wall   23 s    24 s    115 s
``dv/top``, its 32 tests, summed wall          not run 556 s   not run
============================================== ======= ======= =======

A ``make test`` with ``JOBS=2`` and the old flags, on the same two CPUs and
beside some of the runs above, built ``dv/top`` and ``dv/perf`` side by side,
and both builds hit the runner's limit of 1,200 s. It was stopped there, so it
gives no total.

A proof listed as undecided gets 120 s of solving after its front end, where
it used to get 120 s in all, which could stop it before its engines started.
No proof is listed at present.

The ``.ci/run`` of the final RTL of release 1.1 (with the read wait state,
the restructured expansion and the INCOMPLETE bit) ran on a clean clone with
an empty HOME on all eight cores, which it shared with layout runs (load 4 to
28). It passed in 1,688 s (28.1 minutes) of wall time: 450 tests (225 in each
simulator), the model's 90 tests, 18 of 18 proofs, 130 of 130 cover points
and 42 mutants (38 killed, 2 proved equivalent, 2 waived). It was not run
pinned to two CPUs: a run pinned there was stopped after about 35 minutes to
free the cores for a layout. Release 1.0's run, with 336 tests and 30
mutants, took 45.9 minutes pinned to two CPUs. The ``.ci/run`` of release
1.2 took 29.2 minutes on all eight cores.

Known issues
------------

A test or proof that fails stays in its suite and is listed in
``dv/known_issues.txt``, one a line, with the one kind of failure that is
expected of it and its reason::

    <name> <simulator> <kind> <reason>

========= ==============================================================
Field     Values
========= ==============================================================
name      ``<suite>/<test>`` for a test, ``formal/<file>`` or
          ``formal/<file>/<task>`` for a proof
simulator ``event``, ``verilator`` or ``*`` (both) for a test, ``*`` for
          a proof
kind      ``check`` for a test, ``undecided`` or ``counterexample`` for a
          proof
reason    the rest of the line
========= ==============================================================

For example, a line ``formal/<file> * undecided <reason>`` expects that proof
to stay undecided. A line written before the kind
field was added (name, simulator and reason) still reads, and expects
``check`` of a test and ``undecided`` of a proof.

Only the named failure is reported as XFAIL, and CI does not fail on it. A
test fails its check when the simulator stops normally after reporting a
failed check: the testbench's ``TEST FAILED``, an ``$error`` or ``$fatal``, or
a failed assertion. A proof is undecided when SymbiYosys ends it as UNKNOWN or
at its own time limit, or when its engines have run for 120 s (``--known-timeout``)
without a result, in which case the runner stops it. A counterexample is a
proof that ends in FAIL.

Every other failure of a listed test or proof fails the run, as it would for
any other test or proof. These are a generator error, a build error, an error
of the simulator itself, a crash (a signal, or an end with neither
``TEST PASSED`` nor a reported check), a wall-clock time-out, a proof whose
front end fails or does not finish, and a missing tool. A listed test or proof
that passes is reported as XPASS and fails the run too, so that it gets taken
off the list. A line that cannot be read fails both runners, and so does a
line that names no test of a suite that ran or no task of ``formal/``.

The simulator's messages for a failed check and for its own errors are set
beside its command in ``tools/``. The same list is kept in readable form in the
known-issues page.
