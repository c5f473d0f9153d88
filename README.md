# Cormorant-SCL

Cormorant-SCL is a 5G NR downlink control channel (PDCCH) blind decoder in
SystemVerilog, which also decodes the broadcast channel (PBCH) of its cell. One instance serves one cell. It takes the demapped soft bits of
each slot on a 64-bit AXI4-Stream, expands the candidate descriptors written by
firmware into decode jobs, and runs CRC-aided successive-cancellation list polar
decoding (list size 2, 4, 8 or 16, mother codes up to 512 bits) on every job. DCIs
found under the configured RNTIs are posted as records on a 64-bit result
stream with backpressure, together with one summary per slot. Up to four
SS/PBCH blocks per slot are decoded as jobs of the same pipeline, with
known-bit aiding from the SFN and half-frame bits that the host predicts.

The VERSION register reads 0x00010003 (release 1.3, which adds the
base-station build of the interface specification and the CAPS register that
tells the builds apart; release 1.2 added list size 16 and release 1.1 the
broadcast channel path to release 1.0). Release 1.3 is built: the
base-station build passes its unit suites and the instance tests of
`dv/top_bs`, its latency, slot and deadline targets are measured by `make
perf-bs`, `make bler` meets the error rate at every point (the DCI, PBCH and L = 16
points on the phone build, the UCI points on the base-station build), and
`make perf-full` passes in both builds. Its layout met every sign-off check
from block runs, while the phone build's whole instance has not been laid out
on this RTL (see `doc/known_issues.rst`). Release 1.2
is built, simulated, synthesized and laid out, and its layout sign-off
(`make pnr`) met every check. Its known issues, among them the missed
early-termination target, are listed in `doc/known_issues.rst`.

```
             APB4                                  slot strobe
              |                                        |
        +-----v------+   active bank      +------------v-----------+
        | cmr_regs   |------------------->| cmr_sched              |--- deadline, abort
        | shadow/act |   generation       | contexts A and B       |
        +-----+------+                    +-----+------------------+
              | irq                             | job tokens, in order
              v                    +------------+-------------+
   soft bits  +-----------------+  |                          |
   AXI-S ---->| cmr_softbit_buf |->| cmr_rate_recovery   cmr_code_constructor
   64 bit     | banks A / B     |  | (LLR buffers x2)    (node list, CRC tables x2)
              +-----------------+  +------------+-------------+
                                                v
                          +---------------------------------------+
                          | cmr_scl_core: 64 PEs, LLR memory with |
                          | lazy copy, partial sums, node units   |
                          | cmr_path_sorter   cmr_crc_tracker     |
                          +-------------------+-------------------+
                                              v
                                     +-----------------+
                                     | cmr_result      |---> results AXI-S 64 bit
                                     | select, FIFO    |
                                     +-----------------+
```

## Features

- APB4 register file with shadow and active banks (48 candidate descriptors,
  eight RNTIs, four DCI sizes, two scrambling seeds, list size, numerology,
  early-termination enable, deadline guard), commit at the slot strobe with a
  generation counter, cancel, abort, counters and interrupts. Read data and
  PSLVERR come from registers. Writes have no wait state and reads exactly one.
- Soft-bit input with slot tags: late, early, duplicate and broken packets are
  discarded or held without shifting later slots. An early first beat waits in
  a one-beat hold, so ready depends on registers only.
- Expansion of the descriptors into up to 40 jobs per slot in 96 cycles, common
  search spaces first, with merging of identical candidates across search
  spaces, and deadline retirement of jobs that have not started.
- Per-job descrambling, repetition combining, puncturing and shortening, and
  the NR code construction with pre-freezing, a node list of rate-0, rate-1,
  repetition and parity nodes, and the distributed-CRC tables.
