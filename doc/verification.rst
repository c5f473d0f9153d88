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
