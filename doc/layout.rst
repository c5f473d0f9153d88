Layout
======

``make pnr`` is the release check of the physical design. It synthesizes a
block at the slow ASAP7 corner, places and routes it with the stock
OpenROAD-flow-scripts at 400 MHz, proves the routed netlist equal to the RTL,
runs the synthesized instance in the simulator and then reads the reports. It
is too long for the per-landing CI and runs on its own.

The layout starts from our own synthesis netlist, so the flow's synthesis step
never runs. One settings file (``syn/config.mk``) and the constraints that
synthesis reads (``syn/cmr_top.sdc``) serve the instance and every unit. The
commands of the synthesis tool, the router and the equivalence checker are in
``tools/`` (``pnr.mk`` and ``pnr.sh``), and ``tools/README.rst`` says which
tool runs each step.

Running it
----------

``FLOW_HOME`` must point at OpenROAD-flow-scripts, and ``PYTHON`` at a Python
with the packages of ``dv/requirements.txt``, because the netlist test writes
its vectors with the reference model. Then::

    make pnr

signs off both builds, one after the other, all from the same
``syn/config.mk`` and ``syn/cmr_top.sdc``. The phone build lays out the whole
instance and every unit alone and writes to ``build/pnr/``. The base-station
build lays out its whole instance and the units that take ``UCI_EN``
(``PNR_UCI_UNITS``: the scheduler, the result unit, rate recovery, the code
constructor, the register block, the SCL controller, the LLR memory and the
node unit) with ``UCI_EN`` = 1 and writes to ``build/pnr_UCI_EN1/``. The
other units have no ``UCI_EN`` and are the same in both builds, so the phone
build's runs stand for them. Its netlist tests are those of ``dv/gate_bs``,
which drive the base-station instance. Each build ends in its own check, and
``make pnr`` fails if either check finds a miss. One build alone is ``make
pnr PNR_BUILDS=phone`` or ``make pnr PNR_BUILDS=base_station``. Within a
build two blocks run at a time (``PNR_JOBS``), each with four threads. The
kinds of run sign off different things:

======================================== ================== ======================================
Block                                    Laid out           Equivalence
======================================== ================== ======================================
``cmr_top``                              whole              none, a timing layout
``cmr_top`` glue                         within the         synthesis netlist proved, with the
                                         instance only      eight units as black boxes
``cmr_sched``, ``cmr_result``,           alone              routed netlist proved against the
``cmr_rate_recovery``,                                      unit's RTL
``cmr_code_constructor``, ``cmr_regs``,
``cmr_softbit_buf``, ``cmr_screen``
``cmr_scl_ctrl``, ``cmr_scl_llr_mem``,   alone              routed netlist proved against the
``cmr_scl_psum``, ``cmr_scl_pe_array``,                     sub-unit's RTL
``cmr_scl_node``, ``cmr_path_sorter``,
``cmr_scl_info``, ``cmr_crc_tracker``
``cmr_scl_core`` glue                    within the         synthesis netlist proved, with the
                                         instance only      eight sub-units as black boxes
======================================== ================== ======================================

The whole instance is the timing sign-off of the paths between units: its
routed netlist meets timing, routes clean and is checked like any other, but
it is never counted as proved. Its netlist (about 480,000 cells) is too large
for the equivalence checker, which gave no answer within 3,000 s in three
runs. The requirements allow a block past 40,000 cells to be signed off unit
by unit, so the equivalence sign-off of the release is made on the units laid
out alone. The SCL core (about 227,000 cells) is taken one level further down,
by its sub-units, because the checker gave no answer on its synthesis netlist
either (see the results below). What the core adds between its sub-units
(job capture, the PE operand and result registers, path state and the result
record, about 15,000 cells) is proved on its synthesis netlist, with the
sub-units left as black boxes in both the netlist and the reference and
compared at their pins. The instance's own glue (the wires between its eight
units and the OR of their event lines) is proved in the same way, so every
line of the RTL is in some proof.

The blocks can be chosen with make variables:

======================== ========================================================
Variable                 Meaning
======================== ========================================================
``PNR_BUILDS``           builds that ``make pnr`` signs off (``phone
                         base_station``)
``PNR_TOPS``             blocks of ``make pnr-one``, by default
                         ``PNR_TIMING_TOPS`` and ``PNR_UNITS``
``PNR_TIMING_TOPS``      timing layouts without a proof (``cmr_top``)
``PNR_UNITS``            units laid out alone and proved, the SCL sub-units
                         (``PNR_SCL_UNITS``) among them
``PNR_UCI_UNITS``        units that the base-station build lays out
``PNR_GLUE``             glue proved on its synthesis netlist, ``cmr_top``
                         whenever the instance is in ``PNR_TOPS`` and
                         ``cmr_scl_core`` whenever an SCL sub-unit is
``PNR_JOBS``             blocks of one build laid out at a time (2)
``PNR_CORES``            threads of layout and of the proof (4)
``PNR_SYNTH_THREADS``    threads of synthesis (4)
``PNR_EQ_BUDGET_S``      wall-time budget of each proof in seconds (3,600)
``PNR_EQ_RESET_<top>``   the reset named to the checker for one block, as
                         ``NAME=LEVEL``
``PNR_GATE_TIMEOUT``     wall-time limit in seconds of the netlist tests'
                         vector writer and of each test (1,200)
``PNR_PARAMS``           top parameters as ``NAME=VALUE`` words, given to every
                         block of the run (``UCI_EN=1`` for the base-station
                         build, which then writes to ``build/pnr_UCI_EN1/``)
======================== ========================================================

One build with a list of its own is ``make pnr-one PNR_PARAMS=... PNR_TOPS=...``,
one unit alone ``make pnr-block-<top>``, a glue ``make pnr-glue-<top>``, and
``make pnr-gate`` and ``make pnr-check`` run the netlist tests and the
check. The check fails a block that left a step record in the build folder
but is not among those it reads, so a partial run is checked with the same
``PNR_TOPS``. A unit run gives every port of the unit the instance's port budgets,
which is stricter than the instance for paths that are internal there.

The phone build writes to ``build/pnr/`` and the base-station build to
``build/pnr_UCI_EN1/``, neither of which is committed. Each holds:

========================================== ====================================================
Folder or file                             Contents
========================================== ====================================================
``synth/<top>/``                           netlist, synthesis reports, the RTL reference and
                                           the inner stages of synthesis for the proof
``layout/``                                the flow's ``results``, ``reports`` and ``logs``
                                           folders, by platform and top
``layout/reports/.../signoff.rpt``         the sign-off figures that the check reads
``layout/reports/.../signoff_paths.rpt``   the worst endpoints and the worst path of each
                                           corner and check
``eq/<top>/``                              the proof of the routed netlist: job, log and
                                           ``result`` (exit status, hash of the netlist
                                           proved, compare points and the claim)
``synth/<top>_glue/``                      a glue's synthesis netlist with its units as
                                           boxes, its reports and its reference
``eq-synth/<top>_glue/``                   the proof of that netlist
``<top>_glue.times``                       the glue's steps
``tests/``                                 the logs of the netlist testbenches
``<top>.times``                            wall time and exit status of each step
``signoff.json``                           the figures of the last check
========================================== ====================================================

Settings
--------

========================= ====================== =============================================
Variable                  Value                  Reason
========================= ====================== =============================================
``SYNTH_NETLIST_FILES``   our synthesis netlist  the flow's own synthesis is skipped
``CORNER``, ``CORNERS``   ``WC``, ``WC BC``      repair at the slow corner, and timing at both
``WC_LIB_FILES``          cells and macros       the macros have one typical view, used at
``BC_LIB_FILES``                                 both corners
``ADDITIONAL_LEFS``/      every macro that the   a unit that uses fewer leaves the rest out
``ADDITIONAL_LIBS``       RAM wrappers can pick
``MACRO_PLACE_HALO``      2 2 um                 room for the macro power grid
``GDS_ALLOW_EMPTY``       ``fake.*``             the macros have no layout of their own
``CORE_UTILIZATION``      45 %                   room for the buffers of timing repair
``PLACE_DENSITY``         0.60                   the platform's value
``POST_FINAL_REPORT_TCL`` ``syn/signoff.tcl``    the figures that the check reads
========================= ====================== =============================================

Some units laid out alone get settings of their own, set in the same file by
``DESIGN_NAME``:

======================== ====================================== ==========================================
Unit                     Settings                               Reason
======================== ====================================== ==========================================
``cmr_result``           ``PLACE_PINS_ARGS`` with pins on       5,012 ports, more than every second
                         every track                            track of its die can take
``cmr_scl_pe_array``     the same                               1,601 ports on a die of about 44 um
``cmr_code_constructor`` pins on every track of M4 and M6       17,797 ports
                         (``IO_PLACER_H``) and of M5 and M7
                         (``IO_PLACER_V``)
``cmr_crc_tracker``      the same                               5,797 ports on a die of about 69 um,
                                                                more than every track of one layer pair
``cmr_sched``,           ``HOLD_SLACK_MARGIN`` 20 ps            a few registered outputs met hold at BC
``cmr_scl_node``,                                               after global route and missed it after
``cmr_scl_psum``,                                               detailed route, by up to 10 ps, and in
``cmr_scl_ctrl``,                                               release 1.2 the controller and the
``cmr_softbit_buf``                                             soft-bit buffer missed by 0.3 and 11.1 ps
``cmr_scl_ctrl``,        a hold repair after the clock tree     their registered outputs need more hold
``cmr_scl_info``,        without the buffer limit               buffers at BC than the flow's repair may
``cmr_regs``             (``syn/hold_repair.tcl``), and         add (a fifth of the instances)
                         ``CORE_UTILIZATION`` 25 % (controller)
                         or 35 % for room
