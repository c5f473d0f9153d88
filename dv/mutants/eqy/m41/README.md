# m41: equivalent, the N_ID field of PBCH_CFG

Run from the repository root: `sh dv/mutants/eqy/m41/run.sh` (writes the mutant into
build/eqy/m41/mutant from dv/mutants/mutants.tsv, then runs eqy).

- Scope: `cmr_regs`, real against m41 (`result.pbch.n_id = data[NID_W+1:0]`). The select
  takes bits 11 to 0 of the 32-bit write word, and the assignment to the 10-bit field
  drops the two extra bits, so the field takes the same value.
- eqy matches every net of the register file by name, registers included, and proves each
  partition with sat at depth 1, and with abc pdr where sat takes over 300 s.
- Without merges there are 1,991 partitions, most of them single bits of the two banks.
  The merges group the banks and their output with each other (one partition, which sat
  proved in about 150 s of CPU time) and three smaller words, which leaves 78.
- It passed twice on eight cores shared with other jobs: in 16 minutes of wall time
  (282 s of process time) at a load of about 35, and in 2 minutes 43 s (235 s) as the
  proof step of `scripts/mutants.py run --id 41` at a load of about 15.
