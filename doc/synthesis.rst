Synthesis
=========

We synthesize the whole instance flat at the slow corner of the ASAP7 PDK to
check, before layout, that the RTL closes at the 400 MHz clock and to see what
each unit costs. The behavioural models of the SRAM macros behind
``cmr_ram_1p`` and ``cmr_ram_1r1w`` are never built as logic. The file lists
name them for simulation, and synthesis leaves those files out, so every
``fakeram`` and ``fakeregfile`` instance stays a black box that is timed by the
macro's own Liberty view.

Running it
----------

``make synth`` synthesizes ``cmr_top`` from ``rtl/top/top.f`` in both builds,
the phone build and then the base-station build, which is the same instance
with the top parameter ``UCI_EN`` set. It fails if either netlist misses the
clock: a negative netlist slack, a failing endpoint, an estimate that misses or
a clock out of reach. One build alone is::

    make synth SYNTH_PARAMS=UCI_EN=1

A unit is run on its own, in its default build, by naming its top and file
list, for example::

    make synth TOP=cmr_scl_core SYNTH_F=rtl/scl/scl.f

``SYNTH_PARAMS`` takes ``NAME=VALUE`` words for the top. A run with parameters
writes to a folder named after them (``build/synth/cmr_top_UCI_EN1/``), so it
never overwrites the default build, and its summary names them. The layout
sign-off of ``make pnr`` ignores the variable and takes the build from
``PNR_PARAMS`` instead (see the layout page).

A unit whose list does not bring the RAM wrappers (``cmr_softbit_buf``) can be
run with ``SYNTH_F=rtl/top/top.f``. The results go to ``build/synth/<top>/``,
which is never committed:

==================== ========================================================
File                 Contents
==================== ========================================================
``<top>.v``          gate netlist
``summary.txt``      the figures of the results table and the worst paths
``results.rpt``      cells, registers, area, netlist slack, CPU time
``paths.rpt``        the five worst endpoints, each with its full path
``endpoints.rpt``    the 5,000 worst endpoints, one line each
``estimate.rpt``     latest paths of the layout estimate, and the largest
                     operators
``cells.rpt``        cell usage, macros included
``memories.rpt``     arrays that were built from flops
``checks.rpt``       nets over the slew, capacitance and fan-out limits
``synth.log``        the full log
==================== ========================================================

The run fails when synthesis fails, when a source, library or LEF file is
missing, or when a report is missing or lacks a figure that the summary reads.
Negative slack does not fail the run, because this target measures the design
and layout signs it off. The commands and options of the synthesis tool are in
``tools/`` (``synth.sh`` and ``synth.mk``), and ``tools/README.rst`` gives its
version.

Libraries
---------

The standard cells are the RVT libraries at the slow corner (SS, 0.63 V,
100 C), without the cells that the platform bars (the x1p and xp sizes, scan
flops and integrated clock gates). The cell and technology LEF files give the
wire estimate. Registers keep the polarity of the RTL, so the netlist can be
proved against it.

Note that the platform has the macro timing at typical conditions only
(0.7 V, 25 C). Every macro pin has a clock-to-output delay of 218 ps and a
setup time of 50 ps, and these values are used unchanged at the slow corner,
so paths into and out of the macros are slightly optimistic.

Constraints
-----------

``syn/cmr_top.sdc`` serves the instance and every unit. It uses standard SDC
commands only, which the layout flow reads as they are. Times are in ps and
loads in fF, the units of the ASAP7 libraries.

============================ ================= ===============================
Constraint                   Value             Reason
============================ ================= ===============================
clock ``i_clk``              2,500 ps          the stated 400 MHz clock
ideal latency of ``i_clk``   445 ps            the depth of our clock tree at
                                               the slow corner, until layout
                                               builds it
virtual clock                2,500 ps, source  the clock of the neighbours'
``i_clk_inputs``             latency 445 ps    registers that drive our
                                               inputs, at the slow corner
virtual clock                2,500 ps, source  the clock of the neighbours'
``i_clk_outputs``            latency 275 ps    registers that take our
                                               outputs, at the fast corner
input delay, maximum         750 ps            30% of the period for the
                                               driving block, 70% for ours
input delay, minimum         0 ps, from the    a neighbour register on the
                             clock pin of our  same clock tree with no logic
                             first flip-flop
                             by name