``cmr_code_constructor`` ``CORE_UTILIZATION`` 30 % and          17,797 ports. At 45 % the router left a
                         ``HOLD_SLACK_MARGIN`` 50 ps            short between two pins, and at 30 % its
                                                                registered outputs lost more than 28 ps
                                                                of hold slack at BC in detailed routing
======================== ====================================== ==========================================

The hold settings were made under the first form of the port budgets (see
Constraints), which counted every port from the instance's insertion delay at
the slow corner, while a unit's own tree reaches its registers about 170 ps
sooner at the fast corner. Every output that comes straight from a register
then needed about that much delay before its port at BC. They stay in place,
and the runs below used them. Inside the instance most of these outputs never
reach a pin.

The port counts are those of the units alone. Their buses to the neighbours
are wide, and inside the instance they never reach pins.

The sign-off hook is written in OpenROAD commands. It times the routed design
with extracted wires at each corner, for setup and for hold, lists every port
that has a driver or a load inside but no path for its minimum or maximum
delay, lists apart the outputs that only a tie cell drives (a unit has a few
constant bits on its buses, which have no path to time), counts the cells, macros, fill and tap cells and their areas, looks for
signal nets without wires and checks the design rules of the final layout with
fill cells in place.

Constraints
-----------

The constraints are those of synthesis (see the synthesis page). Two points
concern layout.

The port delays count from virtual clocks with the period of ``i_clk`` and the
insertion delay of our own clock tree as source latency, 445 ps for the inputs
(``i_clk_inputs``) and 275 ps for the outputs (``i_clk_outputs``), except the
minimum input delays, which count from a register's clock pin (see Input hold
below). The blocks
around the instance hang on the same tree, so a neighbour's register launches
and captures about as late as ours. The flow propagates every
clock after the clock tree stage, and a propagated clock drops its network
latency, so the figure is set as a source latency, which stays. Before the
tree, ``i_clk`` carries 445 ps as ideal latency, so floorplan and placement
time input setup as the later stages do.

The first constraints timed the ports against ``i_clk`` itself. Once the tree
was built, our registers took the clock about 400 ps after its root while the
port delays still counted from the root. A minimum input delay of 0 then stood
for a neighbour that launches 400 ps ahead of our registers, which no neighbour
on the tree does, and hold repair buffered every input path. We measured both
constraints on one netlist of the instance (RTL of release 1.1), synthesized
under the first constraints by the script of ``make synth`` with four threads.
Each run took that netlist through the flow's ``cts`` target, started as the
layout step of ``make pnr`` starts the flow (our netlist and
``syn/cmr_top.sdc`` in place of the flow's synthesis) but stopped after the
clock tree stage, with four threads. The counts are read from the log of that
stage:

===================================== ==================== ====================
Figure after the clock tree stage     Ports on ``i_clk``   Ports on one
                                                           virtual clock of
                                                           445 ps
===================================== ==================== ====================
Endpoints with hold violations        4,223                78
before repair
Worst hold slack before repair (ps)   -376.8, at a soft-   -87.7, at
                                      bit input register   ``o_pready``
                                      (``hold_data_r[8]``)
Hold buffers inserted                 11,308               514
===================================== ==================== ====================

The clock tree stage of the first run reported a latency of 425.8 to
464.7 ps to the register and macro clock pins at the slow corner (WC), and
445 ps is the middle of that range. After repair that tree gives 398.8 to
464.7 ps at WC and 230.3 to 292.8 ps at the fast corner (BC), read with the
flow's timing of the placed design (rising edge). The second run placed the
cells a little differently, and its tree gives 447.1 to 502.8 ps at WC and
262.6 to 310.8 ps at BC, so the figure is about 30 ps short of it at WC. We
took the slow corner's figure for every port at first, because setup binds
there and repair works there. One figure cannot follow both corners, so at BC
an input's minimum delay counted from a launch about 170 ps later than that of
a neighbour on the tree, and an output's from a capture about as much later.
The hold check of the inputs at BC was thus loose by about 170 ps against such
a neighbour, and that of the outputs strict by as much, which is where the
remaining hold buffers went (the worst endpoint before repair was
``o_pready``). On routed wires the strict output check was not met: the
whole-instance layout of the final RTL missed hold at BC on 102 output ports,
and six units laid out alone missed it on their registered outputs (below).
The outputs therefore count from a second virtual clock with the fast
corner's figure, 275 ps (the middle of the 230 to 311 ps that the two runs
gave at BC), where their hold binds. Their setup check at WC is then strict by
about 170 ps and their hold check at WC loose by as much. The input hold check
at BC stayed loose by about 170 ps until the minimum input delays moved to a
register's clock pin.

A unit laid out alone gets the same figures for its maximum delays and its
outputs, which are what its neighbours in the instance see. The clock tree
stage grows a unit's tree toward the 445 ps of ``i_clk_inputs``. In the
routed register block and result unit (below) it reaches the registers 414 to
445 ps after the root at WC and 215 to 230 ps after it at BC (rising edge),
well short of 275 ps.

Input hold
~~~~~~~~~~

The minimum input delays count from the clock pin of one of our flip-flops
(``set_input_delay -reference_pin``), the first by name, which stands for a
neighbour's register on the same tree. RAM macros are left out of the choice,
because the tree need not reach their clock pins at the latency of the
flip-flops. After the clock tree stage the clock
is propagated, and the timer launches each input at that pin's latency at the
corner it is timing. Input hold at BC is then checked at the fast corner's own
latency of the tree and input hold at WC at the slow corner's. The maximum
input delays stay on ``i_clk_inputs``, so input setup is checked as before.
A block without flip-flops (the PE array) keeps its minimum input delays on
``i_clk_inputs``. Synthesis keeps them there too (see ``tools/README.rst``).

SDC has no latency per corner. The ``-min`` and ``-max`` values of
``set_clock_latency`` choose between the hold and the setup check, and each
corner makes both checks. A minimum source latency of 275 ps on
``i_clk_inputs`` would therefore launch the inputs at 275 ps in the hold check
at WC too, about 150 ps ahead of the tree there. Timed on the routed layouts
of the register block and the result unit (under the earlier constraints),
that form gives a hold slack at WC of -113.2 ps at 883 input endpoints and
-111.7 ps at 610, where the earlier constraints give +56.8 and +58.3 ps. Repair
would then add hold buffers at WC that no neighbour needs. The timer can also
run several modes, each with its own constraints, but the flow reads one
constraints file at each stage and writes it back after the stage, so a second
mode would not reach the later stages.

Two effects of the reference pin should be known. Before the tree the clock is
ideal, and a reference pin on an ideal clock carries the clock's source
latency but not its ideal latency, so the inputs launch at the root. The
floorplan and placement reports then show the inputs missing hold by about
the ideal latency (in the result unit -443.3 ps after floorplan and
-428.7 ps at 4,869 endpoints after detailed placement). Nothing before the
tree repairs hold, and both units placed to the same database, bit for bit,
under both forms. Second, in a unit laid out alone a path from an input
straight to an output launches at the unit's own tree (about 220 ps at BC) and
is captured at the 275 ps of ``i_clk_outputs``, about 55 ps stricter than a
neighbour on that tree would make it. These are the reset gating and a few
pass-through controls (``i_close`` to ``o_ctx_free`` in the result unit).
Inside the instance the tree at BC was measured at 230 to 311 ps, so there
the two figures are close.

The reset gating is a true single-cycle path. ``o_pready``, ``o_pslverr``,
``o_irq``, ``o_res_tvalid`` and ``o_sb_tready`` must be low in the first cycle
of a reset, so ``i_rst_n`` reaches them through one gate. The reset comes from
a synchronizer on our own clock and the outputs are sampled by neighbours on
it. The path keeps the port budgets (1,000 ps for the gate and its wires) and
gets no exception. It has a path group of its own (``reset_gating``) so that
the reports show it apart. There is no false path, multicycle path or clock
uncertainty.

Sign-off rules
--------------

``scripts/check_pnr.py`` reads the reports of every block and of the netlist
tests, prints one table and fails on any of these. A report, a line or a figure
that is missing or cannot be read is a failure too.

================================= ============================================
Check                             Rule
================================= ============================================
setup and hold, WC and BC         no endpoint with negative slack at either
                                  corner, counted at -0.0001 ps, and a worst
                                  slack of 0 or more
constraints                       the layout started from ``syn/cmr_top.sdc``
                                  and the netlist of the block's own
                                  synthesis (matched by SHA-256), and the
                                  final constraints of the flow have every
                                  clock at 2,500 ps, ``i_clk`` propagated, no
                                  exception (false or multicycle path, path
                                  delay, disabled arc, case analysis or clock
                                  groups) and a minimum and a maximum delay
                                  on every data port of the routed netlist
port delays                       every used port has a path for its minimum
                                  and its maximum delay
slew, capacitance, fan-out        no violation
routing                           every signal net with two or more pins has
                                  wires, and the router's own check of the
                                  wiring finds no open
design rules                      no violation after routing and none in the
                                  final layout