- SCL core with list size 2, 4, 8 or 16 (the list size of each slot's
  snapshot), 64 PEs that the two halves of a 16-path list take in alternate
  cycles, lazy copy of the LLR memory in SRAM macros, path sorter (2L to L, up
  to 16 of 32, two stages, deterministic ties, metric normalization) and CRC
  tracker (per-path syndrome, RNTI hypotheses, early termination with
  bit-identical records). At L of 8 or less every record and cycle count is that
  of release 1.1.
- Job records and slot summaries, including separate overrun summaries for runs
  of dropped slots, and abort with a status on every job. A record says when
  the job's soft bits were not all written because its packet ended early, and
  such a PBCH block is never reported found.
- PBCH decoding (TS 38.212 section 7.1): four PBCH descriptors per bank, N_ID
  and L_max, PBCH jobs appended after the UE-specific pass with their list
  entries reserved, the second descrambling from chip 864 v, known bits frozen
  through the payload interleaving, the first scrambling and the CRC
  interleaver with the channel signs flipped by u_known G_N, and a three-beat
  PBCH record with the payload in natural order and the mask that was applied.
- Base-station build (top parameter `UCI_EN` = 1), which also decodes uplink
  control information (TS 38.212 sections 5.3.1, 5.4.1 and 6.3.1): 32 UCI
  descriptors per bank, UCI jobs first in the job order and free to start
  before expansion ends, CRC6 and CRC11, parity-check bits as leaves of their
  own with a path-dependent value, N from 32 to 512, a staging memory of
  8 x 1,088 soft bits for the triangular channel deinterleaver, an
  out-of-range status, a UCI record with the absolute metric for DTX
  decisions, and the CAPS register that tells the builds apart. With the
  parameter off (the phone build) none of it is built.

The specification is in `doc/`: the interface (`doc/interface.rst`), the
microarchitecture, the decoding algorithm, code construction, rate recovery,
the scheduler, verification, synthesis, layout, the review table and the known
issues. Software uses the register header `sw/cmr_regs.h`.

## Running

The tests need Python 3 with the packages of `dv/requirements.txt`, Verilator,
slang, SymbiYosys with Yosys, and the simulator and synthesis tool named in
`tools/README.rst`, which also says which tool runs each step.

    make ci

runs what continuous integration runs: `make lint` (Verilator -Wall and slang
on `rtl/top/top.f`, for the phone and the base-station build), `make test`
(the reference model's own tests and the suites, with the Verilator runs built
for coverage; `dv/top` runs the phone build and `dv/top_bs` the base-station
build), `make elab` (the synthesis lint of the whole design in both builds),
`make coverage` (line, branch and cover-point coverage of those Verilator
runs), `make perf-bs-event` (the UCI targets of `dv/perf_bs` in the event
simulator), `make formal` (the SymbiYosys proofs of `formal/`) and `make
mutants` (every row of the mutant table, 72 rows). It runs `lint`, `elab` and
`formal` beside the others. `.ci/run` installs the packages and calls `make
ci`.

To keep CI within its limit, `make ci` leaves some runs to

    make release

which runs the same steps with `make test-full`, `make formal-full` and
`make mutants-full`, merges the coverage of every test, compares the records
of the two builds (`make compare-builds`) and must pass before a release.
`make test` leaves out the tests listed in `dv/release_only.txt`: the event
simulator pass of `dv/top`, all but five of the cases of `dv/top_bs` that
`dv/top` also runs, the Verilator pass of `dv/perf` and its five long cases,
and one of the two passes of each `dv/unit/scl` test. `make test-plan` lists
what it runs. `make formal` leaves out the tasks of `formal/release_only.txt`
(the three sorter tasks at narrowed widths and four phone-build tasks that a
base-station task repeats). `make mutants` runs each row's killing test of
`dv/mutants/killers.tsv` first, builds the waived rows without running their
tests, and leaves the rows that an equivalence proof decides (rows 3, 27 and
41) to `make mutants-full`, which runs their proofs and tests. The verification page (`doc/verification.rst`, section
Continuous integration) gives the reasons and the CPU time of each step.
`.ci/run` pinned to two CPUs passed in 93.7 minutes (see the known issues).

