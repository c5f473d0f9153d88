Known issues
============

This page lists every failing test, missed target, weakness and unbuilt feature
that is known. Each line gives the reason. Failing tests also stand in
``dv/known_issues.txt``, so that the test runner reports them as XFAIL.

Missed targets
--------------

* Early termination. On noise-only jobs at A = 40, L = 8, the SCL core's unit
  test ``early_term`` (``make test``) measures 438 of 498 cycles at AL 8 (0.88)
  and 482 of 498 at AL 16 (0.97) with early termination on, against a target
  of 0.60. The first CRC rows of these codes are decided at u positions 445,
  477 and 489, and no exact rule can stop a list before its first CRC check,
  so the target cannot be met while outputs stay bit-identical.

Not built or not run yet
------------------------

* Line and branch coverage (``make coverage``), the formal proofs
  (``make formal``) and the layout flow (``make pnr``) do not exist yet.
* The synthesized netlist has not been simulated, and no equivalence check has
  been run.

Weaknesses
----------

* ``o_sb_tready`` depends combinationally on ``i_sb_tuser``, because a first
  beat with an early slot tag must be held back. This is a timing path from an
  input port to an output port.
* ``o_pready``, ``o_pslverr``, ``o_irq`` and ``o_res_tvalid`` are gated by
  ``i_rst_n`` so that they are low in the first cycle of a reset, which is a
  combinational path from the reset input to these outputs.
* The synthesis lint warns that two constant-table reads in
  ``cmr_code_crc_table`` can pass the end of their tables. Both reads are
  guarded by a range check one line above, which the tool does not follow.
* The RAM wrappers carry no run-time address assertions, because the models
  start from random state without a reset. The callers check their own
  address ranges.
