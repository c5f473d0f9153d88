Known issues
============

This page lists every missed target, unbuilt step and known weakness, each with
its reason. No test of ``make test`` fails today, so ``dv/known_issues.txt``,
where a failing test would be listed for the test runner, is empty.

Missed targets
--------------

* Early termination. On noise-only jobs at A = 40, L = 8, AL 8 and 16, the mean
  decode cycles with early termination on are 0.940 of those with it off
  (0.942 at AL 8, 0.938 at AL 16), against a target of at most 0.60. Measured
  by ``make test`` (``dv/perf``, test ``et_noise``). The records are identical
  in both modes except CYCLES. The reference model shows the same: of 144 such
  jobs only 3 lose every path at the first CRC node, and 103 lose their last
  path at the parity node that holds CRC rows 2 to 7, near the end of the
  decode. No exact rule can stop a list before its CRC checks, so the target
  cannot be met while outputs stay bit-identical.
* Timing at 400 MHz. Synthesis of the merged instance by ``make pnr-gate``
  misses 2.5 ns at 30 endpoints in the path sorter of the SCL core, worst
  -40.9 ps from ``u_scl_core.u_sorter.s1_ahead_r[203]`` to
  ``u_scl_core.u_sorter.surv_metric_r[42]`` (total -448 ps). The SCL core
  synthesized alone still shows 6 endpoints at -54 ps on the survivor index
  into the partial sums. The synthesis page has the earlier figures and the
  layout page the list of paths.
* Layout (``make pnr``). Five units are routed, timed at both corners and
  proved equal to their RTL, but the release check still fails:

  * ``cmr_softbit_buf`` ended detailed routing with 1,317 violations, 1,295 of
    them at the pin edges of the ``fakeregfile_128x64`` macros, whose M4 power
    stripes lie 0.048 um from their M4 pins. Wider channels (6 um halo, 30 %
    utilization) did not help, and the flow stopped when extraction refused
    81 nets that touch another. The soft-bit bank needs other macro tiles.
  * The whole instance ended detailed routing with 2,868 violations (896 at
    best, in its ninth iteration), all in the corner of the soft-bit macros,
    and has no routed figures, proof or check.
  * The SCL core (about 226,000 cells) has not been laid out alone, because
    it was too large for the time available.

Not built or not run yet
------------------------

* Line and branch coverage (``make coverage``) and the formal proofs
  (``make formal``) do not exist yet.
* The units have been laid out alone only, so the paths between them are
  timed against the port budgets and not together.

Weaknesses
----------

* The test runner reports any failure of a test listed in
  ``dv/known_issues.txt`` as expected, a build error included. The netlist
  instance test once failed to compile unnoticed in this way.
* ``o_pready``, ``o_pslverr``, ``o_irq``, ``o_res_tvalid`` and ``o_sb_tready``
  are gated by ``i_rst_n`` so that they are low in the first cycle of a reset,
  which is a combinational path from the reset input to these outputs.
* The synthesis lint warns that two constant-table reads in
  ``cmr_code_crc_table`` can pass the end of their tables. Both reads are
  guarded by a range check one line above, which the tool does not follow.
* The RAM wrappers carry no run-time address assertions, because the models
  start from random state without a reset. The callers check their own
  address ranges.
* The SCL core's wait for a pending CRC-tracker event before a node's first
  round has never been exercised. The real tracker has not pushed back in any
  test, and the unit testbench has no stand-in that could force it.
* An abort that first appears in the cycle in which the SCL core latches its
  result is not reported as aborted by the core. The record is then checked
  against the abort flag again when it enters the result FIFO, as specified.
* Two survivors of the mutant table (rows 1 and 3) are proved equivalent only
  under stated conditions: row 1 for node lists that tile the code as the
  constructor writes them, and row 3 at the level of the core's controller,
  with a written argument for the rest of the core. One row (27) is waived with
  its reason in ``dv/mutants/waivers.tsv``.
* Verilator runs the instance at a few thousand cycles a second, so the whole
  CI run (``.ci/run``, which calls ``make ci``) took 24.5 minutes on an
  8-core machine instead of the ten that CI aims at.
* The error-rate run measures at -7.5 dB (AL 8) and -10.4 dB (AL 16), where the
  block error rates are 1.9e-2 and 1.2e-2, somewhat above the 1e-2 named by the
  target.