GDS                               the merged GDS exists
equivalence                       the routed netlist of every unit and
                                  sub-unit laid out alone, and the synthesis
                                  netlists of the two glues, are proved equal
                                  to their RTL: the checker exited with 0 on
                                  that very netlist (its SHA-256 is matched),
                                  against the reference written by the same
                                  synthesis, and its report says equivalent
                                  and compared every compare point and at
                                  least one output. A difference, no answer
                                  within the budget, a refused input or a
                                  stale proof all fail
netlist tests                     both pass, with no failed check or
                                  simulator error in their logs and no time-out,
                                  and neither log is older than the netlist
every step                        ran and exited with 0, and every block
                                  that ran in the build folder is checked
================================= ============================================

The whole instance is checked by every rule but equivalence. The check prints
that its routed netlist is not proved and that the equivalence sign-off is
unit by unit, and never counts it as proved.

A pass of the checker holds under the settings of our job, which it names in
its verdict and the check prints: mode ``replace`` (each power-up of the
netlist acts as some power-up of the RTL, rather than the two starting alike),
registers matched freely rather than one to one, the reference's clock and
reset logic not checked for its form, and the glitch and crossing guard as a
best effort. The design has one clock and a synchronous reset, so the last
two leave out little. The black boxes of the glue and the SRAM macros are
compared at their pins only, and their contents are covered by the unit
proofs and by simulation. A block whose proof needs the reset named gets
``PNR_EQ_RESET_<top>``, which the check also prints, and the results below say
where that was used.

Netlist tests
-------------

Both testbenches run the synthesized ``cmr_top`` with the platform's cell
models, without timing, in four states and from unknown values. No random
start state is given, so a register that reset does not set stays unknown.
``dv/gate/netlist_top`` is the instance testbench of ``dv/top`` on the netlist,
and ``make pnr`` runs its ``regs`` case (``PNR_GATE_TEST``). The case reads
the register map, commits a bank, decodes a slot and makes an access in the
first cycle after a reset. ``dv/gate/netlist_reset`` holds every input idle,
checks that the quiet outputs are low in each cycle of reset, before the first
clock edge too, and then checks for 64 cycles that ``o_pready``,
``o_pslverr``, ``o_sb_tready``, ``o_res_tvalid``, ``o_res_tlast`` and
``o_irq`` are known.

Results
-------

Release 1.3 with the SC pre-screen
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One plain ``make pnr`` on a clean clone of commit 6e2049e signed off both
builds, with the default settings (two blocks at a time, four threads each)
on the eight-core machine. A Verilator run of the instance suite with two jobs
shared the machine for the first 35 minutes. The phone build took 3,807 s and
the base-station build 3,748 s. Every block met every check of
``scripts/check_pnr.py``, and both netlist tests of each build passed.
Slacks are in ps at the worst endpoint, areas in um\ :sup:`2` without fill
and tap cells, and wall times in seconds. The phone build:

======================== ======== ======= ======== ======= ======= ====== ======= ====== === ======== ================== ===========================
Top                      WC setup WC hold BC setup BC hold Area    Util % Cells   Macros DRC Unrouted Equivalence        Wall synth / layout / proof
======================== ======== ======= ======== ======= ======= ====== ======= ====== === ======== ================== ===========================
``cmr_top``              393.5    37.9    668.8    13.8    134,345 42.6   927,683 90     0   0        not proved         286 / 2,186 / -
``cmr_sched``            451.4    41.0    654.4    6.7     6,571   49.8   49,346  0      0   0        proved             13 / 146 / 43
``cmr_result``           390.7    21.9    616.3    4.1     4,642   53.1   37,122  0      0   0        proved             14 / 509 / 23
``cmr_rate_recovery``    123.1    57.6    468.4    6.9     9,627   48.2   74,632  0      0   0        proved             14 / 235 / 41
``cmr_code_constructor`` 851.2    85.3    1,152.6  22.0    14,923  42.8   131,804 0      0   0        proved             25 / 265 / 34
``cmr_regs``             683.4    21.1    757.8    4.8     2,202   38.4   17,011  0      0   0        proved             4 / 125 / 9
``cmr_softbit_buf``      585.3    81.4    707.0    25.3    10,603  46.6   8,515   42     0   0        proved             3 / 109 / 3
``cmr_screen``           967.0    21.4    1,247.6  9.7     3,870   49.6   29,000  0      0   0        proved             8 / 125 / 16
``cmr_scl_ctrl``         340.7    43.6    595.1    15.0    181     39.5   1,626   0      0   0        proved             1 / 60 / 1
``cmr_scl_llr_mem``      180.2    10.2    503.8    5.8     10,739  49.0   48,095  48     0   0        proved             9 / 179 / 13
``cmr_scl_psum``         80.7     88.6    466.5    39.7    19,015  49.2   147,819 0      0   0        proved             28 / 383 / 222
``cmr_scl_pe_array``     67.2     279.3   458.2    223.1   1,002   51.6   10,533  0      0   0        proved             2 / 65 / 14
``cmr_scl_node``         180.5    51.4    508.8    19.8    41,115  49.9   327,853 0      0   0        proved             63 / 777 / 185
``cmr_path_sorter``      262.2    15.4    820.2    5.2     4,192   49.9   34,209  0      0   0        proved             9 / 114 / 29
``cmr_scl_info``         1,191.1  16.7    1,267.3  5.1     6,479   40.9   52,301  0      0   0        proved             10 / 199 / 29
``cmr_crc_tracker``      719.5    27.4    771.1    1.9     4,703   53.4   38,683  0      0   0        proved             7 / 136 / 12
``cmr_top`` glue         -        -       -        -       -       -      -       -      -   -        proved (synthesis) 2 / - / 2
``cmr_scl_core`` glue    -        -       -        -       -       -      -       -      -   -        proved (synthesis) 7 / - / 17
======================== ======== ======= ======== ======= ======= ====== ======= ====== === ======== ================== ===========================

The base-station build (the units that ``UCI_EN`` changes):

======================== ======== ======= ======== ======= ======= ====== ======= ====== === ======== ================== ===========================
Top                      WC setup WC hold BC setup BC hold Area    Util % Cells   Macros DRC Unrouted Equivalence        Wall synth / layout / proof
======================== ======== ======= ======== ======= ======= ====== ======= ====== === ======== ================== ===========================
``cmr_top``              337.4    41.9    576.3    8.2     146,610 42.8   993,803 114    0   0        not proved         251 / 2,653 / -
``cmr_sched``            406.0    34.1    647.5    7.3     9,864   49.4   73,109  0      0   0        proved             11 / 157 / 43
``cmr_result``           308.2    20.5    581.3    7.9     4,750   53.1   37,564  0      0   0        proved             11 / 396 / 26
``cmr_rate_recovery``    116.4    35.5    470.3    5.5     14,604  47.1   80,655  24     0   0        proved             19 / 288 / 54
``cmr_code_constructor`` 1,005.5  87.1    1,185.3  16.9    15,977  39.4   139,674 0      0   0        proved             38 / 296 / 50
``cmr_regs``             664.5    40.2    749.3    2.0     3,618   38.9   26,469  0      0   0        proved             5 / 152 / 12
``cmr_scl_ctrl``         340.5    44.6    595.3    15.1    182     39.5   1,651   0      0   0        proved             1 / 59 / 2
``cmr_scl_llr_mem``      205.9    17.6    519.9    6.8     10,694  48.7   47,411  48     0   0        proved             11 / 205 / 13
``cmr_scl_node``         140.3    62.3    491.4    22.7    41,691  50.3   333,605 0      0   0        proved             71 / 1,158 / 329
``cmr_top`` glue         -        -       -        -       -       -      -       -      -   -        proved (synthesis) 2 / - / 3
``cmr_scl_core`` glue    -        -       -        -       -       -      -       -      -   -        proved (synthesis) 13 / - / 22
======================== ======== ======= ======== ======= ======= ====== ======= ====== === ======== ================== ===========================

The tables were read from the reports of that run by the check after it
was mended to print its note on the whole instance, which it had left out.
Every routed netlist was proved with exit 0 and no reset named to the
checker. The pre-screen was laid out alone for the first time here, with pins
on every track (about 4,200 ports), and the glue of the instance for the first
time proved. Two settings changed for this run. The soft-bit buffer's hold
repair aims 50 ps further (it was 20 ps): with 20 ps it missed hold at BC by
6.3 ps on ``o_disc_drop`` and ``o_disc_open`` on this RTL, because the flow
repairs hold on wires estimated from the global routes, which put its tree at
BC 22 ps later than the extracted wires do (211.9 against 189.5 ps at the
register of ``o_disc_drop``). The stage databases before the final layout
are now deleted when a block's layout ends, because the run of both builds
filled the disk without it.

The runs of the earlier states follow.

Release 1.3 in development
~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below are of two states, both under the constraints with the
minimum input delays on a register's clock pin. The first runs are of the RTL
of commit 001894b in both builds. They were pinned to three CPUs of the
eight-core machine (``taskset -c 5-7``), which other jobs also used
(one-minute load average 8 to 65 when read), so their wall times are long and
say little about the flow. The whole instance ran with ``PNR_CORES=3`` and
``PNR_SYNTH_THREADS=3``. The units ran beside it, two or three at a time,
with one thread for the rows marked 1 and three threads for the rest.

The later runs (the second part of the base-station instance's layout and
the units under Later unit runs) are of the RTL of commit 8dc1910. It differs
from 001894b in the scheduler, whose two functions for the mother code length
became one, and in an assertion of rate recovery, and neither change reaches
the code constructor's logic or the SCL. The code constructor ran under
settings of its own, given with its runs. These runs used the
same three CPUs, which no other job used when read, with the flow's thread
settings at three in total across the runs in progress. Slacks are in ps at
the worst endpoint, areas in um\ :sup:`2` without fill and tap cells, and
wall times in seconds.

