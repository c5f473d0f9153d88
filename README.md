# Cormorant-SCL

Cormorant-SCL is a 5G NR downlink control channel (PDCCH) blind decoder in
SystemVerilog. One instance serves one cell. It takes the demapped soft bits of
each slot on a 64-bit AXI4-Stream, expands the candidate descriptors written by
firmware into decode jobs, runs CRC-aided successive-cancellation list polar
decoding on every job, and posts the DCIs it finds on a 64-bit result stream
with backpressure. It also decodes the broadcast channel (PBCH) of its cell,
and its base-station build decodes uplink control information (UCI).

Release 1.3 added the base-station build, release 1.2 list size 16 and release
1.1 the broadcast channel path. The SC pre-screen of the next release is built
and integrated, and VERSION reads 0x00010004, but its targets are not yet
measured on the RTL and its sign-off is not done (see the known issues).
The specification is in `doc/`, starting with the interface
(`doc/interface.rst`), and software uses the register header `sw/cmr_regs.h`.
The known-issues page (`doc/known_issues.rst`) lists the missed targets, the
steps that are not built or not proved, and every known weakness.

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

- APB4 registers with shadow and active banks, committed atomically at the
  slot strobe under a generation counter, with cancel, abort, counters and one
  interrupt.
- Soft-bit banks for 96 CCEs per slot, written from the stream while the
  previous slot decodes.
- Up to 40 jobs per slot from 48 descriptors in 96 cycles, common search spaces
  first, identical candidates merged, and unstarted jobs retired at the slot
  deadline.
- Rate recovery at 8 soft bits per cycle and per-job code construction with
  pre-freezing and distributed-CRC tables, both overlapping the decode.
- SCL core with list size 2, 4, 8 or 16 and mother codes up to 512 bits, fast
  rate-0, rate-1, repetition and parity nodes, a two-stage path sorter and a
  CRC tracker whose early termination never changes a record.
- Job records, slot summaries and abort with a status on every job.
- PBCH decoding with known-bit aiding, up to four blocks per slot.
- Base-station build (`UCI_EN` = 1): UCI with CRC6 or CRC11 and parity-check
  bits, the triangular channel deinterleaver, and an absolute metric for DTX
  decisions. The phone build (`UCI_EN` = 0) does not build it.
- SC pre-screen in both builds (off after reset): a single-path SC decode of
  each DCI job beside the SCL core that rejects the job when its SC metric is
  too large for its confidence sum (256 P > T M), cancels the core's decode of
  a rejected job, and posts a SCREENED record with P and M.

## Running

The tests need Python 3 with the packages of `dv/requirements.txt`, Verilator,
slang, SymbiYosys with Yosys, and the simulator and synthesis tool named in
`tools/README.rst`, which gives the tools' versions and which tool runs each
step. `.ci/run` installs the packages and calls `make ci`, and a release must
also pass `make release`.

| Target | What it runs |
|---|---|
| `make ci` | `lint`, `elab` and `formal` beside `test`, `coverage`, `perf-bs-event` and `mutants` |
| `make release` | the same with `test-full`, `formal-full`, `mutants-full` and the coverage of every test, then `compare-builds` and `perf-bs` |
| `make lint`, `make elab` | Verilator -Wall and slang, and the synthesis lint, on both builds |
| `make test`, `make test-full` | the model's tests and every suite in both simulators; `make test` leaves out `dv/release_only.txt`, and `make test-plan` lists what it runs |
| `make coverage` | line, branch and cover-point coverage of the Verilator runs |
| `make formal`, `make formal-full` | the proofs of `formal/`; `make formal` leaves out `formal/release_only.txt` |
| `make mutants`, `make mutants-full` | the mutant table of `dv/mutants/`, in its CI form or whole |
| `make perf-bs`, `make perf-bs-event` | the UCI targets (`dv/perf_bs`), in both simulators or in the event simulator |
| `make bler` | the error-rate points (`BLER_ONLY=dci`, `pbch`, `dci16` or `uci` for one part) |
| `make perf-full` | the full reconfiguration stress in both builds |
| `make compare-builds` | the two builds' records of the shared cases, after `make test-full` |
| `make synth` | synthesis of the instance in both builds, failing on a negative slack, or of one build (`SYNTH_PARAMS=UCI_EN=1`) or a unit (`TOP`, `SYNTH_F`) |
| `make pnr` | for both builds: synthesis, layout with OpenROAD-flow-scripts on ASAP7, the equivalence proof of each routed netlist, the netlist tests and the sign-off check (`PNR_BUILDS=phone` or `base_station` for one) |

`make pnr` takes every block from one `syn/config.mk` and `syn/cmr_top.sdc`.
The instance has about 880,000 cells, so the requirements' limit of 40,000
allows it to be signed off unit by unit, and that is how its equivalence is
signed off: each unit is laid out alone and proved, the SCL core by its eight
sub-units, and the glue of the core and of the instance on their synthesis
netlists with their units as black boxes. The whole instance is laid out too,
as the timing sign-off of the paths between units, without a proof of its
routed netlist. The base-station build lays out again only the units that
`UCI_EN` changes (`doc/layout.rst`). The tools that run each step are listed
in `tools/README.rst`. The verification page (`doc/verification.rst`, section
Continuous integration) says what `make ci` leaves to `make release` and why.