output delay, maximum        750 ps            30% for the receiving block
output delay, minimum        0 ps              as for inputs
input drive                  ``BUFx2``         a plain buffer in the
                                               neighbour block
output load                  4 fF              a short wire and a few gate
                                               inputs
============================ ================= ===============================

The maximum input delays count from ``i_clk_inputs``, the minimum input
delays from the clock pin of one of our registers, and the output delays from
``i_clk_outputs``. They apply to every port but the clock, ``i_rst_n``
included. The reset is synchronous, so it reaches the
registers through their data pins and is a timed input like any other. The
blocks around the instance hang on our clock tree, so their registers see the
clock edge as late as ours, and a port budget counts from that edge. We give
the virtual clocks the insertion delay of the tree as source latency, which the
layout flow keeps after it propagates the clocks, and ``i_clk`` the same figure
as ideal latency. Synthesis and placement, before the tree, then see the same
setup relation at the ports as the stages after it. Note that synthesis then takes
the given latency in place of its own estimate of the tree, so its estimate
charges no skew between registers. The figures were measured in layout (see the layout page). The fast
corner's tree is about 170 ps faster, and one latency cannot follow both
corners, so the maximum input delays take the slow corner's figure, where
input setup binds, and the outputs the fast corner's, where their hold binds.
The output hold check at the slow corner is therefore loose by about 170 ps,
and the output setup check at the slow corner strict by as much. The minimum
input delays follow the tree at each corner once layout has built it, through
the flip-flop's clock pin (see the layout page). Synthesis repairs no hold and
keeps the minimum input delays on ``i_clk_inputs``. Its netlists of the
register block and the result unit were the same, bit for bit, as under the
virtual clock alone. There is no clock uncertainty, false path, multicycle path or delay
limit. The instance has one real clock, every path is a single-cycle path, and
layout takes the skew of the tree from its own propagated clock.

A unit that is synthesized alone sees the same budgets on its own ports. That
is stricter than in the instance, because a path from an input port to an
output port of a unit gets only 1,000 ps, while in the instance it may be an
internal path with the whole cycle.

Reading the results
-------------------

Synthesis gives two slacks, and both are needed to read a run.

The estimate is what synthesis builds for. It places the cells roughly, adds a
clock tree and the buffers that layout will put on wide nets, and times the
result. Synthesis then trades all spare time for area, so a met clock shows as
a small positive slack whatever the real headroom is. The spare time that a
build for speed would leave, which synthesis also reports, is a better measure
of headroom.

The netlist slack is a static timing of the written netlist with ideal clocks
and wire loads by fan-out, before any repair. It is pessimistic on wide nets,
which layout will buffer, but it shows where the logic is deep. A path that is
close to zero in the estimate and negative in the netlist is the one to
pipeline.

Results
-------

All figures were measured with ``make synth`` (the units with ``TOP`` and
``SYNTH_F`` set) with ``SYNTH_THREADS`` of 1 to 4 on a shared machine. Slacks
and spare times are in ps, areas in um\ :sup:`2` with macros included. The
failing ends are the endpoints with negative netlist slack.

The release RTL gives:

======================== ======== ===== ======= ======= ====== ======= =========
Top                      Estimate Speed Netlist Failing Area   Cells   Registers
                         slack    spare WNS     ends
======================== ======== ===== ======= ======= ====== ======= =========
``cmr_top``              24       624   77.0    0       70,241 428,987 67,622
``cmr_scl_core``         96       924   54.5    0       32,234 226,690 25,617
``cmr_sched``            17       794   152.5   0       5,211  36,606  7,721
``cmr_regs``             248      802   474.1   0       1,732  11,829  3,234
``cmr_softbit_buf``      793      856   738.4   0       10,049 3,022   452
======================== ======== ===== ======= ======= ====== ======= =========

The instance row is from the synthesis step of ``make pnr`` (the script of
``make synth``, six threads, 182 s wall and 404 s CPU) on the final RTL of
release 1.1, with the one-cycle read wait state of the register file and the
restructured expansion stage 2, under the constraints with the two virtual
clocks. Its total negative slack is 0 and the macro area 11,610 um\ :sup:`2`
of 66 macros. These are its ten worst netlist endpoints:

=== ================================================ ============================================ =======
#   Start                                            End                                          Slack
=== ================================================ ============================================ =======
1   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage2_r[129]``       77.0
2   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage3_r[257]``       77.0
3   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage1_r[65]``        77.2
4   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage2_r[134]``       99.0
5   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage3_r[262]``       99.0
6   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage1_r[70]``        99.2
7   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage3_r[393]``       102.6
8   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage2_r[201]``       102.6
9   ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage1_r[105]``       102.8
10  ``u_scl_core.step_b_r[15]``                      ``u_scl_core.u_llr_mem.stage2_r[163]``       117.7
=== ================================================ ============================================ =======

All ten run from the SCL core's step register into the flop stages of the LLR
memory. The scheduler's summary take follows at +180.6 ps (the head of the
close queue into ``u_sched.u_slots.beats_r[5]``), and the job list of
expansion at +246.4 ps from ``s2_full_r``. The APB read data register has no
path from ``i_paddr`` and is not among the 5,000 worst endpoints.

The same script on the same RTL under the first form of these constraints,
with one virtual clock of 445 ps for every port (``make synth``, four threads,
229 s), gave +67.7 ps with no failing endpoint, 70,242 um\ :sup:`2` and
429,042 cells, and its worst ten were all the summary take (+67.7 to
+105.1 ps, 35 cells deep), with the SCL core's step register at +123.3 ps. The
order of these paths moves between runs by tens of ps.

On the RTL of release 1.1 as it landed, the synthesis step of ``make pnr``
(the script of ``make synth``, four threads, the constraints before the clock
tree latency) gave an estimate slack of 0, 809 ps of speed spare, a netlist
slack of -80.3 ps at 83 endpoints, 70,277 um\ :sup:`2` and 430,147 cells with
67,611 registers. The unit rows are from release 1.0 and were not
run again on the whole unit set. The PBCH changes were synthesized alone in
their units with ``make synth``: the code constructor went from 9,362 to
10,372 um\ :sup:`2` at +476 ps of netlist slack, the result unit from
+141.0 to +127.8 ps, the scheduler gave +82.1 ps (5,841 um\ :sup:`2`), the
SCL core fell from +118.8 to +55.3 ps in runs of the same script, and the
register file and rate recovery met with +633.6 and +149.3 ps. The
SCL core and scheduler rows were measured on the RTL of their last change,
which the release keeps, and the register file on the release RTL. The scheduler row is from the change that stops preparation one
cycle ahead of the deadline (two threads). Before it the scheduler gave 101,
808 and 72.5 ps, with the deadline load from ``i_active`` into the counters as
the worst netlist path, which is still the worst at 152.5 ps. The estimate's
worst path is now expansion stage 2 into the job list (+17 ps), logic the change
did not touch. The first versions of the change ended at -11.7 and -186.8 ps in
the overrun entry, whose increments were taken after the drop decision from
``i_rst_n``, so they are now computed from the registers and only selected by
the drop. The soft-bit row was measured after its banks moved from 22
``fakeregfile_128x64`` to 42 ``fakeregfile_64x64`` macros (see the layout
page), which added 3,654 um\ :sup:`2`.

On release 1.1 as it landed, the netlist of the instance missed 2.5 ns by
80.3 ps at 83 endpoints: one from ``i_paddr`` into the APB read data register
(``u_regs.prdata_r``, -80.3 ps), whose read multiplexer grew with the PBCH
words, and 82 in the scheduler's expansion, from the stage-2 skip flag into the
job list (``s2_skip_r`` to ``jobs_r``, -38.6 ps). Layout repaired both, and
that routed instance met setup at the slow corner with +235.3 ps. The read
wait state and the restructured expansion remove both paths in the RTL, and
the summary take of release 1.0 (below) is again the worst netlist path, now
met with +67.7 ps.

On release 1.0 the netlist of the instance missed 2.5 ns by 84.4 ps at 63
endpoints, all in the scheduler: from the head of the close queue into the summary beat counters
(``u_sched.u_slots.beats_r``, -84.4 ps, 15 ends), back into the queue head
(-42.2 ps, 44 ends) and into the spilled beat count (-35.5 ps, 4 ends). This is
the summary take, whose beat counters already take it one cycle late. Layout
repairs it. The routed instance meets setup at the slow corner with +113.7 ps
(see the layout page), so the sign-off holds, but the netlist slack of this
path is listed as a known issue. The same script on the RTL before the
scheduler's stop ahead of the deadline gave +62.7 ps (estimate +8 ps), with
the SCL core's step register into the LLR memory stages as the worst path and
the sorter's first stage next (+68.4 ps).

