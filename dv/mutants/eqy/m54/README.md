# m54: not proved, the formal front end reads the mutated select as x

Run from the repository root: `sh dv/mutants/eqy/m54/run.sh` (writes the mutant into
build/eqy/m54/mutant from dv/mutants/mutants.tsv, then runs eqy). Reading both designs
takes about six minutes, and the partition step had not finished after nine more, so
no eqy result is recorded here.

- Scope: `cmr_scl_node`, real against m54 (`pos_r[o][index[ORDER_W+1:0]]` in the flip
  mask of the next round), in harness `m54_env.sv`: every port is driven freely, and reset
  is applied in the first cycle.
- Match: registers are matched by name, except the round control (`busy_r`, `kind_r`,
  `rounds_r`, `round_r`, `last_round_r`, `round_wait_r`, `first_ready_r`) and `rst_done`,
  which stay inside the partitions so that sby (abc pdr) can find the bound on
  `round_r` from reset.
- Reachable condition the proof relies on: whenever `flip_mask_r` is loaded
  (`round_wait_r`), `round_r + is_spc` is below 16 (`a_flip_in_order`), because a node
  runs at most 15 rounds and the round count is at most `list_size - 1`.
- Why it does not pass: `index` has `NODE_POS_W` = 5 bits, so `index[5:0]` selects past
  its top. slang rejects this select (`range-oob`), and the proof reads the mutant with
  that error lowered to a warning. Both formal front ends (slang and the yosys Verilog
  reader) then model the whole element select `pos_r[o][...]` as x, so the gate's
  shifted term of `flip_mask_nxt` is the constant `32'x` on every slot. The simulator
  reads the missing bit as 0 and the element as in range for `index` below 16, which is
  why the mutant survives the suite. Under the front end's reading the mutant's flip mask
  differs from the real one, so eqy is not expected to prove it. The proof only passes
  if eqy reports every partition equivalent, and run.sh exits non-zero otherwise.
- A small module with the same select (a 16-entry array read with `index[5:0]` of a
  5-bit `index`) shows both readings: yosys `synth` leaves the result x, and the simulator
  returns the element for `index` below 16. So the mutant is equivalent only under the
  simulator's reading. A proof of it needs the select rewritten to that reading
  (`{1'b0, index}`), which is then a proof of a different line than the table's.
