# m27: equivalent, two extra lanes in the accumulate register

Run from the repository root: `sh dv/mutants/eqy/m27/run.sh` (writes the mutant into
build/eqy/m27/mutant from dv/mutants/mutants.tsv, then runs eqy).

- Scope: `cmr_rate_recovery`, real against m27 (`ch_sb_t [LLR_WORD+1:0] acc_value_r`),
  with its two sub-units `cmr_rate_gold` and `cmr_rate_llr_buf` as black boxes
  (`--blackboxed-module`). Both designs instantiate the same sub-units, and the mutant
  changes only a register of the unit's own logic, so equal inputs to the sub-units
  give the same unit.
- The register is loaded from `lane_value`, eight lanes, and only its low eight lanes
  reach the LLR buffers' `i_acc_value` port. The two extra lanes drive nothing. The
  front end fills them with copies of lane 7's sign bit rather than zeros, which does
  not matter because they are never read.
- eqy matches every net of the unit by name, registers included, and proves each
  partition with sat at depth 1 (abc pdr is the fallback, and no partition needed it).
  The 48 matched bits of `acc_value_r` are proved equal, and the inputs of both
  black boxes are compared as partition outputs.
- The assertions are read with `--ignore-assertions`, because the front end does not
  take their SVA. They do not change the logic.
- Merging `short_y` with `fill` leaves 159 partitions.
- Controls, each a hand edit of the mutant copy: loading `{lane_value, 12'd0}` into the
  wide register (so the port takes lanes shifted by two) fails on the partitions of
  `acc_value_r`, and driving `i_permute` from `ST_TAIL` fails on that black-box input.
- Run time on eight cores shared with other jobs: 20 s of wall time (34 s of
  process time) by hand, 21 s (37 s) as the proof step of
  `scripts/mutants.py run --id 27`, which took 43 s in all with the rate suite,
  and 65 s (46 s) by hand at a load of 10 to 33.
- Without the black boxes and the merge, the same proof of the whole unit
  passed once by hand in 24 minutes of wall time (858 s of process time) at a
  load of 23 to 41: 2,782 partitions, mostly bits of the LLR buffers, all
  proved by sat. That is too slow for `make mutants`, so run.sh keeps the
  black boxes.