The path sorter's second stage, from ``s1_ahead_r`` to ``surv_metric_r``, is
no longer among the worst paths. Its normalization subtracted the best metric
over all 17 bits and then compared the difference with 4,095, so a full carry
chain stood behind the best-metric select. It now subtracts the low 12 bits
only and decides saturation from the upper five bits of both metrics (equal,
or one apart) and the carry out of the low part, which gives the same result
for every input. In ``cmr_scl_core`` alone (two threads) the stage went from
86.2 to 340.5 ps of netlist slack.

Before the release changes the SCL core alone missed 2.5 ns on 6 endpoints
(-53.6 ps) from the sorter's survivor index into the partial sums. The sorter
now carries each slot's origin with its survivors, so a new slot's origin comes
from a register. The scheduler's beat counters took the late summary take in
the same cycle, and now take it one cycle later. The register file decodes the
shadow write in the APB setup phase, and ``o_prdata``, ``o_pslverr`` and
``o_sb_tready`` come from registers, which also removes the paths from input
ports to output ports other than the reset gating.

Note that the netlist slack of the instance moves between runs by tens of ps
even where the logic is unchanged. On RTL states of release 1.0 the instance
gave +14.9, +12.5, +25.9, -20.6 (28 scheduler endpoints), -201.1 (380
endpoints from ``i_paddr`` into the shadow bank, before its decode was
registered) and, in a single-thread run inside ``make pnr-gate``, -40.9 ps
(30 endpoints in the path sorter, before the change above).

List size 16
~~~~~~~~~~~~

Release 1.2 gives the SCL core 16 path slots on the same PEs. The unit runs
below were measured with ``make synth`` and two or three threads on the RTL of
release 1.2 as it was integrated. The core alone (``make synth
TOP=cmr_scl_core SYNTH_F=rtl/scl/scl.f``) first missed 2.5 ns by 151.6 ps on
165 endpoints, all on the round loop from the sorter's survivor index
(``surv_cand_r``) through the node unit's choice of each survivor's next
penalty, a 32-way selection decoded from the index with 30 to 38 loads per net,
and back through the metric add into the compare matrix (``s1_ahead_r``). The
sorter now also gives each survivor's candidate as a one-hot word, which is the
compaction's own select registered, and the node unit picks the penalty with
it. The second run meets the clock:

===================== ======== ===== ======= ======= ====== ======= =========
Top                   Estimate Speed Netlist Failing Area   Cells   Registers
                      slack    spare WNS     ends
===================== ======== ===== ======= ======= ====== ======= =========
``cmr_scl_core``      9        953   139.3   0       81,201 580,733 52,159
``cmr_path_sorter``   14       --    62.2    0       3,290  24,823  2,017
===================== ======== ===== ======= ======= ====== ======= =========

The whole instance at L = 16 (``make synth``, three threads, 335 s wall and
403 s CPU, on the RTL with the one-hot survivor select) meets the clock with a
netlist worst slack of +47.2 ps and no failing endpoint, an estimate slack of
0 and 624 ps of speed spare: 785,130 cells, 94,167 registers and
119,518 um\ :sup:`2` with 90 macros (13,587 um\ :sup:`2`), against 428,987
cells and 70,241 um\ :sup:`2` for release 1.1. Its worst path is the APB read
data, from the registered word decode into ``u_regs.prdata_r`` (+47.2 ps),
followed by the sorter's second stage into ``surv_metric_r`` (+65.7 to
+80.4 ps).

The core grows from 32,234 to 81,201 um\ :sup:`2` (48 LLR RAM macros, 3,956
um\ :sup:`2`, against 24). Its worst paths are the channel address from the
controller's node count to ``o_llr_addr1`` (+139.3 ps) and the sorter's second
stage into ``surv_metric_r`` (+142.8 ps). The sorter alone has its worst path in
stage 1, from ``i_metric`` through the 17-bit sum and the compare into
``s1_ahead_r`` (+62.2 ps). Its stage 2 is worst from ``s1_ahead_r`` through
the best-candidate select and the normalization into ``surv_metric_r``, at
+108.8 ps netlist and +62.9 ps estimate. In that RTL the second stage took the
best candidate from the registered compare matrix, as the competing row that no
other candidate goes before, and subtracted its metric from every candidate
beside the rank count, before compaction (see below for the mark that stage 1
now registers). The
eight-slot sorter of release 1.1 gave +79.2 ps and 7,614 cells with the same
script.