The whole instance of the base-station build (``make pnr-block-cmr_top
PNR_PARAMS=UCI_EN=1``) synthesized to 834,418 cells (130,516 um\ :sup:`2`,
103,102 registers, 114 macros) with a worst slack of +82.9 ps and no failing
endpoint, in 2,133 s. Its layout ran in two parts, as in release 1.2. The
first was stopped for want of time in detailed routing after 9,168 s, with
every stage up to global routing complete. The flow's own stage targets
(``do-5_2_route``, ``do-5_3_fillcell``, ``do-5_route``, ``do-5_route.sdc``,
``do-finish`` and ``do-gds``) then took it on from the globally routed design
in the same build folder, with the same settings and netlist, started as the
layout step starts the flow but with two threads (``NUM_CORES=2``). That
part took 1,819 s (``taskset -c 5-7``, beside the unit runs below). The
layout line of ``cmr_top.times`` was then set by hand to the sum, 10,987 s,
with exit status 0, because the first part had been stopped (exit 2) and no
step of the flow script resumes a layout. The flow's stage logs give:

=============================== ============ ==============
Stage                           Wall time    Peak memory
=============================== ============ ==============
Floorplan                       489 s        4.4 GB
Macro placement                 501 s        3.0 GB
Tap cells and power grid        85 s         1.4 GB
Global placement                2,321 s      7.7 GB
Placement repair                351 s        5.7 GB
Detailed placement              1,704 s      5.9 GB
Clock tree and its repair       2,530 s      10.2 GB
Global routing and its repair   786 s        10.1 GB
Detailed routing                794 s        12.8 GB
Fill cells and density fill     36 s         6.0 GB
Final report and sign-off hook  678 s        10.8 GB
GDS merge                       229 s        5.9 GB
=============================== ============ ==============

The detailed routing row is that of the second part. The first part had
spent 170 s in that stage (9.5 GB) when it was stopped.

The routed instance meets every timing, routing and design rule check that
``scripts/check_pnr.py`` makes of a timing layout, and has no proof. Hold repair found 77 endpoints after the clock tree (171 buffers) and
24 after global routing (912 buffers).

==================================== ====================================
Figure                               Base-station build
==================================== ====================================
WC setup / hold                      462.0 / 49.9
BC setup / hold                      674.5 / 4.7
Failing endpoints, every corner      0
Slew, capacitance, fan-out faults    0
Router DRC violations                0
Design rule faults, final layout     0
Unrouted nets                        0
Cells after layout (without fill)    934,617
Macros                               114
Cell / macro area                    121,099 / 18,948
Core area / utilization              329,065 / 42.6 %
Synthesis / layout wall time (s)     2,133 / 10,987
==================================== ====================================

The worst setup path at WC ends in the partial sums (``u_scl_core.u_psum.ps_r``),
about 11 ps ahead of the node unit's penalty select (``next_pen_r``,
+472.9 ps).
The worst hold endpoint at BC is an address pin of a staging RAM tile in
rate recovery. The 19 input bits that nothing reads (``i_pprot`` and bits 6
and 7 of each soft-bit lane) are listed as unused, as in the phone build. The
netlist was synthesized from the RTL of commit 001894b. The two RTL commits
after it fold the scheduler's two mother-code-length functions into one and
add an assertion to rate recovery, and the instance was not laid out again
after them.

The units of the base-station build are the blocks whose RTL takes
``UCI_EN`` (``make pnr-block-<top> PNR_PARAMS=UCI_EN=1``, and ``make
pnr-glue-cmr_scl_core PNR_PARAMS=UCI_EN=1`` for the glue):

======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== ============================ =======
Top                      WC setup WC hold BC setup BC hold Area   Util % Cells   Macros DRC Unrouted Equivalence        Wall synth / layout / proof  Threads
======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== ============================ =======
``cmr_sched``            497.6    33.0    685.1    7.8     9,875  49.2   73,842  0      0   0        proved             192 / 3,531 / 679            1
``cmr_result``           415.7    19.9    630.4    6.4     4,655  53.5   37,120  0      0   0        proved             41 / 2,527 / 294             3
``cmr_rate_recovery``    186.3    37.7    510.0    5.7     11,843 46.4   54,297  24     0   0        proved             83 / 576 / 126               3
``cmr_regs``             627.7    18.1    726.5    5.1     3,593  39.2   26,440  0      0   0        proved             42 / 1,404 / 133             3
``cmr_scl_ctrl``         337.7    48.7    594.2    14.4    193    42.0   1,778   0      0   0        proved             2 / 278 / 12                 1
``cmr_scl_core`` glue    -        -       -        -       -      -      -       -      -   -        proved (synthesis) 91 / - / 165                 3
======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== ============================ =======

The units of the phone build are those whose RTL changed since release 1.2,
which is every unit but the soft-bit buffer (``make pnr-block-<top>`` and
``make pnr-glue-cmr_scl_core``):

======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== ============================ =======
Top                      WC setup WC hold BC setup BC hold Area   Util % Cells   Macros DRC Unrouted Equivalence        Wall synth / layout / proof  Threads
======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== ============================ =======
``cmr_sched``            480.6    38.0    660.4    7.5     6,463  49.4   48,660  0      0   0        proved             105 / 2,218 / 257            1
``cmr_result``           368.5    17.2    609.4    5.1     4,536  53.3   35,947  0      0   0        proved             37 / 2,446 / 318             3
``cmr_regs``             662.8    24.3    748.6    9.7     2,149  38.3   16,683  0      0   0        proved             31 / 873 / 72                3
``cmr_scl_ctrl``         343.2    45.7    595.4    15.8    177    39.5   1,606   0      0   0        proved             7 / 402 / 12                 1
``cmr_scl_pe_array``     67.2     279.3   458.2    223.1   1,002  51.6   10,533  0      0   0        proved             21 / 630 / 147               3
``cmr_path_sorter``      322.2    30.9    848.9    6.1     3,979  49.4   32,281  0      0   0        proved             89 / 525 / 92                3
``cmr_crc_tracker``      719.5    27.4    771.1    1.9     4,703  53.4   38,683  0      0   0        proved             17 / 373 / 29                3
``cmr_rate_recovery``    148.1    38.6    493.2    9.2     6,862  47.4   48,231  0      0   0        proved             26 / 496 / 47                3
``cmr_scl_core`` glue    -        -       -        -       -      -      -       -      -   -        proved (synthesis) 69 / - / 168                 3
======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== ============================ =======

Every routed netlist of the tables was proved in its place with exit 0, and no
reset was named to the checker. The glue compared 15,436 points in each build
(3,190 outputs and 12,246 pins of the eight boxes). The phone build's PE
array, whose RTL is that of release 1.2, gave the figures of release 1.2
exactly. The scheduler of the phone build leaves the 1,216 bits of
``i_active_uci`` unread, and the check lists them as unused rather than
untimed.

The glue's first proof in this state was refused (exit 3), because the core
now passes ``UCI_EN`` to three sub-units and the synthesis netlist sets it on
those box instances, while the reference declares the boxes without
parameters. The flow now checks each such parameter against the build and
takes it off before the proof (see ``tools/README.rst``), and both rows of the
glue are from that form. The proof does not see the parameters, so that each
box is the sub-unit of its own build rests on that check and on the sub-unit's
own run.

Later unit runs
^^^^^^^^^^^^^^^

The units below were left over from the first runs. Each was started as
``make pnr-block-<top>`` (with ``PNR_PARAMS=UCI_EN=1`` in the base-station
build) with ``PNR_CORES=1`` and ``PNR_SYNTH_THREADS=1``, one to three at a
time. The node unit of the base-station build is the one exception. It kept
the synthesis netlist and reference of its first attempt, made from the RTL
of 001894b (its SCL files are those of 8dc1910, and the package's one change
is a function that the node unit does not call), and only its layout and
proof steps ran, through the flow script with the same settings
(``tools/pnr.sh cmr_scl_node rtl/scl/scl.f layout equivalence``, one thread).

======================== ============= ======== ======= ======== ======= ====== ====== ======= ====== === ======== =========== =========================== ====================
Top                      Build         WC setup WC hold BC setup BC hold Area   Util % Cells   Macros DRC Unrouted Equivalence Wall synth / layout / proof Settings
======================== ============= ======== ======= ======== ======= ====== ====== ======= ====== === ======== =========== =========================== ====================
``cmr_code_constructor`` base-station  995.0    10.4    1,181.1  -6.7    13,911 34.3   112,941 0      0   0        proved      50 / 561 / 104              30 %
``cmr_code_constructor`` base-station  989.0    75.5    1,184.8  12.5    16,058 39.6   139,633 0      0   0        proved      40 / 691 / 100              30 %, margin 50 ps
``cmr_scl_llr_mem``      base-station  205.9    17.6    519.9    6.8     10,694 48.7   47,411  48     0   0        proved      17 / 485 / 39               -
``cmr_scl_node``         base-station  140.3    62.3    491.4    22.7    41,691 50.3   333,605 0      0   0        proved      1,411 / 3,407 / 844         -
``cmr_code_constructor`` phone         1,185.8  41.6    1,268.8  -8.4    12,122 34.9   98,558  0      0   0        proved      45 / 482 / 65               30 %, margin 20 ps
``cmr_code_constructor`` phone         1,172.0  95.4    1,258.8  14.6    14,266 41.0   124,167 0      0   0        proved      48 / 574 / 71               30 %, margin 50 ps
``cmr_scl_llr_mem``      phone         180.2    10.2    503.8    5.8     10,739 49.0   48,095  48     0   0        proved      15 / 437 / 35               -
``cmr_scl_info``         phone         1,191.1  16.7    1,267.3  5.1     6,479  40.9   52,301  0      0   0        proved      17 / 638 / 63               -
``cmr_scl_node``         phone         180.5    51.4    508.8    19.8    41,115 49.9   327,853 0      0   0        proved      172 / 3,189 / 841           -
``cmr_scl_psum``         phone         80.7     88.6    466.5    39.7    19,015 49.2   147,819 0      0   0        proved      73 / 1,266 / 470            -
======================== ============= ======== ======= ======== ======= ====== ====== ======= ====== === ======== =========== =========================== ====================

