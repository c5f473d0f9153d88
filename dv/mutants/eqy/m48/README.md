# m48: equivalence proof of the lint sink of the partial-sum unit (not finished)

This proof has no run.sh, so `make mutants` does not run it and row 48 stays waived.
By hand, from the repository root:

    python3 dv/mutants/eqy/apply.py 48 build/eqy/m48/mutant
    eqy -f -d build/eqy/m48/work dv/mutants/eqy/m48/m48.eqy

- Scope: `cmr_scl_psum`, real against m48 (`unused_inputs = |{...}` for `^{...}`).
  `unused_inputs` drives nothing, so `opt_clean -purge` removes it and its logic in both
  designs. eqy then compares the ports and the slot registers `ps_r` in one partition
  (abc pdr, depth 1), which fails if the sink drove anything.
- Runs, each stopped at 20 minutes while other jobs loaded the machine: reading each
  design took 3 to 6 minutes, partitioning 3 to 9 minutes, and building the proof model
  did not end in time. With every net matched, the partitioner was still running after
  5 minutes.