The partial sums and information bits are copied from the parent at every node
end through 16-to-1 selections. The design keeps them in flops while the copy
logic stays within 100,000 cells and the path from the sorter through the
parent selects into the flops meets 2.5 ns. We measured the copy by
synthesizing each unit alone and again with every origin tied to its own slot
(``syn/copy``, ``make synth TOP=cmr_scl_psum_no_copy
SYNTH_F=syn/copy/copy.f``), which drops exactly the selection:

===================== ============ =============== ===========
Unit                  Cells alone  Origins tied    Copy logic
===================== ============ =============== ===========
``cmr_scl_psum``      125,010      49,410          75,600
``cmr_scl_info``      40,639       20,310          20,329
Total                                              95,929
===================== ============ =============== ===========

Both units keep their 8,176 and 3,710 to 3,838 registers either way. In the
core run above the worst path into the partial-sum flops has +323.8 ps of
netlist slack and starts at the controller's node register, so every path
from the sorter's survivor registers through the parent selects into these
flops has at least that slack. The worst path into the information bits has
+513.5 ps. Both figures are under their limits, so the partial sums stay in
flops. The copy is within 5 % of its limit, and a change that widens it must
measure it again.

Close-token ready decision
~~~~~~~~~~~~~~~~~~~~~~~~~~

The synthesis step of ``make pnr`` on release 1.2 (four threads, with the
proof stages) missed 2.5 ns by 81.2 ps at 132 endpoints, -2,357 ps in total,
and ``make synth`` with two threads on the same RTL gives exactly the same
figures and 783,582 cells. Every failing path starts at the close token's
kind in the head of the close queue (``u_sched.u_close_queue.head_r[173]``)
and ends in the result FIFO words (65), back in the queue head (37), or in
the summary's spilled and counted beats (15 each). The kind chose the record's
job between the token and the extract stage, the job's context chose its abort
flag, and the status, the payload beats, the record length and its compare
with the FIFO's free count followed. The ready from that decision then fed the
head multiplexer of the queue, the FIFO write, and through the context
release the beat adders of ``cmr_sched_slots``, about 40 cells in all.

We now take the decision from registers. The close queue decodes each token
as it is pushed (``close_dec_t``: kind, job context, PBCH flag, DCI status and
payload beats) and keeps the decoded fields beside the head. The result unit
works out the record length of a decoded job from the extract stage and that
of a retired job from the decoded fields, and checks each against a room flag
of the FIFO. The close queue forms both head candidates before the pop picks
one, and the beat counter forms its +1 and +2 sums before the release selects
one. Every record and its cycle stay as they were. Assertions check the
decoded fields against the head token (also proved by ``close_queue.sby``),
the record length against the record rule and the decision against the
compare it replaces.

=========================== ======= ======= ======= ======= ==========
Run (``make synth``,        Netlist Failing Worst   Cells   Area
two threads)                WNS     ends    start           um\ :sup:`2`
=========================== ======= ======= ======= ======= ==========
``cmr_top``, release 1.2    -81.2   132     close   783,582 119,277.6
                                            head
``cmr_top``, first form     +17.4   0       seq     782,965 119,255.0
``cmr_top``                 +42.2   0       node    784,073 119,449.0
``cmr_sched``, release 1.2  +184.6  0       port    40,941  5,862.9
``cmr_sched``               +134.9  0       port    41,350  5,874.7
``cmr_result``, release 1.2 +134.8  0       port    25,974  3,644.5
``cmr_result``              +181.9  0       port    26,709  3,776.0
=========================== ======= ======= ======= ======= ==========

