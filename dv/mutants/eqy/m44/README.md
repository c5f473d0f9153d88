# m44: equivalence proof of a write past the top of the capture register (not finished)

This proof has no run.sh, so `make mutants` does not run it and row 44 stays waived.
By hand, from the repository root:

    python3 dv/mutants/eqy/apply.py 44 build/eqy/m44/mutant
    eqy -f -j 2 -d build/eqy/m44/work dv/mutants/eqy/m44/m44.eqy

- Scope: `cmr_scl_core`, real against m44 (`cap_data_r[LMAX+1:GROUPS] <= pe_result`), with
  its eight sub-units as black boxes (`--blackboxed-module`). Both designs instantiate the
  same sub-units, and the mutant changes only the core's own capture block.
- The select names elements 8 to 17 of a 16-element register. A write through a partly
  out-of-range part-select changes only the elements in range (IEEE 1800-2017, section
  11.5.1), so elements 8 to 15 take pe_result's eight words and the two past the top are
  dropped, which is what the design writes. The simulator does the same in four states.
- slang refuses the select by default (range-oob). `-Wno-error=range-oob` makes it a
  warning for the mutant only, and the front end then drops the elements past the top
  (a small module with the same write was proved equal to the in-range form, and a
  select one element short was not).
- eqy matches every net of the core by name, registers included, and proves each
  partition with sat at depth 1, and with abc pdr where sat takes over 60 s.
- Runs, each stopped at 20 minutes while other jobs loaded the machine: with `o_res`
  merged into `metric_r`, 48 of 49 partitions were proved, the one that holds
  `cap_data_r` among them, and that merged partition was left undecided by sat and
  by abc pdr. With the merge as committed here, 34 of 136 partitions were proved and
  none failed. Without merges there are 1,318 partitions, and `merge *` crashes the
  partitioner.
