# m1: equivalent under a legal node walk

Run from the repository root: `sh dv/mutants/eqy/m1/run.sh` (writes the mutant into
build/eqy/m1/mutant from dv/mutants/mutants.tsv, then runs eqy and one yosys sat check).

- Scope: `cmr_scl_psum`, real against m1 (`chain || !i_node_start[t]`).
- Walk: P is the first u index of the next node. A node at stage s starts at P,
  P is aligned to 2^s, and P + 2^s <= 512 (the constructor's node lists, read in order).
- Invariant: slot sums are equal on every level t with P[t] = 1 (the open left siblings).
  Clear and reset zero both designs. The g read of a node start is at the lowest set bit of
  P, and a fold reads only levels s..t-1 below its stored level t.
- eqy (`m1.eqy`, harness `m1_env.sv`): for a legal node, the two designs' `store` vectors
  are equal on every level with (P + 2^s)[t] = 1. Those are the only levels of the next P.
  On the other set levels of the next P, neither design stores, so both copy the parent's
  row. Levels with P[t] = 0 may differ. They are never read before they are stored again.
- yosys sat (immediate assertion `a_fold_open`, real RTL): a stored level t folds only
  levels j in [s, t) with P[j] = 1, so the fold reads only rows covered by the invariant.
  eqy does not check immediate assertions, so run.sh runs this check on its own.
- Controls: the harness without the `next` mask fails eqy. The negated assertion fails sat.
