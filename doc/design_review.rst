Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan later added the
cases in the second table. Each row gives the failing case, its severity, the
fix now in the design or the reason for none, and the test or run that covers
it. Every row names the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 1
     - Slot k's tail and TLAST arrive after strobe k+1 and land at offset 0 of
       slot k+1's bank, so every later slot decodes the previous slot's soft
       bits. A spurious early TLAST, a dropped slot and a reset in mid-packet do
       the same.
     - high
     - TUSER marks the first beat and carries a slot tag. An open packet is
       ended at the strobe and its rest discarded, a beat without a start marker
       where one is expected is discarded, and late packets are discarded by tag.
     - softbit: straddle, spurious_tlast, missing_tuser, reset_mid_packet; top: framing, framing_repeat, framing_inside, reset_traffic, reset_l16
   * - 2
     - ABORT lands during expansion. Jobs appended afterwards decode the old
       bandwidth part's candidates.
     - medium
     - Abort marks whole contexts, and jobs appended later inherit the mark.
     - sched: abort_exp_1 to abort_exp_96; top: abort
   * - 3
     - The sink stalls for eight slots and every dropped slot owes a summary, so
       summary storage is unbounded.
     - medium
     - Dropped slots are counted in one overrun entry per context and posted as
       one summary.
     - sched: overrun_two_entries; top: overrun_stall
   * - 4
     - A multi-beat DCI record is half in a full FIFO when ABORT lands.
     - medium
     - Records enter the FIFO whole in one cycle, and the abort check is made in
       that cycle.
     - result: abort; top: abort_fifo_full, abort_finish, abort_points_l16
   * - 5
     - A strobe 100 cycles after the last one applies a commit while expansion
       still reads the descriptors, mixing generations in one slot.
     - low
     - Expansion takes 96 cycles and a strobe during it drops the slot with the
       commit left pending.
     - sched: strobe_commit; top: overrun, commit_timing
   * - 6
     - TLAST comes before expansion ends, job 0 starts, and a later UE-specific
       descriptor ORs C-RNTI into a job that has already left.
     - high
     - Jobs may be prepared early, but the core starts a job only after
       expansion and reads the merged mask then.
     - sched: merge_short_packet; top: merge_short
   * - 7
     - The early-termination target of 60 % cannot be met exactly, because for
       A = 40 at N = 512 the first CRC rows are decided at u positions 445, 477
       and 489.
     - high
     - None keeps outputs bit-identical. The target is measured as stated and a
       miss is listed with its figure.
     - perf: et_noise (ratio 0.940, target missed and listed), et_first_crc; scl: early_term
   * - 8
     - Latency counted from the slot's TLAST with one-port banks makes a job at
       CCE 0 wait over 1,000 cycles.
     - high
     - Rate recovery follows the write pointer in the same bank, and latency is
       counted from the job's own last soft bit.
     - perf: latency
   * - 9
     - At K = 164 three-cycle loops need 890 to 930 cycles and miss the latency
       target.
     - high
     - 800-cycle core budget with two-cycle step and decision loops and rate-1
       and parity nodes of up to 32 bits.
     - scl: budget (498 and 790 cycles)
   * - 10
     - py3gpp has no DCI encoder, partial rate matching and an SC decoder, so a
       bound against it would pass a broken list decoder.
     - high
     - Tables and the E >= N chain come from py3gpp. The model's own encoder
       covers the rest and is cross-checked where both work. The error-rate
       baseline is the model's floating-point CA-SCL decoder.
     - model: test_encoder_against_py3gpp_at_512, test_rate_matching_against_py3gpp_below_512, test_list_of_one_equals_py3gpp_sc; make bler
   * - 11
     - Ten thousand decodes do not fit the per-landing test time.
     - medium
     - The error-rate run is its own make target, and make test runs a fixed
       subset.
     - make bler; perf: bler_subset in make test
   * - 12
     - The decode cycle count differs with early termination on and off, so
       "every output bit-identical" cannot hold literally.
     - low
     - The identity covers every record field except CYCLES.
     - perf: et_noise and et_first_crc compare every record field on and off

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 1
     - Soft bits cannot be descrambled before storage. An AL 2 candidate at CCE
       0 and an AL 1 candidate at CCE 1 need c(108) and c(0) for the same soft
       bit, and search spaces may use different seeds.
     - high
     - The stream carries scrambled soft bits. Rate recovery descrambles each
       job from c(0) at its own first soft bit with the c_init of the
       descriptor's seed, and merging compares c_init too.
     - rate: al_sweep, boundaries; top: expansion, overlap_scramble
   * - 2
     - A packet that starts after the next strobe is written as the next slot's
       data, and every later slot shifts by one until reset.
     - high
     - TUSER carries the low four bits of the slot number. Late packets are
       discarded, early ones held until their strobe, and a start marker ends
       any discard.
     - softbit: late_tag, early_tag, duplicate; top: framing
   * - 3
     - With strong soft bits and 60 inverted positions at AL 16, the penalty of
       the first rate-0 node exceeds 4095, every later candidate ties at the
       saturated metric, and survivors are picked by index.
     - high
     - Candidate metrics are exact. Survivors are stored as their distance to
       the best candidate, and the subtracted amount accumulates in a 24-bit
       offset that the reported metric includes.
     - sorter: directed; top: metric_saturation
   * - 4
     - The RNTI was compared least significant bit first, which misses every
       RNTI that is not a bit palindrome while an encoder written from the same
       rule agrees.
     - high
     - CRC row j (8 to 23) is compared with RNTI bit 23-j. The model's CRC is
       cross-checked against py3gpp's CRC with the RNTI as its mask, an
       independent implementation, using RNTI 0x4601.
     - model: test_dci_crc_against_py3gpp, test_rnti_scrambles_msb_first; tracker: directed; top: rnti_bit_order and the CRC invariant of every top-level and perf test
   * - 5
     - Shadow writes made while a commit is pending are copied with it, so a
       never-committed mix of two configurations becomes active.
     - medium
     - Shadow writes are refused with PSLVERR while COMMIT_PENDING is set, and
       CANCEL withdraws a pending commit.
     - regs: commit; top: commit_timing, commit_at_boundary, commit_race
   * - 6
     - One overrun entry cannot hold two separate runs of dropped slots that
       straddle an opened slot.
     - medium
     - One overrun entry per context, for the drops that follow its slot, posted
       after its summary. The context is released only after both.
     - sched: overrun_two_entries; top: overrun

