Verification
============

The block is checked against one transaction-level reference model in Python
(``dv/model/cmrmodel``), written from the specifications without reading the
RTL. Test vectors come from py3gpp's polar encoding and rate matching where it
covers the case, and from the model's own encoder where it does not, with NumPy
noise on fixed seeds. Every expected decision, metric and record comes from the
model or from py3gpp, never from the design.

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

=================== =========================================================
Suite               What it covers
=================== =========================================================
dv/unit/regs        register map, reset values, PSLVERR rules, commit timing
dv/unit/sched       expansion, merging, issue order, deadline, abort, overrun
dv/unit/softbit     stream framing, discards, read stream behind the writer
dv/unit/rate        descrambling, combining, puncturing, shortening
dv/unit/code        N, pre-freezing, information set, node list, CRC tables
dv/unit/sorter      2L-to-L selection, ties, normalization
dv/unit/tracker     syndromes, RNTI hypotheses, path deaths
dv/unit/scl         the SCL core against the fixed-point decoder
dv/unit/result      record packing, payload placement, FIFO and backpressure
dv/top              the instance through its ports: APB, slot timing,
                    soft-bit source with gaps, result sink with backpressure
=================== =========================================================

Known issues
------------

A test that fails stays in its suite and is listed in ``dv/known_issues.txt``
with its reason. The runner reports it as XFAIL and CI does not fail on it. The
same list is kept in readable form in the known-issues page.

Mutants
-------

``make mutants-draw`` draws one-line faults with ``shuf`` on a fixed random
source, half on control lines and half on datapath lines, and appends them to
``dv/mutants/mutants.tsv`` (old text, new text and the suite that must catch
it). Rows are never redrawn. ``make mutants`` applies each row of the enabled
units to a copy of the tree and runs its suite. These are deliberate test bugs
and never part of the product. A copy that does not build is reported as such
and is not counted as killed.

Formal proofs
-------------

Each proof is a SymbiYosys job in ``formal/`` that runs alone from the
repository root, for example ``sby -f formal/sorter_select.sby list8``. The
open flow takes no implication or sequence operators, so the harnesses state
every property as an immediate assertion. The same properties are written a second time as concurrent SVA in the
checkers of ``dv/sva/``, which are bound into the same modules and run in every
simulation that builds them (``dv/unit/sorter``, ``dv/unit/scl``, ``dv/top``
and ``dv/perf``).

================= ========================================= ===================== =======================
Proof             Property                                  Method                Checker in simulation
================= ========================================= ===================== =======================
``sorter_select`` Two cycles after every input the sorter   k-induction, depth 3  ``cmr_path_sorter_sva``
(``list2``,       gives the candidates of rank 0 to L - 1   (bitwuzla)
``list4``,        in slots 0 to L - 1, their metrics minus
``list8``)        the best one saturated to 12 bits, and
                  the best metric. The rank of a candidate
                  is the number of competing candidates
                  that beat it on (metric, candidate
                  index).
``progress_core`` Every phase of a job in the SCL core ends k-induction, depth 32 ``cmr_scl_progress_sva``
                  within its bound (below), the nodes start (yices)
                  one after another exactly as listed, and
                  an abort stops the job in the cycle it is
                  seen.
================= ========================================= ===================== =======================

The sorter harness checks the stage-1 registers against the candidate sums and
their order, and then the survivors against a ranking of those registers. It
gathers the survivor of rank r with an OR over the candidates of that rank,
because in a strict total order exactly one candidate holds each rank below the
number of competing candidates. The solver therefore never has to prove that
counting argument.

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
the two-beat step at stage 5 when another step follows. A rate-0 or repetition
node adds 5 cycles, and a rate-1 or parity node adds 4 cycles plus 2 per round
(min(L - 1, M) rounds for rate-1 and min(L, M) - 1 for parity, M being the node
size). For example, the first node of a code with N = 512 that is a rate-0 node
of 256 positions walks one f step from stage 9 (32 beats) and takes P = 37.

When a job stops (abort, or early termination with no path alive), the result
is ready at most 11 cycles after the stop. An abort of the job's context stops
it in the same cycle while nodes are being walked. During the drain the drain
bound applies.

The proof runs on the whole core with three parts cut to free values: the LLR
memory, the partial sums and the PE array are black boxes, and the tracker's
alive flags are free, which allows any early-termination stop. None of these
parts feeds the control. The harness assumes a start only while ``o_ready`` is
high, N from 32 to 512, a list size of 2, 4 or 8, a node count from 1 to 64,
and legal nodes (aligned, inside the code, rate-1, repetition and parity nodes
up to 32 positions). The node table may change at any time. The checker in
simulation asserts the same legality and also sums the phase bounds of every
job and checks the job against the sum.

The progress harness also asserts helper invariants that tie its phases to the
controller's state, node counter and walk position. They only help the proof
and have no counterpart in simulation.

Open points
~~~~~~~~~~~

The ``progress_core`` proof is not decided yet. Its base case found no
counterexample in the first 16 cycles from reset, and the induction step at
depth 32 had not finished when it was stopped. Until it is decided it counts as
failed. The ``list8`` task of ``sorter_select`` is proved, but it takes far
longer than ``list2`` and ``list4``, so it does not yet fit a short CI run.

No proof covers the time from ABORT to ABORT_DONE yet. The core's part of it is
stated above (a stop in the cycle the abort is seen, and the result at most 12
cycles later), is checked in simulation and waits on the ``progress_core``
proof. The summary of an aborted slot still waits until the slot's
packet is frozen, by its TLAST or by the next strobe, so ABORT_DONE has no bound
of its own while the soft-bit stream stalls in mid-packet and no strobe comes.
