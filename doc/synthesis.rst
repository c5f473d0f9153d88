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

``make synth`` synthesizes ``cmr_top`` from ``rtl/top/top.f``. A unit is run on
its own by naming its top and file list, for example::

    make synth TOP=cmr_scl_core SYNTH_F=rtl/scl/scl.f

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
input delay, maximum         750 ps            30% of the period for the
                                               driving block, 70% for ours
input delay, minimum         0 ps              a neighbour flop on the same
                                               clock tree with no logic
output delay, maximum        750 ps            30% for the receiving block
output delay, minimum        0 ps              as for inputs
input drive                  ``BUFx2``         a plain buffer in the
                                               neighbour block
output load                  4 fF              a short wire and a few gate
                                               inputs
============================ ================= ===============================

The delays apply to every port but the clock, ``i_rst_n`` included. The reset
is synchronous, so it reaches the registers through their data pins and is a
timed input like any other. There is no clock uncertainty, false path,
multicycle path or delay limit. The instance has one clock, every path is a
single-cycle path, and layout adds the margin for the clock tree from its own
propagated clock.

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
``SYNTH_F`` set) on 8 threads of a shared machine. Slacks and spare times are
in ps, and areas in um\ :sup:`2`, macros included. The failing ends are the
endpoints with negative netlist slack, and the run time is the wall time of
the whole run.

======================== ======== ===== ======= ======= ====== ===== ========= ====== ========
Top                      Estimate Speed Netlist Failing Area   Macro Registers Macros Run
                         slack    spare WNS     ends           area                   time (s)
======================== ======== ===== ======= ======= ====== ===== ========= ====== ========
``cmr_top``              4        521   -391    1244    63,984 8,032 64,622    46     288
``cmr_scl_core``         50       902   -172    131     32,035 1,978 25,321    24     106
``cmr_code_constructor`` 87       1348  505     0       9,358  0     15,579    0      33
``cmr_rate_recovery``    11       590   166     0       6,434  0     8,413     0      17
``cmr_sched``            19       786   -34     2       5,101  0     7,521     0      10
``cmr_result``           13       514   165     0       3,318  0     4,831     0      17
``cmr_regs``             7        552   142     0       1,713  0     3,183     0      4
``cmr_softbit_buf``      665      786   713     0       6,367  6,054 396       22     2
======================== ======== ===== ======= ======= ====== ===== ========= ====== ========

These figures are from the first runs. The paths below were then pipelined
in the register file (registered counter increments, ABORT decoded in the
setup phase), the scheduler (job count carried into expansion stage 2,
registered close-queue head) and the SCL core (registered ordering matrix in
the sorter, registered last-round flag, half-beat penalty sums). After that,
``make synth`` of ``cmr_top`` gave:

======================== ======== ===== ======= ======= ====== ===== ========= ====== ========
Top                      Estimate Speed Netlist Failing Area   Macro Registers Macros Run
                         slack    spare WNS     ends           area                   time (s)
======================== ======== ===== ======= ======= ====== ===== ========= ====== ========
``cmr_top``              14       557   36      0       64,248 8,032 65,014    46     168
======================== ======== ===== ======= ======= ====== ===== ========= ====== ========

Its worst netlist paths are now the port-to-port APB read, from ``i_paddr`` to
``o_prdata``. The SCL core alone (``make synth TOP=cmr_scl_core``) still showed
6 failing endpoints at -54 ps after the change, on the survivor index into the
partial sums, which the run of the whole instance placed differently. Netlist
slack moves by tens of ps from run to run, so these paths stay on the list.

In the first runs the failing
endpoints fall into a few groups, listed here by the start of each endpoint's
worst path and by the end, with bit indexes dropped. These are the paths to
pipeline.

================ ==================================== ===================================== ========== ====
Run              Start                                End                                   Slack (ps) Ends
================ ==================================== ===================================== ========== ====
``cmr_top``      ``i_paddr``                          ``u_regs.count_r``                    -391       12
``cmr_top``      ``u_sched.u_expand.s2_ctx_r``        ``u_sched.u_expand.jobs_r``           -188       1059
``cmr_top``      ``u_scl_core.u_sorter.s1_compete_r`` ``u_scl_core.u_sorter.surv_metric_r`` -144       96
``cmr_top``      ``u_sched.u_expand.s2_ctx_r``        ``u_sched.u_expand.skip_pend_r``      -142       12
``cmr_top``      ``u_scl_core.u_node.pos_valid_r``    ``u_scl_core.u_node.beat_sum0_r``     -99        16
``cmr_top``      ``u_scl_core.u_node.pos_valid_r``    ``u_scl_core.u_node.beat_sum1_r``     -99        16
``cmr_top``      ``i_slot_strobe``                    ``u_regs.count_r``                    -57        2
``cmr_top``      ``u_sched.u_close_queue.rd_ptr_r``   ``u_sched.u_slots.spill_r``           -52        14
``cmr_top``      ``u_sched.u_close_queue.rd_ptr_r``   ``u_sched.u_slots.beats_r``           -44        14
``cmr_top``      ``u_scl_core.u_node.round_r``        ``u_scl_core.u_sorter.s1_le_r``       -41        3
``cmr_scl_core`` ``u_node.round_r``                   ``u_sorter.s1_le_r``                  -172       31
``cmr_scl_core`` ``u_sorter.s1_compete_r``            ``u_sorter.surv_metric_r``            -151       96
``cmr_scl_core`` ``u_sorter.surv_cand_r``             ``u_sorter.s1_le_r``                  -38        4
``cmr_sched``    ``i_active``                         ``u_slots.dl_cnt_r``                  -34        2
================ ==================================== ===================================== ========== ====

The ``cmr_sched`` group fails only in the unit run. In the instance,
``i_active`` comes straight from a register of ``cmr_regs`` and has the whole
cycle, where the unit run gives it 750 ps of input delay.

What was not run
----------------

This step stops at the netlist. No placement, clock tree synthesis or routing
was run, so there are no extracted wires and no propagated clock, and the
slacks above are estimates. Hold is not analysed, because synthesis does not
time it and before clock tree synthesis a hold figure would mean nothing. Only
the slow corner was run, and the fast corner is left to layout (``make pnr``).
The netlist was neither proved equivalent to the RTL nor simulated, and no
power estimate was made. The constraints were read by OpenSTA against the
``cmr_scl_core`` netlist, which found no unconstrained port or endpoint, but
its timing is not used here.
