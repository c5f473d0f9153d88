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

lays out ``cmr_top`` whole. The same flow takes units one by one, each from
its own file list, for example::

    make pnr PNR_TOPS="cmr_scl_core cmr_code_constructor cmr_rate_recovery cmr_sched cmr_result cmr_regs cmr_softbit_buf"

A unit run gives every port of the unit the instance's port budgets, which is
stricter than the instance for paths that are internal there. The steps can be
run alone with ``make pnr-blocks``, ``make pnr-gate`` and ``make pnr-check``.
``PNR_CORES`` (4) sets the threads of layout and of the proof, and
``PNR_SYNTH_THREADS`` (4) those of synthesis.

Everything goes to ``build/pnr/``, which is never committed:

============================== ====================================================
Folder or file                 Contents
============================== ====================================================
``synth/<top>/``               netlist, synthesis reports, the RTL reference and
                               the inner stages of synthesis for the proof
``layout/``                    the flow's ``results``, ``reports`` and ``logs``
                               folders, by platform and top
``layout/reports/.../signoff.rpt``
                               the sign-off figures that the check reads
``layout/reports/.../signoff_paths.rpt``
                               the worst endpoints and the worst path of each
                               corner and check
``eq/<top>/``                  the proof job, its log and ``result``
``tests/``                     the logs of the netlist testbenches
``<top>.times``                wall time and exit status of each step
``signoff.json``               the figures of the last check
============================== ====================================================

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

The sign-off hook is written in OpenROAD commands. It times the routed design
with extracted wires at each corner, for setup and for hold, lists every port
that has a driver or a load inside but no path for its minimum or maximum
delay, counts the cells, macros, fill and tap cells and their areas, looks for
signal nets without wires and checks the design rules of the final layout with
fill cells in place.

Constraints
-----------

The constraints are those of synthesis (see the synthesis page). One addition
concerns the reset. ``o_pready``, ``o_pslverr``, ``o_irq``, ``o_res_tvalid``
and ``o_sb_tready`` must be low in the first cycle of a reset, so ``i_rst_n``
reaches them through one gate. The reset comes from a synchronizer on our own
clock and the outputs are sampled by neighbours on it, so this is a true
single-cycle path. It keeps the port budgets (1,000 ps for the gate and its
wires) and gets no exception. It has a path group of its own
(``reset_gating``) so that the reports show it apart. There is no false path,
multicycle path or clock uncertainty.

Sign-off rules
--------------

``scripts/check_pnr.py`` reads the reports of every block and of the netlist
tests, prints one table and fails on any of these. A report, a line or a figure
that is missing or cannot be read is a failure too.

================================= ============================================
Check                             Rule
================================= ============================================
setup and hold, WC and BC         worst slack of every corner and check >= 0
port delays                       every used port has a minimum and a maximum
                                  delay
slew, capacitance, fan-out        no violation
routing                           every signal net with two or more pins has
                                  wires
design rules                      no violation after routing and none in the
                                  final layout
GDS                               the merged GDS exists
equivalence                       the routed netlist is proved equal to the
                                  RTL (a difference, no answer within the
                                  budget or a refused input all fail)
netlist tests                     both pass
every step                        ran and exited with 0
================================= ============================================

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

These figures come from ``make pnr`` steps (``make pnr-block-<top>``) on a
shared machine under heavy load (load average 30 to 60 on 8 cores). Slacks are
in ps at the worst endpoint, areas in um\ :sup:`2` without fill and tap cells,
and the wall times in seconds.

============ ======== ======= ======== ======= ====== ====== ====== ===== ======== =========== ================
Top          WC setup WC hold BC setup BC hold Area   Util % Cells  DRC   Unrouted Equivalence Wall synth /
                                                                                               layout / proof
============ ======== ======= ======== ======= ====== ====== ====== ===== ======== =========== ================
``cmr_regs`` 232.8    71.6    623.5    22.6    1,962  51.2   14,642 0     0        proved      15 / 493 / 94
============ ======== ======= ======== ======= ====== ====== ====== ===== ======== =========== ================

The whole instance was run once with 4 layout threads from the RTL before the
fix of ``o_res_tlast``. Synthesis gave 409,679 cells, 65,014 registers and
46 macros in 64,248 um\ :sup:`2` (773 s). The layout steps took, in seconds:
floorplan 243, placement 1,741, clock tree 821 and global route 917. After
the clock tree and again after global routing, the flow's reports show no
setup or hold violation at either corner and no slew, capacitance or fan-out
violation, with a worst setup slack of +3 ps and +61 ps. Detailed routing
brought the design rule violations from 64,006 in its first iteration to
1,467 in its eighth, and had not finished when this page was written, so the
instance has no routed figures, no proof and no check yet.

Every one of the remaining violations (1,211 of the 1,467 are spacing faults on
M4, the pin layer of the macros) lies in the corner of about 140 by 130 um where
the macro placer packed the 22 ``fakeregfile_128x64`` macros of the soft-bit
banks, 2 um apart. Each of these macros has 212 pins on an 8.4 by 33.6 um
outline. The SCL core's 24 ``fakeregfile_32x46`` macros in the opposite corner
show none. If routing ends with violations there, the next attempt
should give these macros wider channels, for example by a lower
``CORE_UTILIZATION`` or a macro placement of our own
(``MACRO_PLACEMENT_TCL``), while the halo stays at 2 um.

Netlist tests on the instance netlist with the ``o_res_tlast`` fix:

===================================== ===========================================
Test                                  Result
===================================== ===========================================
``netlist_reset/reset_from_x``        passed (before the fix ``o_res_tlast``
                                      stayed unknown after reset)
``netlist_top/regs``                  every record matched, but the test fails
                                      on its check that the control outputs are
                                      known (see below)
===================================== ===========================================

``o_sb_tready`` depends on ``i_sb_tuser`` through logic, and the testbench's
soft-bit source drives TUSER unknown between beats. In four states
``o_sb_tready`` is then unknown in 4,464 cycles of the ``regs`` case. The RTL
run in four states shows exactly the same, so this is no synthesis fault. The
RTL tests do not see it because they run the design in two states from a
random start. The test is listed in ``dv/known_issues.txt``.

What was not run
----------------

The routed figures, the proof and the check of the whole instance are missing
(above). No unit other than ``cmr_regs`` has been laid out. The macros' typical
timing views stand in at both corners, so the macro pins are not timed at the
slow and fast conditions. No power or IR-drop figure is read. The flow's
KLayout DRC deck and LVS were not run, and the only design rule check is the
router's own.