The Settings column gives the code constructor's own settings of each run
(``CORE_UTILIZATION`` and ``HOLD_SLACK_MARGIN``), and a dash the settings of
the tables above.

A full disk stopped both node units near the end of their layout, the
base-station build's when the fill cells were written after detailed routing
(3,407 s in all, of which 448 s after the stop) and the phone build's in the
GDS merge (3,189 s, of which 400 s after it). Each was taken on with the
flow's own stage targets from its last complete result (``do-5_3_fillcell``,
``do-5_route``, ``do-5_route.sdc``, ``do-finish`` and ``do-gds`` in the
base-station build, ``do-finish`` and ``do-gds`` in the phone build, one
thread), and its layout record set by hand to the sum with exit status 0,
as for the whole instance. The proof step then ran on each routed netlist
through the flow script. The first attempt at the base-station node unit,
with the first runs, had been stopped in the clock tree stage after 7,710 s
of layout at one thread.

``make pnr-check PNR_PARAMS=UCI_EN=1`` with the blocks of the base-station
build (``PNR_TOPS`` as in Running it) read the whole instance, the eight
units, the glue and both netlist tests, and met every sign-off check. Its
rows are those of the first runs for the scheduler, the result unit, rate
recovery, the register block, the SCL controller and the glue, and those of
the later runs for the rest. ``scripts/check_pnr.py`` over the thirteen
units and the glue of the phone build (``--top`` for each, ``--glue
cmr_scl_core``, without the instance or the netlist tests) met every check
as well. The phone build's soft-bit buffer keeps its release 1.2 run.

Every routed netlist of the table was proved in its place with exit 0, and
no reset was named to the checker. The LLR memory compared 6,112 points in
each build (1,024 outputs and 5,088 pins of its 48 macros), the code
constructor 17,096 outputs, the node unit 1,588, the partial sums 64 and the
information bits 3,231.

The code constructor now has 17,797 ports in both builds, a fifth more than
the 14,633 of release 1.2, when it routed at 45 %. Its first attempt in the
base-station build (``CORE_UTILIZATION`` 45 %, a die of 168.6 um, three
threads, with the first runs) left one short after detailed routing, on M7
between the outputs ``o_crc_col[4567]`` and ``o_flip[494]``, near
(122.3, 168.3) um on the top edge, where 3,745 pins sit on M5 and M7. The
flow's final report stopped on it, so that attempt has no timing
figures and no proof. Its synthesis took 80 s and its layout 696 s. The
second attempt gave the unit 30 % (a die of 205.5 um), which routed with no
violation and was proved, but missed hold at BC by 6.7 ps on 2,209
registered outputs (total -5,615.1 ps). The phone build's first run, at 30 %
and with a hold margin of 20 ps, missed it by 8.4 ps on 4,943 outputs (total
-13,184.9 ps), although repair after global routing had found only 6
endpoints under that margin. Detailed routing therefore took more than 28 ps
off the hold slack of these outputs at BC, where each is a register, an
inverter and an output buffer launched by the unit's own tree (about 200 to
225 ps at BC) against the 275 ps of ``i_clk_outputs``. ``syn/config.mk`` now
gives the code constructor 30 % and a hold margin of 50 ps, under which both
builds met every check (third attempt in the base-station build, second in
the phone build). The margin costs hold buffers. Repair added 23,468 after
the clock tree and 3,300 after global routing in the base-station build,
and 20,411 and 5,500 in the phone build, against 298 and 4 in the phone
build's run with 20 ps. The unit grew from 112,941 to 139,633 cells
(13,911 to 16,058 um\ :sup:`2`) in the base-station build and from 98,558
to 124,167 cells (12,122 to 14,266 um\ :sup:`2`) in the phone build. Inside
the instance these outputs never reach pins, and the instance's own layout
has none of these buffers.

The register block of the base-station build and the PE array of the phone
build ended with make exit 2 after their last step, because the flow script
was replaced while they ran and the shell read on into the new file. Every
step of both had exited with 0, and their ``.times`` records say so.

The netlist tests of the base-station build (``make pnr-gate
PNR_PARAMS=UCI_EN=1``, on the synthesis netlist of the whole instance above)
passed with the first runs: ``netlist_top/regs`` in 83.7 s and
``netlist_reset/reset_from_x`` in 20.4 s. They were run again on the same
netlist after the instance testbench gained the UCI phase cover module. The
first of these runs stopped when the vector writer, which writes every case
of the suite and not only ``regs``, passed the runner's wall limit of 1,200 s
on two CPUs shared with other jobs. The second did not build, because the
file list of ``dv/gate_bs/netlist_top`` lacked the cover module that
``tb_top`` now instantiates, which the phone build's list already held. With
the module in the list and ``PNR_GATE_TIMEOUT=3600`` both tests passed:
``netlist_top/regs`` in 329.6 s (99.0 s of CPU time, and 230 s for the
vector writer) and ``netlist_reset/reset_from_x`` in 31.3 s (10.5 s). The
instance testbench found no core result in the netlist to bind its decode
tap to and checked the DCI records as on the phone build's netlist.

The phone build's whole instance and its netlist tests then ran as one
``make pnr PNR_TOPS=cmr_top PNR_CORES=5 PNR_SYNTH_THREADS=8
PNR_GATE_TIMEOUT=3600`` on commit fc25df7, in 54 minutes of wall time on the
eight-core machine, which also ran the mutant table and simulations (load 7 to
40). No step was stopped or taken on by hand. Synthesis took 166 s and the
layout 2,847 s. The routed instance has 881,263 cells and 90 macros (128,901
um\ :sup:`2`, 42.7 % utilization), every net routed and no router DRC
violation. Its worst slacks are +428.2 ps setup and +48.2 ps hold at WC and
+695.2 ps setup and +8.5 ps hold at BC. Hold repair inserted 34 buffers after
the clock tree. Both netlist tests passed on its synthesis netlist:
``netlist_top/regs`` in 63.0 s and ``netlist_reset/reset_from_x`` in 5.9 s.
``make pnr-check`` of that run read every timing, routing and design rule
figure of the instance and both netlist tests as met, and failed on one rule
only, that no block of the run was proved, because the run held the timing
layout alone. The equivalence of the phone build rests on the unit runs
above.

Whole instance
~~~~~~~~~~~~~~

``cmr_top`` is laid out whole as the timing layout of the paths between the
units. Its routed netlist is not proved, and the equivalence sign-off is made
unit by unit. The SCL core, about 227,000 of the instance's cells in release
1.1 and most of the growth to release 1.2, is laid out as part of it. Slacks are in ps at the worst endpoint, areas in
um\ :sup:`2` without fill and tap cells.

==================================== ================= ================= ================= ================= =================
Figure                               First run         Release 1.0       1.1 as landed     1.1 final         Release 1.2
==================================== ================= ================= ================= ================= =================
WC setup / hold                      179.5 / 49.3      113.7 / 52.8      235.3 / 44.6      577.1 / 24.4      354.9 / 53.6
BC setup / hold                      637.4 / 8.0       609.6 / 12.1      671.1 / 12.8      723.1 / 6.6       625.9 / 11.7
Failing endpoints, every corner      0                 0                 0                 0                 0
Slew, capacitance, fan-out faults    0                 0                 0                 0                 0
Router DRC violations                0                 0                 0                 0                 0
Unrouted nets                        0                 0                 0                 0                 0
Cells after layout (without fill)    461,265           462,594           483,054           468,424           883,377
Macros                               66                66                66                66                90
Cell / macro area                    60,653 / 12,283   60,851 / 12,283   63,433 / 12,283   62,202 / 12,283   114,049 / 14,734
Core area / utilization              152,133 / 47.9 %  152,301 / 48.0 %  157,573 / 48.1 %  177,091 / 42.1 %  300,828 / 42.8 %
Target utilization, macro halo       45 %, 2 um        45 %, 2 um        45 %, 2 um        40 %, 4 um        40 %, 4 um
Port budgets counted from            ``i_clk``         ``i_clk``         ``i_clk``         two virtual       two virtual
                                                                                           clocks            clocks
Hold buffers, clock tree stage /     not read          not read          11,012 / not read 39 / 3,454        412 / 5,353
after global route
Synthesis / layout wall time (s)     455 / 1,534       323 / 1,464       432 / 2,401       183 / 970         1,560 / 4,971
Equivalence                          no answer in      no answer after   no answer in      not run (timing   not run (timing
                                     3,000 s           2,778 s           3,000 s           layout)           layout)