Outside CI, `make bler` runs the error-rate comparison (at L = 8, for PBCH, at
L = 16, and the UCI points of the base-station build, which `make bler
BLER_ONLY=uci` runs alone), `make perf-full` the
full reconfiguration stress in both builds (`dv/perf/reconfig_full` and
`dv/perf_bs/reconfig_full_bs`), `make perf-bs` the UCI measurements of the
base-station build (`dv/perf_bs`), `make synth` the synthesis of the instance or of
a unit, and `make pnr` the release sign-off: synthesis, layout with
OpenROAD-flow-scripts on ASAP7, the equivalence proof of each routed netlist,
and the synthesized instance in the simulator. All its blocks come from one
`syn/config.mk` and `syn/cmr_top.sdc`. It lays out the whole instance
(`cmr_top`, about 880,000 cells after layout) only as the timing sign-off of
the paths between units, and its routed netlist is not proved. Equivalence is
signed off unit by unit: `cmr_sched`, `cmr_result`, `cmr_rate_recovery`,
`cmr_code_constructor`, `cmr_regs` and `cmr_softbit_buf` are each laid out
alone and their routed netlists proved. The SCL core is taken by its eight
sub-units (`cmr_scl_ctrl`, `cmr_scl_llr_mem`, `cmr_scl_psum`,
`cmr_scl_pe_array`, `cmr_scl_node`, `cmr_path_sorter`, `cmr_scl_info`,
`cmr_crc_tracker`), each laid out alone and proved in the same way, and its
own glue is proved on its synthesis netlist with the sub-units as black boxes
(`doc/layout.rst`).

py3gpp 0.6.0 supplies the polar tables and the encoding chain where it covers
the case (rate matching with E at least N). It has no DCI encoder, no rate
matching for E below N and a plain SC decoder, so the reference model's own
encoder covers the rest and is cross-checked against py3gpp where both work,
and the error-rate baseline is the model's floating-point CA-SCL decoder, which
is checked at L = 1 against py3gpp's SC decoder.

## Measured results

Every figure below comes from the make target named with it. The error-rate
and full reconfiguration runs are too long for the per-landing tests and have
targets of their own, while `make test` runs a fixed subset of both. The
figures of `slot_l16`, `et_noise` and `et_noise_l16` were measured while `make
test` still ran those cases. Since they moved to the release run, `make
test-full` runs them.