Broadcast channel path
----------------------

The plan of the broadcast channel path was reviewed the same way before its
design work. Its rows continue the numbering of the first review.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 13
     - N_ID = 2, L_max 8, SFN = 8, every SFN bit and the half-frame bit known.
       SFN bit 3 goes to CRC-input position 10, whose chip c(8) is 1, so its
       transmitted value is 0. Restoring the asserted value 1 and then
       descrambling reports SFN bit 3 as 0 with the CRC passed, and adding the
       asserted value's CRC column to the syndrome makes the true path fail.
     - high
     - The transmitted value (asserted value XOR its chip) is used for the
       flip pattern, the initial syndrome and the restore, never the asserted
       value.
     - model: test_review_row_13_transmitted_known_value; code, scl: pbch_chips;
       result: pbch; top: pbch_known_chips (payload checked against the model
       and py3gpp's BCH decoder)
   * - 14
     - A PBCH job is decoded after the commit at the next strobe changes the
       known SFN values or N_ID, and the snapshot has no PBCH fields, so the job
       mixes two generations while its record names one.
     - medium
     - The PBCH fields are part of the slot context's snapshot, and the chips,
       known values, mask and L_max of a job live in its constructor buffer
       until the result unit releases it.
     - top: pbch_commit_race (each record's payload and generation checked);
       sched: pbch_random_commits
   * - 15
     - Case B with 15 kHz data puts four SS/PBCH blocks in one slot, and FR2
       case E eight, which two descriptors cannot cover.
     - medium
     - Four PBCH descriptors, and the host chooses which blocks to decode when
       a slot holds more.
     - top: pbch_full_list; perf: pbch_slot (the slot budget)
   * - 16
     - A CORESET of all 96 CCE units plus one SS/PBCH block needs 11,232 soft
       bits against a bank of 10,368, so beats past the bank are dropped.
     - medium
     - PBCH soft bits share the 96 units of a bank. At most 56 non-overlapping
       CCEs of CORESET per slot plus four blocks (32 units) fit, and the
       interface specification states the shared capacity.
     - top: pbch_fill_bank
   * - 17
     - PBCH jobs placed first delay a common-search-space DCI whose soft bits
       come first by two PBCH decodes, and appending them in cycles of their
       own makes expansion 98 cycles.
     - medium
     - PBCH jobs are appended after the UE-specific pass within the 96-cycle
       bound, with their entries reserved from the start, so a full list skips
       PDCCH pairs and never a PBCH job.
     - sched: pbch_expand (list final at 99 cycles after the strobe); top:
       pbch_full_list (order, skips, expansion time); perf: pbch_latency (a CSS DCI's latency with four PBCH jobs in the slot)

List size 16
------------

The plan for list size 16 was reviewed in the same way by one reviewer working
concrete cases through it. Its recount of the L = 16 budgets (about 700 cycles
for (512, 64), 1,080 for (512, 164) and 28,000 for a slot of 40 jobs at A = 40)
held against the targets.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 18
     - Slot k runs at L = 16 and reaches its deadline with two jobs started.
       At strobe k+1 firmware commits L = 8 with the L = 8 guard, and slot k's
       deadline is loaded with the new guard, so its L = 16 jobs finish about
       1,200 cycles after strobe k+2, which finds the context busy and drops
       slot k+2. The switch from 8 to 16 retires jobs that would have finished.
     - high
     - Slot k's deadline uses the DEADLINE_GUARD of slot k's own snapshot, with
       CYCLES_PER_MS and MU of the bank in force from strobe k+1.
     - top: deadline_guard_down, deadline_guard_up (no overrun, every record
       checked); sched: deadline_switch_16_to_8, deadline_switch_8_to_16 and
       their late forms
   * - 19
     - One 8-LLR word per bank and address makes an L = 8 f step at stage 8
       read two words of the same bank per beat, about 32 cycles instead of
       17, which breaks the identical L = 8 cycle counts and the latency
       target.
     - high
     - Release 1.1's two RAMs (lower and upper half of each stage vector) keep
       their organization and gain a second tile set for slots 8 to 15. At
       L = 16 a beat is read once and the held read data serves the second
       half.
     - scl: cycle_rule (core cycles at L of 8 or less equal to release 1.1's
       recorded counts on the same jobs) and budget
   * - 20
     - Every sort fed from the PEs waits one cycle for the second half's
       candidates, which the plan did not count.
     - low
     - The cycle rule counts one extra cycle for every beat at L = 16, the
       beat that feeds a sort included, and two cycles for every extra round.
     - scl: cycle_rule (cycles at L = 16 against the model's count from the
       node list)
   * - 21
     - The 32-to-16 sorter's second stage with a 31-input count, compaction
       and a 12-bit subtract in series takes about 2.45 to 2.7 ns against
       2.5 ns.
     - medium
     - The best candidate is the row of the compare matrix that wins all its
       comparisons. Stage 1 marks it and registers the mark, and its metric is
       subtracted in parallel with the rank count, before compaction.
     - synthesis of the sorter (doc/synthesis.rst), sorter proof
       sorter_select at L = 16, sorter: directed_l16, ties_l16, random_l16,
       sparse_l16
   * - 22
     - The rule "move partial sums behind pointers if the copy more than
       doubles per slot" cannot decide, because the copy grows 1.9 to 2.1
       times, while each parent select fans out to about 675 multiplexers
       inside the two-cycle decision loop.
     - medium
     - Decided on the cells of the copy logic (at most 100,000) and the slack
       of the path from the sorter through the select fan-out into the flops
       at 2.5 ns.
     - synthesis of the SCL core at L = 16 (doc/synthesis.rst)
   * - 23
     - Numerology 3, 36 PDCCH jobs of A = 140 and four PBCH jobs at L = 16:
       PBCH jobs come last and, at the core budget, are retired at the
       deadline slot after slot.
     - low
     - PBCH jobs stay last. The interface specification states the load under
       which all four PBCH jobs still finish at each list size.
     - top: heavy_l16 (retirement order and records against the model)

Uplink control channel, base-station build
------------------------------------------

The plan for the base-station build was reviewed in the same way by one
reviewer working concrete cases through it (ordinary decodes, limits and mode
changes, budgets). The NR rules it states, the job-list capacity, the
expansion bound and the slot budget were recomputed and hold.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 24
     - A = 12, E = 600, noise only, L = 8. The last sort subtracts the best
       candidate's metric, so the best path ends at metric 0 and, when it
       passes CRC6 (about 1.6% of such decodes), is reported found with the
       metric of a clean UCI. The host has nothing to set a DTX threshold on.
     - high
     - The UCI record carries the absolute metric: the per-job sum of the
       metrics the sorts subtracted plus the path's stored metric, saturated
       to 16 bits. DCI and PBCH records are unchanged.
     - model: test_uci (noise-only against clean, early termination on and
       off); scl: uci_noise, uci_et; result: uci (saturation); top_bs:
       uci_noise (noise-only and clean UCIs against the model)
   * - 25
     - Numerology 3, L = 8, a UCI of E = 8,192 starts rate recovery one cycle
       before its deadline while the sink stalls. Staging, row pass, decode
       and posting end past strobe k+2, which drops slot k+2.
     - medium
     - The interface specification gives DEADLINE_GUARD values for the
       base-station build that cover such a UCI.
     - perf_bs: uci_deadline and uci_deadline_l16 (a UCI of E = 8,192 that
       reads its first soft bit one cycle before its deadline, the sink held,
       and the next slot opening, records against the model)
   * - 26
     - A = 53, E = 8,192, N = 512, T = 128. Nearly every row of the triangle
       starts off a multiple of eight, so without realignment the row pass
       doubles to about 2,150 cycles and the latency target is missed.
     - medium
     - A realigning buffer hands the combining pass groups of e aligned to
       multiples of eight at eight per cycle.
     - rate: uci_cycles (row pass at E = 8,192 against ceil(E/8) + T + 32);
       perf_bs: uci_latency (latency and rate recovery end at the instance,
       E = 8,192 at A = 12, 19, 20 and 53), uci_slot
   * - 27
     - E = 8,192 gives a triangle of 8,256 cells. With banks skewed by row
       plus column the fullest bank holds 1,088 cells, so 8 x 1,024 entries
       overflow.
     - low
     - The staging memory is 8 x 1,088 soft bits with a table of row start
       addresses.
     - rate: uci_triangle (E = 8,192 and every T boundary); proof
       staging_banks
   * - 28
     - An idle instance with one UCI of E = 8,192 at offset 0. Appended after
       the PDCCH passes, the UCI job starts at cycle 97 to 128 and its staging
       copy never catches up with the stream. A = 153, E = 576 as descriptor
       31 misses the latency target by pipeline delay.
     - medium
     - UCI jobs are appended first, several per cycle, and may start decoding
       before expansion ends. An empty UCI table costs expansion no cycle.
     - sched: uci_expand_order, uci_merge_fast (early core start); proofs
       sched (UCI tasks) and expand_uci; top_bs: the phone build's cases on
       the base-station build with no UCI descriptor (records and CYCLES of
       the phone build); perf_bs: uci_latency (A = 153, E = 576 and the other
       codes as descriptor 0 and 31 of 32 VALID descriptors)

SC pre-screen
-------------

The plan for the SC pre-screen was reviewed in the same way by one reviewer
working concrete cases through it (ordinary decodes, races between the screen
and the core, budgets). Rows without a proof or RTL measurement yet say so,
and the known-issues page lists them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 29
     - Screen on, L = 8, early termination on, idle instance, a noise-only
       A = 40 job in buffer A. Every path dies near cycle 390 and the core's
       end releases A, so rate recovery refills A with job k + 2 while the
       screen still walks job k. A reject also freed A while the cancelled
       core was still flushing, and the table set before extraction.
     - high
     - Each buffer pair keeps one busy flag per reader (screen, core, result
       unit) and is refilled only when all are clear.
     - sched: the ``screen_*`` tests and the sequencer's assertions on
       refill; top: screen_races (early termination before the verdict).
       The proof asked for is not written yet
   * - 30
     - Idle instance. The core and the screen take the same filled job in the
       same cycle and both read the channel LLR buffer, which serves one read
       address a cycle, so either the core waits and its CYCLES change, or
       the screen's budget absorbs the core's reads. The code tables gain the
       same second reader.
     - medium
     - The LLR buffers give the screen a read port of its own (32 LLRs a
       cycle), and the screen reads the constructor's tables through its own
       multiplexers. The core never waits for the screen.
     - rate: screen_port; screen: budget and budget_sweep (at most 373
       cycles at N = 512); top: screen_mixed and screen_lists (CYCLES of
       passed jobs equal to those with the screen off)
   * - 31
     - Noise-only slot with the screen on. The core starts nearly every job
       and the reject cancels it, while the result unit waited for a core
       result that a cancelled job never has, so the first reject stalled the
       record stream.
     - medium
     - The core returns a cancel token in place of its result, and the
       result unit posts SCREENED once the verdict and, where the core
       started the job, its result or cancel token are known.
     - scl: cancel and cancel_backpressure; result: the ``screen_*`` tests;
       top: screen_races and screen_race_sweep. The noise-only slot figure
       is not measured yet
   * - 32
     - Baseline near 1e-2 on 5,000 realizations. A screen-off instance at
       1.22 times plus the five decodable blocks that a 0.1 % false-rejection
       rule admits on average fails the 1.3 times target in about 7 % of
       draws.
     - medium
     - The default thresholds allow at most 0.02 % rejections of codewords
       that the bit-exact L = 8 model decodes, on at least 50,000 training
       codewords per level, and the screen-off ratio is reported beside the
       screen-on one.
     - ``make screen-thresholds`` (the rule's run, seeds named in the
       generator) and ``make screen-model`` (the screen-on points on the
       model). ``make bler`` has no screen-on points yet
   * - 33
     - L = 16, numerology 3, 36 mostly noise PDCCH jobs of A = 140 and four
       PBCH jobs. With the screen on, rejects free the core early and the PBCH
       jobs, retired at the deadline with it off, post real results.
     - low
     - The record identity holds for jobs that start under both settings, and
       deadline-load tests give one expectation for each SCREEN_EN value.
     - top: heavy_l16 (screen off) and screen_heavy_l16 (screen on), each
       against its own expectation
