# m3: equivalent at the core's observed ports

Run from the repository root: `sh dv/mutants/eqy/m3/run.sh` (writes the mutant into
build/eqy/m3/mutant from dv/mutants/mutants.tsv, then runs eqy; about two minutes).

- Scope: `cmr_scl_ctrl`, real against m3 (`i_start || o_ready`), in harness `m3_env.sv`:
  the node entry is read through the job's `buf_sel` and the abort flags through its
  `ctx` as in `cmr_scl_core`, start is taken only while ready (`a_start_when_ready`),
  and reset is applied in the first cycle.
- The two designs differ only in `job_r` while idle, where the mutant keeps loading
  `i_job`, and in `fetch_r`, which samples the node entry of that job's buffer.
- eqy (one merged partition, sby with abc pdr) proves every harness output equal, with
  these outputs masked as the core reads them: `o_job` and `o_early_term` outside idle,
  `o_start_kind` and `o_start_stage` at a node start, `o_step.root` with a valid beat.
- Core side, not in the proof: in idle the core reads `job` only through `o_llr_buf`
  (a combinational buffer select with no side effect, doc/microarchitecture.rst), the
  list code (node unit and sorter load it only on a node start or a sort) and the
  tracker inputs (loaded on the tracker start, the cycle after the job start, or with a
  valid tracker stage). The result takes `job` in the finish cycle. So only `o_llr_buf`
  differs while idle, a value nothing uses.
- Control: the harness without the `o_job` mask fails eqy.