==================================== ================= ================= ================= ================= =================

The column Release 1.2 is the RTL with 16 path slots as it landed (commit
f6f1f5d), under the same settings and constraints, in ``make
pnr-block-cmr_top`` with ``PNR_CORES=4`` and ``PNR_SYNTH_THREADS=4``, on a
machine that ran the unit layouts, simulation runs and proofs beside it (load
24 to 49 on 8 cores when read). Its synthesis netlist has 783,582 cells
(119,278 um\ :sup:`2`) and a worst slack of -81.2 ps on 132 endpoints, all of
them paths from the scheduler's close-queue head into the result FIFO, the
queue's own head and the summary beat counts. Layout repair closed them, and
the routed instance meets every setup and hold check at both corners. The
path has since been shortened in the RTL (see the synthesis page), and the
instance was not laid out again after that change. The layout step ran in two parts. The kernel stopped
the clock tree stage for want of memory after 2,954 s (the stage had reached
10.4 GB beside the other jobs), with floorplan and placement complete. The
flow was then taken on from the placed design with its own stage targets
(``do-cts``, ``do-route``, ``do-finish`` and ``do-gds``) and the same
settings, which took 2,017 s, and the wall time in the table is the sum. The
macro count rose from 66 to 90 with the 16-bank LLR RAMs.

The column 1.1 final is the final RTL of release 1.1 (the read wait state of the
register file and the restructured expansion stage 2) under the constraints
with two virtual clocks (445 ps for the inputs, 275 ps for the outputs), laid
out with ``tools/pnr.sh`` steps synth and layout, six threads each, on a
machine that ran two unit layouts beside it (load 8 to 12), at 40 %
utilization with 4 um macro halos. Its synthesis step runs the script of
``make synth``, and its netlist figures are those on the synthesis page. It
routed with no violation and no unrouted net, and ``scripts/check_pnr.py``
with ``--timing-top cmr_top --gate`` read every timing, routing and design
rule figure of the column as met. Hold repair found 8 endpoints after the
clock tree (39 buffers) and 108 after global routing (3,454 buffers), against
11,012 buffers after the clock tree in the release 1.1 run with the ports on
``i_clk``.

Two earlier layouts of the final RTL led to these settings. The first, with
the settings of the units (45 %, 2 um halos) and one virtual clock of 445 ps
for every port, stopped in global routing: 2,004 nets had to cross a channel
of 14 um between soft-bit bank macros (``u_softbit_buf.g_bank[0]`` and
``g_bank[1]`` tiles, near (350, 320) um), where the router counted 1,538
tracks. ``syn/config.mk`` now gives the instance 40 % and 4 um halos. The
second, with those settings and still one clock for every port (248 s
synthesis, 1,855 s layout), routed clean and met setup (WC +572.4 ps, BC
+812.0 ps) and hold at WC (+53.6 ps), but missed hold at BC on 102 output
ports (``o_pready`` -52.0 ps, ``o_pslverr`` -41.4 ps, ``o_res_tvalid``
-36.9 ps and the rest down to a total of -1,310.8 ps), with 469,043 cells.
Every register-to-register path and every input met hold at BC there (worst
+7.9 ps). Its clock tree reached the registers 482.5 to 517.2 ps after the
root at WC, and repair after global routing had closed the outputs on
estimated wires (+8.9 ps) before the routed wires took that back. The cause
was the constraints, which captured the outputs at the slow corner's latency
at BC too, and the outputs now count from a clock of their own (see
Constraints).

The first run took the RTL before the scheduler's stop ahead of the deadline,
the release 1.0 run the RTL of that release, and the release 1.1 run the RTL
with the broadcast channel path as it landed, in ``make pnr`` with its proof step (``PNR_CORES=4``, ``PNR_SYNTH_THREADS=4``,
``PNR_EQ_BUDGET_S=3000``, on a machine shared with CI and simulation runs,
which is why its layout took longer). In the release 1.1 run the equivalence
checker again ended at its budget, this time before it had compared any point
(its report lists 102 outputs and 8,592 macro pins to compare).
The release 1.0 paragraphs below describe the release 1.0 run. The layout steps of the sign-off
run took, in seconds: floorplan 48, placement 383, clock tree 222, global route
111, detailed route 196, fill 15, GDS merge 146 and the final report 220.
Detailed routing ended with no violation in both runs, where the 22
``fakeregfile_128x64`` tiles of the old soft-bit banks had left 2,868. The
hold repair after the clock tree of the sign-off run found 4,868 endpoints
with hold violations, the worst (-414 ps) at the soft-bit input, whose
registers take ``i_sb_tdata`` straight from the ports with a minimum input
delay of 0 against a propagated clock. It inserted 11,012 hold buffers. An
earlier run on a development state of the RTL (before the sorter change) had
also routed with no violation and met timing at both corners, and it was
stopped before its proof. Nineteen input bits are read by nothing (``i_pprot`` and bits 6 and 7 of each soft-bit lane),
so the check lists them as unused rather than untimed.

Neither run has a proof of the routed netlist. The equivalence checker ran
with the synthesis stages as hints, six threads and a budget of 3,000 s. In the
first run it ended at the budget with 68 of 8,694 compare points undecided.
The eight that its report names are bits of the node unit's rank registers
(``u_scl_core.u_node.rank_r``). In the
sign-off run it ended after 2,778 s without relating the registers of the two
netlists, and it asked for the reset to be named so that a candidate state
that the RTL cannot reach is left out. The job of ``make pnr`` names no reset,
like the unit runs whose proofs passed. A further run with the reset named
(``i_rst_n`` low for one cycle) was started on the same netlist, and the
known-issues page gives its outcome. The check of ``make pnr`` then failed on the
equivalence step alone. Since then the instance is a timing layout without a
proof step, and the proofs are made on the units laid out alone.

Netlist tests
~~~~~~~~~~~~~

Both testbenches ran on the synthesized instance in ``make pnr``, in the
release 1.0 and the release 1.1 runs, with ``make pnr-gate`` on the
synthesis netlist of the final RTL of release 1.1 under the two virtual clocks,
and with ``make pnr-gate`` on the synthesis netlist of release 1.2 (the netlist
of the Release 1.2 column of the whole-instance table), where
``scripts/check_pnr.py`` then read every block of the release 1.2 runs and met
every sign-off check:

===================================== =============== =============== =============== ===============
Test                                  Release 1.0     1.1 as landed   1.1 final       Release 1.2
===================================== =============== =============== =============== ===============
``netlist_reset/reset_from_x``        passed (1.5 s)  passed (1.6 s)  passed (2.6 s)  passed (5.2 s)
``netlist_top/regs``                  passed (23.3 s) passed (36.3 s) passed (19.8 s) passed (62.0 s)
===================================== =============== =============== =============== ===============

The instance testbench reads the decoded codeword through a tap bound to the
result unit, which the netlist does not have, so on the netlist it checks each
DCI record only against what the record allows, what was sent and the model,
and the log says so.

Units laid out alone, release 1.2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence sign-off of release 1.2 rests on the runs below, one for each
unit and SCL sub-unit laid out alone and one for the SCL glue, each started as
``make pnr-block-<top>`` (``make pnr-glue-cmr_scl_core`` for the glue) with
``PNR_CORES=1``, ``PNR_SYNTH_THREADS=1`` and the default proof budget of
3,600 s, on the RTL with 16 path slots as it landed (commit f6f1f5d) unless the
Commit column says otherwise. The runs
went two to four at a time beside the whole-instance layout, simulation runs
and proofs (load 24 to 49 on 8 cores when read), which is why the wall times
are long. Slacks are in ps at the worst endpoint, areas in
um\ :sup:`2` without fill and tap cells, and wall times in seconds.

======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== =========================== =======
Top                      WC setup WC hold BC setup BC hold Area   Util % Cells   Macros DRC Unrouted Equivalence        Wall synth / layout / proof Commit
======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== =========================== =======
``cmr_sched``            518.3    45.0    697.6    5.8     6,431  49.4   48,243  0      0   0        proved             12 / 200 / 73               f8f3713
``cmr_result``           347.1    58.3    601.0    5.1     4,476  53.6   35,605  0      0   0        proved             9 / 348 / 19                34e01d2
``cmr_rate_recovery``    168.8    77.2    494.3    3.0     6,778  47.1   47,409  0      0   0        proved             27 / 549 / 94               f6f1f5d
``cmr_code_constructor`` 936.2    50.1    1,151.5  4.5     12,040 52.4   97,549  0      0   0        proved             33 / 568 / 65               f6f1f5d
``cmr_regs``             707.2    56.8    768.6    5.8     2,104  39.3   15,490  0      0   0        proved             208 / 1027 / 20             f6f1f5d
``cmr_softbit_buf``      651.8    67.0    741.3    3.6     10,561 46.5   7,963   42     0   0        proved             2 / 89 / 4                  6545dc4
``cmr_scl_ctrl``         290.0    38.8    569.4    14.1    137    35.8   1,216   0      0   0        proved             1 / 68 / 3                  c2ea80d
``cmr_scl_llr_mem``      165.6    56.7    494.9    4.4     10,680 48.7   47,395  48     0   0        proved             26 / 696 / 32               f6f1f5d
``cmr_scl_psum``         107.5    90.5    465.1    41.9    19,180 49.8   149,740 0      0   0        proved             459 / 3311 / 721            f6f1f5d
``cmr_scl_pe_array``     67.2     279.3   458.2    223.1   1,002  51.6   10,533  0      0   0        proved             4 / 105 / 19                f6f1f5d
``cmr_scl_node``         181.5    70.6    519.4    26.3    41,074 49.5   328,624 0      0   0        proved             2020 / 3307 / 499           f6f1f5d
``cmr_path_sorter``      333.3    79.8    843.7    4.0     3,851  49.8   30,207  0      0   0        proved             9 / 205 / 31                f6f1f5d
``cmr_scl_info``         1,186.3  29.1    1,258.8  8.4     6,480  40.7   52,518  0      0   0        proved             843 / 870 / 76              f6f1f5d
``cmr_crc_tracker``      715.3    51.0    770.6    21.4    4,731  53.7   39,036  0      0   0        proved             9 / 218 / 25                f6f1f5d
``cmr_scl_core`` glue    -        -       -        -       -      -      -       -      -   -        proved (synthesis) 8 / - / 29                  f6f1f5d
======================== ======== ======= ======== ======= ====== ====== ======= ====== === ======== ================== =========================== =======