In the first form the head candidates took the pushed token under the push
decision, and the worst path (+17.4 ps) ran from the sequencer's context
register ``cur_r`` through the push into both head multiplexers. The
candidates now take the sequencer's token whenever the queue would be empty
without a push, which the fill register decides alone, because the head is
read only while the queue holds a token. With that the whole instance meets
2.5 ns with +42.2 ps, its worst path in the SCL node unit (``round_r`` into
``next_pen_r``). No endpoint of the former path is among its 5,000 worst
except the result FIFO words, whose worst path (+331.5 ps) now starts at the
extract stage's job register. The worst scheduler endpoint is the close
queue's write from ``i_rst_n`` (+224.4 ps). The summary take's worst path in
the first form was +387.0 ps, from the decoded kind into the FIFO words.

Alone, the scheduler's worst path is still the deadline load from
``i_active`` into the deadline counters, logic the change did not touch, and
it moved from +184.6 to +134.9 ps between the two runs. The result unit's
worst paths are now from its input ports into ``o_ctx_free``, and from the
decoded kind into the FIFO words (+184.7 ps), against +134.8 ps from the
token's kind before. The result unit grows by 131 um\ :sup:`2` and the
instance by 171 um\ :sup:`2` (491 cells), mostly the second head candidate
and the decoded fields.

Both builds
~~~~~~~~~~~

The base-station build (``UCI_EN`` = 1) adds the UCI logic of the register
file, scheduler, rate recovery, code constructor, SCL core and result unit,
and 24 ``fakeram_512x8`` macros. We synthesized the whole instance in both
builds with ``make synth`` and ``make synth SYNTH_PARAMS=UCI_EN=1``, two
threads each (``SYNTH_THREADS=2``), with the two builds running side by side
on a shared machine. Slacks are in ps and areas in um\ :sup:`2` with the
macros included:

======================== ======= ======= ======== ===== ======= ======= =========
Run                      Netlist Failing Estimate Speed Cells   Area    Registers
                         WNS     ends    slack    spare
======================== ======= ======= ======== ===== ======= ======= =========
Phone, as integrated     -0.2    1       48       624   783,622 119,529 94,213
Base station, as         +34.8   0       14       624   833,612 130,549 103,101
integrated
Phone, prefix subtract   +9.3    0       8        624   785,696 119,592 94,213
Base station, prefix     +82.9   0       7        620   834,418 130,516 103,102
subtract
======================== ======= ======= ======== ===== ======= ======= =========

The phone build has 90 macros (13,587 um\ :sup:`2`) and the base-station
build 114 (17,715 um\ :sup:`2`). The runs on the RTL as integrated took 1,082
and 1,144 s wall and 353 and 387 s CPU.

On the RTL as integrated the phone build missed 2.5 ns by 0.166 ps at one
endpoint, and the base-station build met it with +34.8 ps. In both the worst
ten endpoints are all in the path sorter's second stage, from the compare
matrix (``s1_ahead_r``) through the best-candidate select and the
normalization into ``surv_metric_r``. The next path of the phone build is the
APB read data (+42.2 ps), and that of the base-station build the LLR memory's
read stage (+123.1 ps). The sorter's RTL was the same in both runs, and its
gate path was not. In the phone build the low 12-bit subtraction of the
normalization was built as a ripple chain of eleven full adders, about 760 ps
behind the best select, which itself drives 32 and then 62 loads. In the
base-station build the time went into a chain of five gates behind the best
select, each driving 32 to 66 loads, about 1,070 ps in all.

We now build that subtraction with the sorter's own prefix adder, the one that
forms the candidate sums in stage 1. Both operands are zero-extended to the
sum width, so bit 12 of the sum is the carry out of the low part that the
saturation test reads. The result is the same for every input, and no
register or cycle is added. The sorter's unit tests pass in the simulator and
in Verilator, and the ``stage2`` and ``norm_full`` tasks of
``formal/sorter_select.sby`` pass on the changed RTL.

With the prefix subtraction both builds meet 2.5 ns. The phone build gives
+9.3 ps, and its worst path is now the SCL node unit's penalty select, from
``round_r`` into ``next_pen_r``, the path that was worst in release 1.2
(+42.2 ps there). The sorter's second stage follows at +49.8 ps, against
-0.2 ps before. The base-station build gives +82.9 ps, with its worst path in
the same penalty select from ``kind_r``, and the sorter's second stage has
moved to +201.3 ps. These runs took 1,741 and 1,797 s wall and 402 and 444 s
CPU. Note that the phone build's margin is thin. The penalty select went from
+42.2 ps in release 1.2 to +9.3 ps here, and a later run of the same RTL can
miss on it. The base-station run counts one
register more than before the change (103,102 against 103,101), although
the change adds none. We did not trace which register synthesis kept.