| Figure | Measured | Target | Target of the measurement |
|---|---|---|---|
| Latency, last soft bit of the job to last beat of its record, N = 512, L = 8, A = 40, AL 4 / 8 / 16, job first in a full slot | 614 / 565 / 565 cycles | at most 1,000 | `make test` (dv/perf, latency) |
| The same, job last in the slot | 514 / 514 / 514 cycles | at most 1,000 | `make test` (dv/perf, latency) |
| The same at A = 140, AL 8 and 16, first / last | 866 / 815 cycles | at most 1,000 | `make test` (dv/perf, latency) |
| Latency at L = 16, N = 512, A = 40, AL 4 / 8 / 16, job first / last in a full slot | 884 / 835 / 835 and 784 / 784 / 784 cycles | at most 1,500 | `make test` (dv/perf, latency_l16) |
| The same at L = 16, A = 140, AL 8 and 16, first / last | 1,270 / 1,219 cycles | at most 1,500 | `make test` (dv/perf, latency_l16) |
| Slot of 40 jobs, N = 512, L = 8, early termination off, last soft bit to summary | 29,919 cycles | at most 45,000 | `make test` (dv/perf, slot) |
| The same slot at L = 16, A = 40 / A = 140 | 29,743 / 45,551 cycles | at most 45,000 at A = 40, A = 140 reported | `make test` (dv/perf, slot_l16) |
| Early termination, mean decode cycles on / off, noise-only jobs, A = 40, AL 8 and 16 | 0.940 | at most 0.60, **missed** | `make test` (dv/perf, et_noise) |
| Early termination on and off, every record field but CYCLES, random slots with real DCIs | identical (cycle ratio 0.936) | identical | `make test` (dv/perf, et_dci) |
| Early termination at L = 16, every record field but CYCLES on noise-only jobs, and mean decode cycles on / off, A = 40, AL 8 and 16 | identical, 0.947 | identical, ratio reported | `make test` (dv/perf, et_noise_l16) |
| The same with four PBCH jobs in each slot (no known bits, SFN and half-frame known, partial mask, L_max 64 with a_29 to a_31) and real DCIs | identical (cycle ratio 0.947 over 54 records, 0.962 over the 16 PBCH records) | identical | `make test` (dv/perf, et_pbch) |
| Block error rate against the floating-point CA-SCL L = 8, A = 40, 5,000 realizations, AL 8 at -7.3 dB / AL 16 at -10.4 dB (baseline 1.10e-2 / 1.16e-2) | 1.07 / 1.05 times (59 / 61 block errors, 1.18e-2 / 1.22e-2) | at most 1.3 times | `make bler JOBS=3` on the release 1.3 RTL (all four parts in 110 minutes on three CPUs of a shared machine), the same counts as on release 1.1 |
| Block error rate at L = 16 against the floating-point CA-SCL L = 16, A = 40, 5,000 realizations, AL 8 at -7.5 dB / AL 16 at -10.6 dB (baseline 0.84e-2 / 1.08e-2) | 1.02 / 1.06 times (43 / 57 block errors) | at most 1.3 times | the L = 16 part of the same `make bler JOBS=3` run, the same counts as on release 1.2 |
| Reconfiguration: 200 commits and 20 aborts under traffic, no record lost, duplicated or under the wrong generation | passed on release 1.3 over list sizes 2, 4, 8 and 16: 4,426 and 4,402 records checked, 11 and 12 of the 12 list-size switches followed by a decoded record (all 12 over both halves), the same record counts as on release 1.2 | as stated | `make perf-full JOBS=3` (49 minutes with the base-station suite) |
| SCL core cycles, (N, K) = (512, 64) / (512, 164), L = 8, early termination off | 498 / 790 | at most 650 / 800 | `make test` (dv/unit/scl, budget) |
| SCL core cycles at L = 16, (512, 64) / (512, 164), early termination off | 768 / 1,138 to 1,194 | at most 1,000 / 1,400 | `make test` (dv/unit/scl, l16_budget) |
| SCL core cycles at L of 8 or less against release 1.1 on the same jobs | identical on all 172 jobs of release 1.1's SCL tests | identical | `make test` (dv/unit/scl, every test, against `dv/unit/scl/release_1_1_cycles.txt`) |
| SCL core cycles at L = 16 against the cycle rule (L = 8 count + B + 2 dR from the node list) | exact on all 117 jobs | exact | `make test` (dv/unit/scl, cycle_rule) |
| SCL core cycles on a PBCH job, L = 8, early termination off, no known bits / SFN and half-frame known / all 32 known | 469 / 464 / 303 | within the (512, 64) budget of 650 | `make test` (dv/unit/scl, pbch_budget) |
| The same at L = 16 | 735 / 732 / 481 | at most 1,000 | `make test` (dv/unit/scl, l16_pbch_budget) |
| PBCH latency, last soft bit of the block to the record's last beat, L = 8, block first (CCE 0) / last (CCE 88) in a full packet, no known bits | 585 / 487 cycles | at most 1,000 | `make test` (dv/perf, pbch_latency) |
| The same with the SFN and half-frame bits known | 579 / 481 cycles | at most 1,000 | `make test` (dv/perf, pbch_latency) |
| DCI latency, CSS AL 8 at CCE 0, in a slot that also holds four PBCH jobs | 517 cycles | at most 1,000 | `make test` (dv/perf, pbch_latency) |
| Slot of 4 PBCH and 36 PDCCH jobs, N = 512, L = 8, early termination off, TLAST to summary: 36 pairs / 40 pairs with 4 skipped | 26,498 / 28,749 cycles | at most 45,000 | `make test` (dv/perf, pbch_slot) |
| PBCH error rate against the floating-point CA-SCL L = 8 with known bits frozen at their values, 5,000 realizations, L_max 8: no known bits at -7.9 dB / SFN and half-frame bits known at -8.8 dB (baseline 1.04e-2 / 1.02e-2) | 1.04 / 1.08 times (54 / 55 block errors) | at most 1.3 times | the PBCH part of the same `make bler JOBS=3` run on the release 1.3 RTL, the same counts as on release 1.1 |
| Rate recovery, last soft bit written to its LLR buffer done, N = 512 | 6 to 7 cycles | at most 16 | `make test` (dv/unit/rate, cycles) |
| Rate recovery cycles of a PBCH job against an AL 8 PDCCH job at the same CCE | equal in 21 of 21 pairs | no extra cycles | `make test` (dv/unit/rate, pbch_cycles) |
| Code constructor cycles per job, N = 512 | 108 to 109 | at most 120 | `make test` (dv/unit/code, cycles) |
| Code constructor cycles per PBCH job, any known mask | 108 to 114 | at most 120 | `make test` (dv/unit/code, pbch_cycles) |
| Core result to the record's last beat, A = 140 / PBCH | 19 / 12 cycles | at most 40 | `make test` (dv/unit/result, latency and pbch_latency) |
| UCI rate recovery, base-station build, last soft bit written to LLR buffer done, E = 8,192 | 1,154 / 1,155 cycles | at most ceil(E/8) + T + 32 = 1,184 | `make test` (dv/unit/rate, uci_cycles) |
| Code constructor cycles per UCI job, base-station build | 83 to 113 (113 at A = 153, E = 353) | at most 120 | `make test` (dv/unit/code, uci_cycles) |
| SCL core cycles, base-station build, L = 8, early termination off: PC codes (K up to 25, N up to 256) / CRC11 at (512, 64) / CRC11 at (512, 164) | 227 to 314 / 498 / 758 to 790 | at most 450 / 650 / 800 | `make test` (dv/unit/scl, uci_budget) |
| Core result to the record's last beat, UCI record of A = 153 | 19 cycles | at most 40 | `make test` (dv/unit/result, uci_latency) |
| UCI latency, base-station build, L = 8, last soft bit to the record's last beat, idle instance, UCI as descriptor 0 / 31 of 32 VALID ones: A = 12, 19, 20, 53 at E = 8,192 | 1,458 / 1,445, 1,466 / 1,453, 1,467 / 1,454, 1,664 / 1,651 cycles | at most 1,000 + ceil(E/8) = 2,024 | `make perf-bs` (dv/perf_bs, uci_latency) |
| The same at small E: A = 12, E = 24 / A = 19, E = 32 / A = 20, E = 32 / A = 53, E = 72 / A = 153, E = 176 / A = 153, E = 576, descriptor 0 and 31 | 224 and 161 / 237 and 176 / 127 and 68 / 300 and 250 / 411 and 382 / 935 and 922 cycles | at most 1,003 / 1,004 / 1,004 / 1,009 / 1,022 / 1,072 | `make perf-bs` (dv/perf_bs, uci_latency) |
| UCI rate recovery at the instance, last soft bit to the end of the job's rate recovery (bound probe, after the row pass), E = 8,192 | 1,143 to 1,156 cycles, least slack 7 cycles (E = 24 and 72) over the 22 UCIs measured | at most ceil(E/8) + T + 32 (1,184 at E = 8,192) | `make perf-bs` (dv/perf_bs, uci_latency and uci_slot) |
| SCL core cycles of UCI records at the instance, L = 8, early termination off: PC codes (N = 32 to 256) / CRC11 at K = 31 to 64 / CRC11 at K = 164 | 131 to 302 / 37 to 498 / 314 to 790 | at most 450 / 650 / 800 | `make perf-bs` (dv/perf_bs, uci_latency and uci_slot) |
| Slot of 32 UCI jobs, A = 53, E = 320, N = 512, L = 8, early termination off, last soft bit (TLAST) to summary | 14,825 cycles | at most 45,000 | `make perf-bs` (dv/perf_bs, uci_slot) |
| Slot of one UCI, A = 53, E = 8,192, TLAST to summary / latency | 1,666 / 1,664 cycles | reported / at most 2,024 | `make perf-bs` (dv/perf_bs, uci_slot) |
| UCI of A = 53, E = 8,192 reading its first soft bit one cycle before its deadline, numerology 3, sink held to the expiry / to 4,096 cycles after it: read start to the slot summary's last beat, L = 8 and L = 16 | 2,685 / 4,161 at L = 8 and 2,955 / 4,161 at L = 16 cycles, next slot opened, records as the model gives them | below DEADLINE_GUARD, 5,376 at L = 8 and 6,912 at L = 16 | `make perf-bs` (dv/perf_bs, uci_deadline and uci_deadline_l16) |
| UCI block error rate, base-station build, L = 8, against the floating-point CA-SCL L = 8 with PC bits, 5,000 realizations, A = 12, E = 600 at -10.9 dB / A = 19, E = 120 at -2.6 dB / A = 40, E = 96 at +2.3 dB, soft bits at 8 / 8 / 4 steps per unit of LLR by the scale rule of `doc/verification.rst` (baseline 0.90e-2 / 1.02e-2 / 0.90e-2) | 1.04 / 1.06 / 0.96 times (47 / 54 / 43 block errors) | at most 1.3 times | the UCI part of the same `make bler JOBS=3` run, the same counts as in the first UCI run |
| Reconfiguration on the base-station build: 200 commits and 20 aborts under traffic with UCI descriptors changing (refused writes and out-of-range descriptors included), list sizes 2, 4, 8 and 16, every UCI, PDCCH, PBCH and summary record as the model gives it | passed: 4,428 and 4,428 records checked in the two halves, 1,542 and 1,582 of them UCI records (FOUND 382 / 392, NOT_FOUND 785 / 877, ABORTED 49 / 37, RANGE 326 / 276, no DEADLINE), 11 of the 12 list-size switches followed by a decoded record in each half and all 12 over both; the short run `reconfig_bs` passed with 492 records | as stated | `make perf-full JOBS=3` (both builds, 49 minutes on three CPUs of a shared machine) |
| Line / branch coverage over `rtl/`, both builds, lowest file | 94.9% (2,072 of 2,183) / 97.1% (8,752 of 9,011); lowest `cmr_ram_1p` 25.0% of lines, `cmr_ram_1r1w` 35.0% of branches | at least 90% / 90% | `make coverage` (in the `.ci/run` of this state) |
| Cover points of the test plan hit | 205 of 205 (36 of them for the base-station build, 39 for list size 16) | all | `make coverage` (in the `.ci/run` of this state) |
| Formal proofs | 34 tasks. The last whole run passed 25 of 25, at release 1.2, before the base-station tasks (scheduler with the list code of prepared and core tokens, expansion, close queue, result records and the 16-slot path pick, FIFO, generations with the refusal of LIST codes 0 and 5 to 7, the sorter at 16 slots at the package widths and at narrowed widths, tracker, and the SCL progress bound by k-induction at depth 6 for list sizes 2, 4, 8 and 16). Since then the scheduler's 7 tasks (3 of them for UCI jobs) and the expansion's UCI task passed when run by file, and the base-station tasks of the result, generation and staging-memory proofs have no run recorded in this table. The tracker event spacing, now by k-induction with lemmas, passed on both builds (`tracker_spacing` in 157 CPU seconds, `tracker_spacing_uci` in 146 CPU seconds, on two CPUs shared with other jobs) | every proof passes | `make formal` (`formal/run_formal.py --only sched`, `--only expand_uci`, `--only tracker_spacing` and `--only tracker_spacing_uci` for the newer tasks) |
| Mutants killed, proved equivalent, waived | 68 / 3 / 2 of 73, none surviving (rows 44 and 48 waived, rows 3, 27 and 41 proved), in one whole-table run. Rows 57 to 74 were drawn over the base-station changes; row 64 is killed by the rate test `uci_restart` and row 70 by the staging memory's assertion `a_read_in_row_pass` | at most 2 waived, none surviving | `make mutants` (in the `.ci/run` of this state, CI form: waived rows built but not tested, proved rows decided by their proofs first) |
| Synthesis of the instance at 2.5 ns, slow corner, netlist worst slack, release 1.2 | +42.2 ps, no failing endpoint (the worst is the SCL node unit's penalty select); 784,073 cells, 119,449 um². Before the close-token ready decision came from registers, the RTL gave +47.2 ps in one run and -81.2 ps at 132 endpoints (the scheduler's summary take) in two others, one of them the synthesis step of `make pnr` | no negative slack | `make synth` (two threads) |
| Synthesis of the instance at 2.5 ns, slow corner, netlist worst slack, phone build with the UCI logic integrated | +9.3 ps, no failing endpoint (the worst is the SCL node unit's penalty select, then the path sorter's second stage at +49.8 ps); 785,696 cells, 119,592 um², 94,213 registers, 90 macros. The RTL before the sorter's prefix subtraction missed by 0.166 ps at one endpoint of that stage | no negative slack | `make synth` (two threads) |
| Synthesis of the instance at 2.5 ns, slow corner, netlist worst slack, base-station build | +82.9 ps, no failing endpoint (the worst is the SCL node unit's penalty select); 834,418 cells, 130,516 um², 103,102 registers, 114 macros; not laid out | no negative slack | `make synth SYNTH_PARAMS=UCI_EN=1` (two threads) |
| Synthesis of the SCL core alone at L = 16 and of the node-end copy | +139.3 ps, no failing endpoint; copy logic 95,929 cells, every path into the partial-sum flops at least +323.8 ps | no negative slack; copy at most 100,000 cells and meeting 2.5 ns | `make synth` (`TOP=cmr_scl_core`, and `syn/copy` for the copy) |
| Synthesis of the instance at 2.5 ns, slow corner, netlist worst slack, release 1.1 | +77.0 ps, no failing endpoint (the worst is the SCL core's step register into the LLR memory stages; the APB read data and the expansion's job list, which missed on the RTL as release 1.1 landed, are no longer near the worst); 428,987 cells, 70,241 um² | no negative slack | `make pnr` (synthesis step, the script of `make synth`) |
| Layout of the whole instance at 2.5 ns, WC and BC corners, timing sign-off of the paths between units, release 1.2 | worst setup +354.9 ps (WC), worst hold +11.7 ps (BC), 0 router DRC violations, every net routed, 883,377 cells and 90 macros, 5,765 hold buffers; routed netlist not proved (equivalence is signed off unit by unit); the layout step was taken on from the placed design after the clock tree stage was stopped for memory | no negative slack, no DRC violation, every net routed | `make pnr` (synthesis and layout steps of `cmr_top`) |
| Units and SCL sub-units laid out alone, release 1.2, each routed netlist proved equal to its RTL, SCL glue proved on its synthesis netlist | 14 of 14 routed netlists and the glue proved, every setup and hold check met at WC and BC (worst BC hold +3.0 ps, `cmr_rate_recovery`); the scheduler and the result unit laid out again on the RTL with the close-ready decision from registers, 0 router DRC violations, every net routed; the SCL controller and the soft-bit buffer met hold at BC on a second run with a hold margin of 20 ps | no negative slack, no DRC violation, every net routed, proved | `make pnr` (`pnr-block-<unit>`, `pnr-glue-cmr_scl_core`) |
| Synthesized instance: one top-level test, and reset from unknown state with every control output known, release 1.2 | passed | as stated | `make pnr` (pnr-gate) |
| Layout of the whole instance at 2.5 ns, WC and BC corners, timing sign-off of the paths between units, base-station build | worst setup +462.0 ps (WC), worst hold +4.7 ps (BC), no failing endpoint, 0 router DRC violations and none in the final layout, every net routed, 934,617 cells and 114 macros; routed netlist not proved (equivalence is signed off unit by unit); the layout ran in two parts, the second taken on from global routing with the flow's own stage targets | no negative slack, no DRC violation, every net routed | `make pnr-block-cmr_top PNR_PARAMS=UCI_EN=1` (its layout finished by the flow's stage targets, see `doc/layout.rst`) |
| Units laid out alone, base-station build (the blocks that take `UCI_EN`), each routed netlist proved equal to its RTL, SCL glue proved on its synthesis netlist | 8 of 8 units and the glue: every unit routed with no DRC violation, met setup and hold at WC and BC (worst BC hold +5.1 ps, `cmr_regs`) and was proved, and the glue was proved; the code constructor on its third attempt (30 % utilization, hold margin 50 ps: BC hold +12.5 ps, 139,633 cells), after a router short at 45 % and a BC hold miss of -6.7 ps at 30 %; the scheduler, result unit, rate recovery, register block and SCL controller, and the node unit's netlist, are from the RTL of commit 001894b; `make pnr-check PNR_PARAMS=UCI_EN=1` over the instance, the units, the glue and the netlist tests met every check | no negative slack, no DRC violation, every net routed, proved | `make pnr PNR_PARAMS=UCI_EN=1` (`pnr-block-<unit>`, `pnr-glue-cmr_scl_core`, `pnr-check`) |
| Units laid out alone, phone build on main (every unit whose RTL changed since release 1.2) | 13 of 13 units and the glue: every unit routed with no DRC violation, met setup and hold at WC and BC (worst BC hold +1.9 ps, `cmr_crc_tracker`; worst WC setup +67.2 ps, `cmr_scl_pe_array`) and was proved, and the glue was proved; the code constructor on its second attempt (30 % utilization, hold margin 50 ps: BC hold +14.6 ps), after a BC hold miss of -8.4 ps with a margin of 20 ps | no negative slack, no DRC violation, every net routed, proved | `make pnr` (`pnr-block-<unit>`, `pnr-glue-cmr_scl_core`) |
| Synthesized instance, base-station build: one top-level test, and reset from unknown state | passed (`netlist_top/regs` 329.6 s, `netlist_reset/reset_from_x` 31.3 s) | as stated | `make pnr-gate PNR_PARAMS=UCI_EN=1 PNR_GATE_TIMEOUT=3600` |
| CI run (`.ci/run` on a clean clone, empty HOME) | 29.2 min for the CI run of release 1.2 on 8 cores. With the base-station build (commit b1b167a): 68.8 min on six CPUs of the eight-core machine (`taskset -c 2-7`, shared with a layout run), passed (768 suite tests, 132 model tests, 30 proofs, coverage, the UCI targets and 73 mutant rows); pinned to two CPUs (`taskset -c 0,1`) it failed after 84.8 min when the proof `tracker_spacing` reached its 3,600 s limit, before any simulation had started; commit 90bf477 pinned to two CPUs passed in 93.7 min, see the known issues | about half an hour, and well inside 120 min on two CPUs | `.ci/run` |

The synthesis figures and their variation between runs are in
`doc/synthesis.rst`, the layout figures in `doc/layout.rst`, and the coverage,
formal and mutant results in `doc/verification.rst`. The known-issues page
(`doc/known_issues.rst`) lists the missed targets, the steps that are not
built or not proved, and every known weakness.