Every routed netlist was proved in its place with exit 0, and no reset was
named to the checker. The node unit, now the largest at 328,624 cells, was
proved in 499 s, and the partial sums (149,740 cells) in 721 s. Every unit and
the glue met every check of ``scripts/check_pnr.py``.

The scheduler and the result unit were laid out and proved again on the RTL
in which the result unit's close-ready decision comes from registers (commit
f8f3713, see the synthesis page), and their rows give those runs. At f6f1f5d
they had met every check as well (BC hold +6.2 and +2.1 ps). The result unit
ran once more at 34e01d2, where its payload beat count calls the package
function instead of a copy of it, with four threads on an idle machine, and
gave the same figures as at f8f3713.

Two units were run a second time for hold. At f6f1f5d the SCL controller missed hold at
BC by 0.3 ps and the soft-bit buffer by 11.1 ps, each on one registered
output, for the reason given under Settings. ``syn/config.mk`` now gives both
the hold margin of 20 ps (commits c2ea80d and 6545dc4, which change only that
file), and both met on the second run (+14.1 and +3.6 ps). The code
constructor, which missed hold at BC in release 1.1, met it here with +4.5 ps
at the same settings.

Input hold at each corner's tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The minimum input delays were moved from ``i_clk_inputs`` to a register's
clock pin (see Constraints) after the release 1.2 runs. The register block
and the result unit were laid out under both forms with ``make
pnr-block-cmr_regs`` and ``make pnr-block-cmr_result``, steps synth and layout,
``PNR_CORES=2`` and ``PNR_SYNTH_THREADS=2``, on the release 1.2 RTL (commit
cb1e8ee), on a machine shared with other layouts and simulations (load 5 to
24 on 8 cores when read). The runs of the new form used the constraints of
commit 8772d23, which picked the reference pin among every register. The
constraints now leave RAM macros out of that choice, which picks the same
flip-flop in both units (``abort_dec_r`` and ``abort_count_r[0]``), as
reading them on the two netlists showed. Synthesis wrote the same netlist
under both forms, and the runs under the virtual clock gave the figures of
the release 1.2 table exactly. Slacks are in ps at the worst endpoint. The input rows are
the worst hold slack of a path from an input port, timed on the routed
design with the constraints of its own run, and the launch row gives the
clock latency from which those paths start:

================================== ============ ============ ============ ============
Figure                             ``cmr_regs``              ``cmr_result``
---------------------------------- ------------------------- -------------------------
Minimum input delays from          virtual      register     virtual      register
                                   clock        pin          clock        pin
================================== ============ ============ ============ ============
WC setup                           707.2        656.0        347.1        263.9
WC hold                            56.8         25.7         58.3         20.8
BC setup                           768.6        740.9        601.0        558.6
BC hold                            5.8          10.9         5.1          7.4
Input hold at WC                   56.8         25.7         58.3         20.8
Input hold at BC                   221.7        12.0         222.4        7.4
Input launch at WC / BC            445 / 445    426.6 /      445 / 445    419.5 /
                                                219.1                     220.6
Hold violations found by repair    0            0            0            0
Hold buffers in the routed netlist 152          25           332          61
Cells after layout                 15,490       15,387       35,605       35,353
Layout wall time (s)               229          594          1,714        2,828
================================== ============ ============ ============ ============

No repair found a hold violation under either form, after the clock tree, in
the register block's own hold pass or after global route. Every hold buffer
is the router's padding of endpoints that met hold by a narrow margin, and
the count depends on which endpoints are narrow. Under the virtual clock the
endpoints that its log names are outputs (``o_prdata[11]``, ``o_irq``,
``o_events[6]``), and under the reference pin registers fed from inputs
(``prdata_r``, ``u_extract.job_r``). The fall from 152 to 25 and from 332 to
61 is therefore not a saving of the new form but a change in what the padding
chose.

Every other figure of the check was met in both units under the new form
(no slew, capacitance or fan-out fault, no router DRC violation, no unrouted
net, no untimed port). Both routed netlists of the new form were then proved
against their RTL by the equivalence step of ``make pnr-block-<top>`` (52 and
116 s), and ``scripts/check_pnr.py`` with both units as ``--top`` met every
sign-off check. The layout wall times follow the load of the machine more
than the constraints. Most of the result unit's went to the part of the
sign-off hook that looks for a path at each of its 5,012 ports (about 22 and
30 minutes).

The setup slack at WC fell by 51 and 83 ps and stays large. The placed
designs were the same under both forms, and the two runs part in the setup
repair after the clock tree (in the result unit it removed 424 buffers and
resized no cell under the virtual clock, and removed 423 and resized 632 under
the reference pin). We take that to come from the input hold that the repair
must now keep, but did not trace it further. In the result unit the worst
setup path is the same under both forms, the pass-through from
``i_ctx_aborted[1]`` to ``o_ctx_free[1]``, whose hold at BC is now about
55 ps stricter than a neighbour on the unit's tree would make it (see
Constraints).

The reference pin launches the inputs at each corner's own latency. On the
routed register block of the virtual-clock run, timed with both forms, the
input ``i_paddr[11]`` into ``access_word_r[9]`` gives:

====== ====================== ====================== ======================
Corner Virtual clock, 445 ps  Reference pin          Minimum latency of
                                                     275 ps on the virtual
                                                     clock (not used)
====== ====================== ====================== ======================
WC     launch 445.0,          launch 426.1,          launch 275.0,
       slack +56.8            slack +37.9            slack -113.2
BC     launch 445.0,          launch 219.0,          launch 275.0,
       slack +242.1           slack +16.1            slack +72.1
====== ====================== ====================== ======================

On the routed layouts of both virtual-clock runs the reference pin fails
only paths from an input straight to an output, at BC: ``i_rst_n`` to ``o_irq``, ``o_pready``, ``o_pslverr`` and
``o_abort_req`` in the register block (-4.3 ps at worst), and ``i_close[65]``
to ``o_ctx_free[1]`` and ``i_overrun[48]`` to ``o_ctx_free[0]`` in the result
unit (-2.3 ps). Every path from an input into a register met hold at BC there
(+16.1 and +13.7 ps at worst), so the input registers of these units had not
relied on the margin that the virtual clock gave them at BC.

The whole instance of release 1.2 was not laid out again with the reference
pin. Its figures above are from the virtual clock. The base-station build's
whole instance of release 1.3 was laid out with it (see Release 1.3 in
development), and which register its constraints pick, and that register's
place on the tree, have not been looked at.

Units laid out alone, release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence sign-off of release 1.1 rested on the runs below, one for each
unit and SCL sub-unit laid out alone and one for the SCL glue. Each was started
as ``make pnr-block-<top>`` (``make pnr-glue-cmr_scl_core`` for the glue) with
``PNR_CORES=1``, ``PNR_SYNTH_THREADS=1`` and ``PNR_EQ_BUDGET_S=2400``, on
the final RTL of the release merged with the constraints above (commit
6b44a0a). Some units ran again after their settings changed, and the Commit
column names the commit at the start of each run. The commits after 6b44a0a
change only ``syn/config.mk`` and ``syn/hold_repair.tcl``. The runs went three
at a time, and four for a few minutes, on a machine shared with the
whole-instance layout, simulation runs and an error-rate run.
The Load column gives the range of the one-minute load average on 8 cores,
sampled every minute of the run. Slacks are in ps at the worst endpoint, areas
in um\ :sup:`2` without fill and tap cells, and wall times in seconds.