Best mark in stage 1
~~~~~~~~~~~~~~~~~~~~

On the RTL before this change the phone build of the instance (``make
synth``) missed 2.5 ns by 47.5 ps in the path sorter's second stage, from
``s1_compete_r`` through the best-candidate select and the normalization into
``surv_metric_r``, while the compare matrix ahead of it (``s1_ahead_r``) had
+208.5 ps. The second stage
found the best candidate itself, with a 31-input reduction of the registered
compare matrix per candidate, before it could select the best metric. In the
sorter alone that path then crossed the select, whose bits drove 65 and 66
loads, and a chain of three gates with 33 loads each, which the saturation
test's increment of the best metric's upper bits fits.

The first stage now finds the best candidate from its compare results before
they are registered, and registers it as a one-hot mark in two halves of 32
bits. Half 0 clears a candidate that one of candidates 0 to 15 goes ahead of,
half 1 one that one of 16 to 31 goes ahead of, and the second stage selects
the best metric with the AND of the halves. The saturation test compares the
best metric's upper bits with each candidate's upper bits minus one, which
come from a register, instead of adding one to the best's. The outputs, the
two-cycle latency and the cycle behaviour are unchanged, and the sorter gains
64 registers. A first form with the mark as one word of 32 bits made the
reduction behind the compare the worst path of the base-station build
(+36.5 ps into ``s1_best_r``, built as a chain of seven gates), and the sorter
alone missed 2.5 ns by 1.3 ps on it. Splitting the mark halves the reduction
that stage 1 carries.

Netlist slacks in ps, each from one run (the sorter alone with ``make synth
TOP=cmr_path_sorter SYNTH_F=rtl/scl/scl.f``, the instance with ``make synth``,
one to three threads, which give the same netlist):

====================== ============== ============= ================= ==========
Run                    Into           Into          Into              Worst path
                       ``s1_ahead_r`` ``s1_best_r`` ``surv_metric_r``
====================== ============== ============= ================= ==========
Sorter alone, before   +12.6          --            +25.1             +12.6
Sorter alone, after    +138.3         +21.7         +562.8            +21.7
Phone, before          +208.5         --            -47.5             -84.5
Phone, after           +246.2         +27.6         +207.8            +27.6
Base station, before   +152.6         --            +201.2            -14.5
Base station, after    +269.8         +144.6        +353.0            +47.0
====================== ============== ============= ================= ==========

In the sorter alone the inputs arrive at 30% of the period, so its first stage
is its worst path before and after. Before the change the phone build's worst
path was the APB read data into ``u_regs.prdata_r`` (-84.5 ps), and the
base-station build's was in the rate recovery, from the scheduler's
``u_seq.next_r`` into ``u_rate_recovery.ypos_r`` (-14.5 ps), both outside the
sorter. After it the phone build meets 2.5 ns with its worst path into the mark
(+27.6 ps) and the read data next (+28.0 ps), so the phone build's margin now
sits in the sorter's first stage and is thin. The base-station build's worst
path runs from the controller's ``nodes_left_r`` into the LLR memory's
``flip_hi_r`` (+47.0 ps). The second stage gains 255 ps in the phone build and
152 ps in the base-station build. The mark path moves by about 110 ps between
the two forms of the mark, in opposite directions in the two builds. The
single-word mark gave +137.6 ps in the phone build and +36.5 ps in the
base-station build, and the halves gave +27.6 and +144.6 ps. The phone build
goes from 833,514 to 829,097 cells and from 125,303 to 125,051 um\ :sup:`2`,
and the base-station build from 877,296 to 878,563 cells and from 135,820 to
135,907 um\ :sup:`2`.

What was not run
----------------

This step stops at the netlist, so there are no extracted wires and no
propagated clock, and the slacks above are estimates. Hold is not analysed,
because synthesis does not time it, and only the slow corner is run. Layout,
both corners, the equivalence proof and the netlist simulation belong to
``make pnr`` and are described on the layout page, for both builds. No power
estimate was made.