py3gpp 0.6.0 supplies the polar tables and the encoding chain where it covers
the case (rate matching with E at least N). It has no DCI encoder, no rate
matching for E below N and a plain SC decoder, so the reference model's own
encoder covers the rest and is cross-checked against py3gpp where both work,
and the error-rate baseline is the model's floating-point CA-SCL decoder, which
is checked at L = 1 against py3gpp's SC decoder.

## Measured results

There is one row per target of the requirements and of the later-work plans
(broadcast channel, list size 16, base-station build), each from the last run
of the make target named with it. DCI and PBCH jobs are at N = 512, and decode
and slot figures are with early termination off. `make test` runs `dv/perf`
but for its long cases, which `make test-full` runs since they left `make
test`. A `dv/perf` or `dv/perf_bs` test fails when a figure misses its target,
and a missed target's test is listed as an expected failure in
`dv/known_issues.txt`. The other figures, the unit budgets and the earlier runs are in
`doc/verification.rst`, `doc/synthesis.rst` and `doc/layout.rst`.

| Target | Measured | Required | Measured by |
|---|---|---|---|
| Latency, L = 8, last soft bit to the record's last beat | 866 cycles at most (A = 140, job first in a full slot) | at most 1,000 | `make test` (`dv/perf` latency) |
| Slot of 40 jobs, L = 8 | 29,919 cycles | at most 45,000 | `make test` (`dv/perf` slot) |
| Early termination on noise-only jobs, mean cycles on / off | 0.940, **missed** (the test fails as listed); records identical | at most 0.60, bit-identical | `make test-full` (`dv/perf` et_noise) |
| Error rate, L = 8, A = 40, AL 8 / 16 | 1.07 / 1.05 times the baseline | at most 1.3 times | `make bler` |
| Reconfiguration, 200 commits and 20 aborts under traffic | passed, 4,426 and 4,402 records checked | none lost, duplicated or under the wrong generation | `make perf-full` |
| Lint, both builds | passed (`.ci/run` of commit 90bf477) | Verilator -Wall and slang clean, every waiver with a reason | `make lint` |
| Elaboration, both builds | passed (`.ci/run` of commit 90bf477) | no unintended latch, combinational loop, undriven or multiply driven net | `make elab` |
| Tests | 852 of 852 suite tests and 136 model tests passed (`make release`, commit ede1f71) | all pass | `make test-full` |
| Line / branch coverage over `rtl/` | 95.4% / 97.8% | at least 90% / 90% | `make coverage` (on commit eb67021, the Verilator runs of its CI run) |
| Cover points of the test plan | 245 of 245 hit, the 8 UCI phase points and 32 of the pre-screen among them (two races of the screen are counted outside the plan, see the known issues) | all | `make coverage` (on commit eb67021, the Verilator runs of its CI run) |
| Formal proofs | 34 of 34 tasks passed (`make release`, commit ede1f71) | all pass | `make formal-full` |
| Mutants | 68 killed, 3 proved equivalent (rows 3, 27, 41), 2 waived (rows 44, 48, whose tests ran and did not kill them) of 73, none surviving; row 21 has since left the table, its line gone with the screen's sequencer, and no row is drawn over the screen's lines yet | at most 2 waived, none surviving | `make mutants-full JOBS=3` (commit fc25df7, 27 minutes) |
| CI time | 32.3 minutes on eight cores with an empty HOME (commit eb67021: 670 suite tests, 185 model tests, 27 proofs, coverage, 72 mutant rows); 93.7 minutes pinned to two CPUs (commit 90bf477, before the pre-screen and the one-cycle reset cases, not measured since), **above** the aim | about half an hour, and well inside 120 min on two CPUs | `.ci/run` (`make ci`) |
| Synthesis at 2.5 ns, slow corner, phone / base-station build | +27.6 / +47.0 ps netlist worst slack, no failing endpoint, 829,097 / 878,563 cells (commit 6e2049e) | no negative slack | `make synth` |
| Layout sign-off, phone build | whole instance +393.5 ps WC setup, +37.9 ps WC hold, +668.8 ps BC setup, +13.8 ps BC hold, 0 DRC violations, every net routed, 927,683 cells and 90 macros; 15 units laid out alone and the 2 glues met every check and were proved (least BC hold +1.9 ps, `cmr_crc_tracker`); netlist tests passed | every net routed, no DRC violation, no negative slack at WC and BC, each routed netlist proved | `make pnr` (commit 6e2049e, 3,807 s) |
| Layout sign-off, base-station build | whole instance +337.4 ps WC setup, +8.2 ps BC hold, 0 DRC violations, 993,803 cells and 114 macros; the 8 units that `UCI_EN` changes and the 2 glues met every check and were proved (least BC hold +2.0 ps, `cmr_regs`); netlist tests passed | as for the phone build | `make pnr` (commit 6e2049e, 3,748 s) |
| PBCH latency, L = 8 | 585 cycles at most | at most 1,000 | `make test` (`dv/perf` pbch_latency) |
| PBCH decode in the SCL core, L = 8 | 469 cycles at most | within 650 | `make test` (`dv/unit/scl` pbch_budget) |
| Code constructor with known bits | 108 to 114 cycles | at most 120 | `make test` (`dv/unit/code` pbch_cycles) |
| Slot of 4 PBCH and 36 PDCCH jobs, L = 8 | 28,749 cycles at most | at most 45,000 | `make test` (`dv/perf` pbch_slot) |
| PBCH error rate, without / with SFN and half-frame bits known | 1.04 / 1.08 times, the known-bit point at -8.8 dB against -7.9 dB | at most 1.3 times, known-bit point at the lower SNR | `make bler` |
| SCL core at L = 16, (512, 64) / (512, 164) | 768 / 1,194 cycles at most | at most 1,000 / 1,400 | `make test` (`dv/unit/scl` l16_budget) |
| Latency at L = 16 | 1,270 cycles at most (A = 140) | at most 1,500 | `make test` (`dv/perf` latency_l16) |
| Slot at L = 16, A = 40 / A = 140 | 29,743 / 45,551 cycles | at most 45,000 at A = 40, A = 140 reported | `make test`, now `make test-full` (`dv/perf` slot_l16) |
| Error rate at L = 16, AL 8 / 16 | 1.02 / 1.06 times the L = 16 baseline | at most 1.3 times | `make bler` |
| Early termination at L = 16 | records identical, cycle ratio 0.947 | identical, ratio reported | `make test-full` (`dv/perf` et_noise_l16) |
| L of 8 or less against release 1.1 | SCL cycle counts identical on all 172 jobs of release 1.1, and the L = 8 rows above | release 1.1's targets and records | `make test` (`dv/unit/scl`) |
| Reconfiguration over list sizes 2, 4, 8 and 16 | all 12 switches followed by a decoded record over the two halves | every switch | `make perf-full` |
| UCI latency, L = 8 | 1,664 of 2,024 cycles (A = 53, E = 8,192), 935 of 1,072 (A = 153, E = 576) | at most 1,000 + ceil(E/8) | `make perf-bs` (`dv/perf_bs` uci_latency) |
| UCI rate recovery, last soft bit to the row pass's end (read at the unit's done, which follows it) | 1,156 of 1,184 cycles at E = 8,192, least slack 7 cycles | at most ceil(E/8) + T + 32 | `make perf-bs` (`dv/perf_bs` uci_latency, uci_slot) |
| Code constructor, UCI job | 83 to 113 cycles | at most 120 | `make test` (`dv/unit/code` uci_cycles) |
| SCL core, UCI, L = 8: PC codes / CRC11 at K = 64 / K = 164 | 314 / 498 / 790 cycles at most; shortened CRC11 codes near K = 164 up to 831, **missed** (the test fails as listed) | at most 450 / 650 / 800 | `make test` (`dv/unit/scl` uci_budget, uci_budget_short) |
| Slot of 32 UCIs, A = 53, E = 320 | 14,825 cycles (one UCI of E = 8,192: 1,666) | at most 45,000 | `make perf-bs` (`dv/perf_bs` uci_slot) |
| UCI error rate, A = 12 / 19 / 40 | 1.04 / 1.06 / 0.96 times | at most 1.3 times | `make bler` |
| Phone build against release 1.2 | the DCI and PBCH cases pass against the model's records, CYCLES included; the wider job token and node kind add flops; no comparison with release 1.2's own records is recorded | no UCI logic, every record and cycle count of release 1.2 | `make test` (`dv/top`) |
| Reconfiguration on the base-station build | passed, 4,428 and 4,428 records, 1,542 and 1,582 of them UCI | none lost, duplicated or under the wrong generation | `make perf-full` |
| Screen decode, N = 512 DCI jobs, A = 40 / 140 at AL 4, 8 and 16 | 259 / 373 cycles at most, at the unit | at most 450 | `make test` (`dv/unit/screen` budget, budget_sweep) |
| Screen cells against the SCL core's | 24,782 cells, 10.9 % of the core's 226,690, +317.5 ps at 2.5 ns | under 15 % | `make synth TOP=cmr_screen SYNTH_F=rtl/screen/screen.f` |
| Screen off: records and cycle counts of release 1.3 | the cases of `dv/top` and `dv/top_bs` pass against the model's records, CYCLES included | every record and cycle count of release 1.3 | `make test` (`dv/top`, `dv/top_bs`) |
| Noise-only rejection at the default thresholds, AL 8 / 16 | 0.99 % / 0.59 % on the model, **missed**; not measured on the RTL | at least 90 % | `make screen-model` |
| Error rate with the screen on, AL 8 / 16 | 1.09 / 1.05 times on the model (screen off 1.07 / 1.05); not measured on the RTL | at most 1.3 times | `make screen-model` |
| Default thresholds by their rule | 32, 52, 72, 76, 77 for AL 1 to 16, on at least 50,000 decoded training codewords per level | the rule of the decoding specification | `make screen-thresholds` |