======================== ======== ======= ======== ======= ====== ====== ======= === ======== ================== =========================== ======= ========
Top                      WC setup WC hold BC setup BC hold Area   Util % Cells   DRC Unrouted Equivalence        Wall synth / layout / proof Commit  Load
======================== ======== ======= ======== ======= ====== ====== ======= === ======== ================== =========================== ======= ========
``cmr_sched``            305.2    42.9    700.3    0.9     7,491  57.8   59,273  0   0        proved             26 / 546 / 126              d1c55b2 11 to 13
``cmr_result``           99.2     56.7    577.2    4.9     4,002  53.5   31,549  0   0        proved             17 / 906 / 42               6b44a0a 4 to 31
``cmr_rate_recovery``    106.1    77.4    540.1    10.4    7,006  48.3   50,942  0   0        proved             45 / 461 / 53               6b44a0a 7 to 17
``cmr_code_constructor`` 978.6    48.4    1,160.5  -5.8    12,099 52.5   98,257  0   0        proved             34 / 501 / 82               a5a2799 8 to 12
``cmr_regs``             715.5    76.8    771.9    1.1     2,103  39.2   15,485  0   0        proved             5 / 185 / 15                a5a2799 8 to 12
``cmr_softbit_buf``      711.4    67.8    771.3    -11.1   10,562 46.5   7,964   0   0        proved             2 / 142 / 4                 a5a2799 8 to 12
``cmr_scl_ctrl``         350.0    16.7    597.6    -2.0    123    32.5   1,041   0   0        proved             1 / 59 / 2                  a5a2799 8 to 12
``cmr_scl_llr_mem``      78.2     54.3    456.5    0.2     5,313  49.1   22,732  0   0        proved             10 / 277 / 20               a5a2799 8 to 12
``cmr_scl_psum``         92.7     90.6    561.3    8.3     5,392  49.7   41,172  0   0        proved             20 / 638 / 231              d1c55b2 11 to 18
``cmr_scl_pe_array``     182.7    109.8   602.3    54.0    984    51.7   10,064  0   0        proved             4 / 98 / 21                 57b70ce 4 to 4
``cmr_scl_node``         273.3    75.4    557.0    18.1    15,900 48.4   123,691 0   0        proved             43 / 955 / 242              a5a2799 8 to 12
``cmr_path_sorter``      442.5    41.2    911.6    8.4     1,263  57.6   10,527  0   0        proved             6 / 122 / 9                 57b70ce 3 to 5
``cmr_scl_info``         1,128.6  37.9    1,308.2  9.5     3,982  67.0   35,525  0   0        proved             8 / 297 / 19                d38e1d1 8 to 11
``cmr_crc_tracker``      580.1    40.7    805.5    6.6     2,764  58.5   23,573  0   0        proved             7 / 181 / 20                8258e08 3 to 4
``cmr_scl_core`` glue    -        -       -        -       -      -      -       -   -        proved (synthesis) 7 / - / 30                  57b70ce 4 to 5
======================== ======== ======= ======== ======= ====== ====== ======= === ======== ================== =========================== ======= ========

The rows of commit a5a2799 ran again with the two virtual clocks of the port
budgets (see Constraints), on a tree that equals that commit in ``rtl/``,
``syn/`` and ``tools/`` for these units, two at a time beside the
whole-instance layout. The other rows ran under the first form of the budgets,
one virtual clock of 445 ps for every port, and were not run again. Under the
two clocks their output paths get about 170 ps less setup slack at WC and
their output hold at BC gets about 170 ps less delay to meet, so their rows
describe the first form. The DRC column is the router's count after its last
iteration, and the check of the final layout with fill cells found no
violation in any unit. Every
proof ended with exit 0 on the routed netlist in place, and no reset was named
to the checker. The node unit's proof compared 683 points in 316 s, and the
glue's 11,153 points (1,650 outputs and 9,503 pins of the eight boxes).

Under the first form of the budgets six units missed hold at BC, all on
outputs that come straight from a register, and all for the reason given under
Settings. The first runs showed the pattern, and we gave the units settings of
their own (see Settings) and ran them again. The last column gives the runs of
the table, under the two virtual clocks for the six that ran again:

======================== ================================ ================================
Unit                     First run, BC hold               Run in the table
======================== ================================ ================================
``cmr_sched``            -9.9 ps on 7 endpoints           margin of 20 ps, met
``cmr_scl_psum``         -0.7 ps on 2 endpoints           margin of 20 ps, met
``cmr_scl_node``         -5.6 ps on 3 endpoints           two clocks, met (+18.1 ps)
``cmr_scl_ctrl``         -163.7 ps on 140 endpoints       two clocks, -2.0 ps on 1, missed
``cmr_scl_info``         -144.2 ps on 1,174 endpoints     hold pass, met
``cmr_regs``             -167.3 ps on 1,232 endpoints     two clocks, met (+1.1 ps)
``cmr_scl_llr_mem``      -135.2 ps on 781 endpoints       two clocks, met (+0.2 ps)
``cmr_softbit_buf``      no result (below)                two clocks, -11.1 ps on 1, missed
``cmr_code_constructor`` -172.2 ps on 15,696 endpoints    two clocks, -5.8 ps on 3,023, missed
======================== ================================ ================================

The first soft-bit run stopped in the fill step, because the flow read the
settings file while it was being rewritten. Under the two clocks, the outputs
of a unit alone are captured at the instance's fast-corner insertion delay
(275 ps), while the unit's own tree is shallower and reaches its registers
sooner, so a registered output still needs some hold delay at BC. Three units
keep a small miss there after two attempts, listed on the known-issues page.

Under the first form of the budgets the code constructor missed hold at BC by
far. Each of its 15,980 outputs comes straight from a register, and the port
budgets counted from the instance's insertion delay at the slow corner
(445 ps, see Constraints), while the unit's own tree reaches its registers
about 170 ps sooner at the fast corner.
Every output therefore needs about 170 ps of delay before its port at BC. The
flow's hold repair found 15,980 endpoints failing after the clock tree and
stopped at its buffer limit (a fifth of the instances) twice, after the clock
tree and after global route, so the routed unit ends at -172.2 ps on 15,696
endpoints with 141,713 cells at 70.7 % utilization. A second run without the
buffer limit, from 30 % utilization, inserted 121,493 hold buffers (83 % more
area) after the clock tree and still reached the limit, where the layout
stopped, so the setting was taken back. Inside the instance these outputs feed the SCL core's
registers on the same tree, and the whole-instance layout times them there.
Under the two clocks the same unit routes with 98,257 cells at 52.5 % and
misses by 5.8 ps on 3,023 endpoints. Its routed netlist, hold buffers
included, is proved in both runs.

How the SCL core was taken
~~~~~~~~~~~~~~~~~~~~~~~~~~

We first synthesized the core alone with the proof inputs (226,742 cells,
25,641 registers and 24 macros) and gave its synthesis netlist to the
equivalence checker with two threads and a budget of 2,700 s. The checker
collected 4,194 compare points (1,650 outputs and 2,544 macro pins) and ended
at the budget without deciding any of them (exit 2, 1,434 s of processor time,
3.7 GB at peak, load average about 30). That run was on the RTL before the
final merge and with the earlier constraints. The SCL sources have not changed
since, and the common package only gained constants and a function that the
core does not use. The node unit alone, the largest sub-unit at 110,576 cells
in synthesis, was proved on its synthesis netlist in 659 s with one thread in
the same conditions.

The core is therefore taken by its eight sub-units, each laid out alone and
proved like any other unit, and by its own glue: the beat pipeline and the PE
result registers, the channel buffer addresses and sign flips, the path
metrics and occupancy, the tracker event stage, the cycle count and the result
record. The glue is synthesized with the sub-units as black boxes, and the
reference of the RTL is written with the same boxes, so the proof shows that
the core drives and reads its sub-units as the RTL does, comparing the boxes at
their pins. What happens inside each box is covered by that sub-unit's own
proof. The glue is not laid out alone, because a netlist with black boxes has
nothing to place for them. Its routed form exists only inside the instance,
which is not proved, so the glue's sign-off is on its synthesis netlist.

Soft-bit unit
~~~~~~~~~~~~~

Each soft-bit bank of 1,296 x 48 bits is tiled from 21 ``fakeregfile_64x64``
macros, the last of which holds 16 words, so the unit has 42 macros. The
banks used to be 11 ``fakeregfile_128x64`` each, which take less area, but
that macro's abstract puts its M4 power stripes 0.048 um from its M4 signal
pins, level with some of them. ``fakeregfile_32x46`` and
``fakeregfile_64x64`` keep 0.096 um there. With the old tiles, detailed
routing of the unit ended with 1,317 violations, 1,295 of them within 1 um of
a macro's pin edge, and 6 um channels at 30 % utilization did not help, and
the whole instance ended with 2,868, all in the corner of those macros. The RAM
wrapper now leaves ``fakeregfile_128x64`` out of its choice, which changes no
other RAM of the design (the SCL core keeps ``fakeregfile_32x46``). The macro
area of the unit went from 6,180 to 9,831 um\ :sup:`2`, and a bank still
writes one beat and reads one beat in every cycle.

The unit routes with the stock settings (2 um halos, 45 % utilization). Before
the special settings were dropped, the same RTL had also routed clean with
6 um channels at 30 % (WC setup +523.4 ps, BC hold +14.0 ps, 31.3 % of a core
of 34,067 um\ :sup:`2` against 22,723 um\ :sup:`2` with the stock settings).

The proof keeps every macro as a box and compares it at its pins, so the
contents of the banks are checked by the RAM and soft-bit testbenches in
simulation and not by the proof. Their Liberty views go to the equivalence
checker with the cell libraries, because no source defines the macros.

What was not run
----------------

The SCL core was not laid out alone as one block, only by its sub-units, and
its glue was proved on its synthesis netlist alone. The routed netlist of the
whole instance has no proof. The
macros' typical timing views stand in at both corners, so the macro pins are
not timed at the slow and fast conditions. No power or IR-drop figure is read.
The flow's KLayout DRC deck and LVS were not run, and the only design rule
checks are the router's own and the check of the final layout with fill cells.
The phone build's soft-bit buffer keeps its release 1.2 run (see Release 1.3
in development). The minimum input delays from a register's clock pin were laid
out on the register block and the result unit in release 1.2, and on every
unit of the release 1.3 tables and the base-station build's whole instance.
The release 1.2 figures of the other units are from the virtual clock.
