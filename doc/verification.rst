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

``make formal`` runs every task of every SymbiYosys file in ``formal/``
(``formal/run_formal.py``, two at a time, at most 900 s each). A task passes only when
it ends in PASS. A failed or undecided proof, a time-out, a missing engine or a
missing status line fails the target. Each proof reads the RTL with
``SYNTHESIS`` defined, so the RTL's own concurrent assertions are left out, and
puts its properties in a harness module as clocked assertions of one
expression each. Free harness inputs play the neighbouring units, and every
harness starts in reset from an arbitrary state and may assert reset again in
any later cycle.

We prove the order of jobs and records in pieces, each small enough for the
property-directed reachability engine (``abc pdr``), and join them by contract:

* The scheduler proof replaces the expansion with a model
  (``formal/cmr_fv_expand_model.sv``) that keeps the walk and pipeline timing
  and lets the solver grow each list by up to four jobs in a stage-2 cycle.
  ``expand.sby`` proves that the real expansion meets this contract.
* The scheduler proof checks close tokens where the sequencer pushes them.
  ``close_queue.sby`` proves that the queue hands them on unchanged and in
  order. The queue never looks into a token, so the proof tags tokens with two
  bits.
* The scheduler proof plays the result unit by releasing a context when its
  summary token is taken, or later when an overrun entry is pending. The result
  proof shows that the result unit releases a context in exactly those cycles.
* The result proof plays the scheduler with a token stream that follows the
  rules the scheduler proof establishes: slots alternate between the contexts,
  jobs come in job order before their summary, at most two decode tokens hold
  code tables, and abort flags and overrun entries last until the release.
* The register proof shows that the active bank and generation change only
  after an accepting strobe, which the scheduler proof assumes of its bank
  input.

The sizes are four jobs per list and two descriptors per pass (eight
expansion cycles) in the scheduler proof, four jobs and one descriptor in its
bounded task, and an eight-beat FIFO in the result proof. The scheduler proof
draws DCI sizes from (0, 20, 72, 140), CCE offsets from 0 to 3 and counts
generations modulo four, which still tells apart the at most two slots in
flight. Descriptors, timing and backpressure are otherwise free.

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
   * - Expansion reads the bank of its slot's snapshot
     - scheduler
     - 4 jobs, 1 descriptor
     - bounded, 18 cycles
     - pass
   * - Expansion contract: list emptied at the open, growing by at most four jobs in a stage-2 cycle up to its length, done at a fixed time, final list unchanged
     - expansion
     - 4 jobs, 2 and 1 descriptors
     - unbounded
     - pass
   * - The active bank and generation change only after an accepting strobe, the generation by one
     - register file
     - full size
     - unbounded (2-step induction)
     - pass
   * - Records enter the FIFO whole, with room for every beat and TLAST on the last beat only
     - result unit
     - 8-beat FIFO
     - unbounded
     - pass
   * - One record per close token, in token order, a decode record with its own core result, summary counts equal to the slot's records
     - result unit
     - 8-beat FIFO
     - unbounded
     - pass
   * - The overrun summary follows its slot's summary with the entry's fields, and a context is released exactly with its last record
     - result unit
     - 8-beat FIFO
     - unbounded
     - pass
   * - A job record of a context whose abort flag is set is ABORTED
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
