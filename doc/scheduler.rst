Scheduler
=========

The scheduler (``cmr_sched``) owns the two slot contexts. At every slot strobe
it decides whether the slot opens, takes the configuration snapshot, expands
the active descriptors into the slot's job list and then hands the jobs out in
order: to rate recovery and the code constructor, to the SC pre-screen and
the SCL core, and as close tokens to the result unit. It also keeps each slot's deadline, the abort flags
and the dropped-slot (overrun) entries.

It is built from five modules:

========================= ===========================================================
Module                    Contents
========================= ===========================================================
``cmr_sched_slots``       strobe acceptance, sequence numbers, busy flags, snapshot,
                          deadline counters and preparation stop flags, abort
                          flags, overrun entries, beat count
``cmr_sched_expand``      descriptor walk, three-stage merge pipeline, PBCH jobs,
                          job lists of both contexts (flops), skipped-pair counts
``cmr_sched_uci``         UCI pass of the base-station build: group walk, K, PC
                          bits, N and the out-of-range tests
``cmr_sched_seq``         in-order issue, buffer pairs with a busy flag per reader,
                          screen and core start, verdict relay, drop and cancel,
                          close tokens
``cmr_sched_close_queue`` four-entry queue of close tokens to the result unit
========================= ===========================================================

Ports
-----

The ports are those of the instantiation in ``cmr_top``. The parameter
``UCI_EN`` (default 0) builds the UCI pass and the UCI fields of the job lists.
With it at 0 neither exists and ``i_active_uci`` is unused.

================== ==== ==================================================================
Port               Dir  Meaning
================== ==== ==================================================================
i_slot_strobe      in   slot boundary pulse
o_slot_accept      out  the strobe opens a slot (combinational, strobe cycle only)
o_open_ctx         out  context that the next opened slot takes
o_strobe_seq       out  sequence number that the strobe of this cycle starts
o_slot_seq         out  sequence number of the latest strobe
i_active           in   active bank of the register file
i_active_uci       in   active UCI table (``uci_bank_t``), zero when left open
i_generation       in   active generation
i_abort_req        in   one-cycle ABORT request
o_ctx_cfg          out  per-context snapshot (generation, sequence number, globals, RNTIs)
o_ctx_aborted      out  per-context abort flag, held until the context is released
o_ctx_busy         out  per-context busy flag
o_abort_busy       out  an abort waits for its contexts to be released
i_sb_frozen        in   per-context packet ended
i_sb_short         in   per-context packet ended short or was missing
i_disc_open        in   one beat discarded, counted in the next summary
i_disc_drop        in   one beat discarded for a dropped slot
o_prep_start       out  preparation start pulse
o_prep_job         out  preparation token
i_rr_ready         in   rate recovery can take a token
i_rr_done          in   rate recovery is done with its oldest token
i_cc_ready         in   code constructor can take a token
i_cc_done          in   code constructor is done with its oldest token
o_scr_start        out  screen start pulse
o_scr_job          out  screen token (``buf_sel`` selects LLR buffer and table set)
i_scr_ready        in   screen can take a token
i_verdict_valid    in   screen verdict pulse, in job order
i_verdict          in   screen verdict (``verdict_t``)
o_verdict_valid    out  verdict relay pulse to the result unit, in the verdict's cycle
o_verdict          out  relayed verdict with ``core_res`` (``verdict_rel_t``)
o_core_start       out  core start pulse
o_core_job         out  core token with the final RNTI mask
i_core_ready       in   core can take a token
o_core_cancel      out  cancel pulse for the job in the core
i_core_res_valid   in   the core presents its result (its ``o_res_valid``)
i_core_llr_release in   the started job's LLR buffer is no longer read
o_close_valid      out  close token valid
i_close_ready      in   result unit takes the close token
o_close            out  close token
o_close_dec        out  decoded fields of the close token (``close_dec_t``), from registers
i_res_cc_release   in   code-table buffer of the oldest token is free
i_ctx_free         in   per-context release after its last record
o_overrun          out  per-context overrun entry
o_events           out  event pulses for the register file
================== ==== ==================================================================

Slots and the snapshot
----------------------

Slots open alternately in A and B, starting with A. A strobe is accepted
combinationally when the context it needs is free (its busy flag is a
register, so a context released in cycle t is free from t+1) and no expansion
is running. The register file applies a pending commit at the end of an
accepting strobe cycle, so we take the snapshot and read the first descriptor
in the next cycle, from the updated active bank. The snapshot holds the
generation, the sequence number, the global settings, the RNTI table and the
PBCH configuration (N_ID, L_max and the known bits). Nothing but an accepted strobe
can change the active bank, and no strobe is accepted during the 96 expansion
cycles (96 + G in the base-station build), so every job of a slot sees one bank.

For a strobe in cycle s the timing is:

========== =========================================================
Cycle      Event
========== =========================================================
s          strobe, ``o_slot_accept``, busy flag set at the clock edge
s+1        snapshot, descriptor 0 of the CSS pass read
s+4        first job visible to the sequencer, earliest preparation
s+48       last descriptor of the CSS pass read
s+96       last descriptor of the second pass read
s+97       first cycle in which a strobe can open a slot again
s+98       last descriptor's appends and the PBCH jobs written
s+99       job list final, earliest core start
========== =========================================================

Expansion
---------

Expansion reads one descriptor per cycle, 48 in the CSS pass and 48 in the
UE-specific pass. A descriptor outside the current pass, or one without VALID,
still takes its cycle, so the length is always 96. Each descriptor gives up to
four (candidate, size) pairs, which go through three stages:

========= ==================================================================
Stage     Work
========= ==================================================================
0         read descriptor, size table and the seed's c_init, apply the skip
          rules, find repeated size values within the descriptor
1         compare the pairs with the 40 list entries (the CCE, AL and c_init
          part once per entry, A per pair) and with the new pairs of the
          previous descriptor, mark the new pairs and rank them in size
          order, compute N for each pair
2         append the new pairs by rank, merge the others, count skips, write
          the list
========= ==================================================================

A pair is new when it passes the skip rules, is the first of its A value in
the descriptor, and matches neither a list entry nor a new pair of the
previous descriptor. Stage 1 registers this flag together with the rank of
each new pair (0 to 3), so stage 2 takes the append decision from registers
only: rank k is written to entry count + k unless that entry is at or past
the reservation (see PBCH jobs). Nothing in the write enables of the job list
depends on the skip rules or on the previous descriptor's outcome, which keeps
that path short.

Stage 1 compares against the list as it stands, which does not yet hold the
appends of the descriptor one cycle ahead. That descriptor is in stage 2 in
the same cycle, so stage 1 compares against its new pairs in the stage-2
registers instead. Whether such a pair was appended is known one cycle later,
from the stage-2 append flags that are kept for it. If it was, the matching
pair merges into the job index that the pair got. If it was not, the pair had
found the list full at 40 - P jobs, and the matching pair is skipped, as it
would be as a new pair, because no later pair of the slot finds room either.

Within a descriptor every pair has the same candidate and c_init. A second
pair with the same A value therefore has the same outcome as the first:
both are skipped, or the second merges into whatever the first merged into or
appended. The OR of the same RNTI mask changes nothing, so we only have to
count the second pair as skipped when the first one was skipped. New pairs get
consecutive job indices in size order. A pair whose index would be 40 or more
is skipped, which can happen in the middle of a descriptor.

Example, with the size table (30, 20, 20, 30), 39 jobs in the list and a
descriptor selecting all four sizes: size 0 (A = 30) is appended as job 39,
size 1 (A = 20) would be job 40 and is skipped, size 2 repeats size 1 and is
skipped too, and size 3 repeats size 0 and merges into job 39. The slot ends
with 40 jobs and two more skipped pairs.

The job list of each context is 40 flop entries holding the descriptor index,
CSS flag, first CCE, AL code, size index, A, log2 N, c_init and RNTI mask. The
skipped pairs of a descriptor are counted in the context's skip count at once,
and the ``err_skip`` event is sent one pulse per cycle from a backlog counter
(12 bits, saturating), so PAIRS_SKIPPED can follow expansion by up to a few
hundred cycles.

PBCH jobs
---------

Every PBCH descriptor with VALID set becomes one job, placed behind all the
PDCCH jobs of the slot and in descriptor order. PBCH jobs take no expansion
cycle of their own. Their P entries (P = number of valid PBCH descriptors) are
reserved when the walk starts, so a PDCCH pair is skipped, and counted as
skipped, once the list holds 40 - P jobs. Then the PBCH jobs are written in
the stage-2 cycle of the last descriptor, right behind whatever that
descriptor appends, and the list is final at s+99 as before. A PBCH job is
never merged: no PDCCH pair is compared with it, because it enters the list
after the last compare, and two PBCH descriptors with the same CCE and V still
give two jobs.

The walk copies the PBCH descriptors of the active bank into registers, with
the valid ones packed in descriptor order, and holds them when the walk ends.
The next walk can start at s+98, while stage 2 of this one still needs them,
and only then does it overwrite the copy. The reservation is applied in stage
1: instead of comparing the list length with 40 - k for the k-th new pair of a
descriptor, stage 1 compares it with 40 - P - k and passes four flags to stage
2, where rank k is appended if it exists and none of the flags 0 to k is set.
The appended ranks are therefore always 0 to m - 1 for some m. The PBCH write
enables take the list length after the last descriptor's appends from the
one-hot length and m (0 to 4).

A PBCH job's entry and token hold:

============== =========================================================
Field          Value
============== =========================================================
desc           PBCH descriptor index (0 to 3)
css            0
cce            the descriptor's CCE
al             3 (eight CCE units, E = 864)
size_idx       0
a, k, n_log    32, 56, 9
cinit          N_ID
rnti_mask      8'h01
pbch           1
v              the descriptor's V, with bit 2 cleared at L_max 4
============== =========================================================

PDCCH tokens carry ``pbch`` = 0 and ``v`` = 0. The sequencer, the deadline and
abort handling and the summary treat PBCH jobs as any other job: they are
prepared, retired (DEADLINE or ABORTED) and counted in the summary's job count
in job order.

Example, with four valid PBCH descriptors and descriptors that would give 37
PDCCH jobs: the 36th PDCCH job fills the reserved limit, the 37th pair is
skipped, and the PBCH jobs become jobs 36 to 39. With P = 2 the same
descriptors give 37 PDCCH jobs and PBCH jobs 37 and 38.

Issue
-----

The sequencer walks the slots in the order they opened and each slot's jobs in
job order. In each cycle it does at most one of these for the current slot:

* starts preparation of the next job (``o_prep_start`` and a ``CLOSE_DECODE``
  token), when rate recovery and the constructor are ready, LLR buffer and
  code-table buffer ``buf_sel`` are both free, the close queue has room, the
  slot is not aborted and its preparation is not stopped for the deadline
  (see Deadline),
* retires the next job with ``CLOSE_RETIRE`` (ABORTED when the slot is aborted,
  otherwise DEADLINE), when the slot is aborted or past its deadline,
* issues ``CLOSE_SUMMARY`` once every job has its close token, expansion has
  ended and the packet is frozen, and then moves on to the next slot.

The token fields are K = A + 24, E = 108 x AL and log2 N (computed in stage 1
and stored in the list), c_init, ``pbch`` and ``v`` from the list entry, list
size and early termination from the snapshot, and ``buf_sel``, which toggles
with every prepared token. The ``screen`` flag is set when the slot's snapshot
has SCREEN_EN and the job is neither a PBCH nor a UCI job.

Each buffer pair (channel LLR buffer and code-table set ``buf_sel``) holds the
job prepared into it until every reader of that job is done, and preparation
takes pair ``buf_sel`` only when it is free. Preparation can run back to back,
so at most two jobs hold buffers at any time, and when both pairs are held the
older job is the one in pair ``buf_sel``, because that is the pair to be filled
next. Each pair keeps these flags, all registers:

================ ================================================================
Flag             Set and cleared
================ ================================================================
fill done        one for rate recovery and one for the constructor, set by
                 ``i_rr_done`` and ``i_cc_done``, which go to the oldest job whose
                 flag is still clear
screen reader    set at preparation of a screened job, cleared by its verdict
core reader      set at preparation, cleared by the LLR release of the started
                 job, or by a reject that drops the job before its start
core decoding    set at the core start, cleared when ``i_core_res_valid`` shows
                 the job's result
result reader    set at preparation, cleared by ``i_res_cc_release``, which
                 comes once per job in preparation order
================ ================================================================

The pair is free when its screen, core and result reader flags are all clear.
With the screen off only the core and result flags are ever set, and they
follow exactly the LLR and code-table busy flags of release 1.3, so every
preparation and core start happens in the same cycle as before.

The core starts the oldest job whose core reader is still waiting, once both
fills are done, the core is ready and the job's slot has ended expansion. It
does not wait for a pending verdict. The RNTI mask of ``o_core_job`` is read
from the job list in that cycle, so it holds every merge of the slot.

The summary token carries the slot's job count and skip count and the beats
discarded since the previous summary, including a beat of the same cycle.

Screen and verdicts
-------------------

The screen takes the oldest prepared job that needs screening and has not
been screened yet, as soon as ``i_scr_ready`` is high and both fills of that
job are done. It does not wait for the end of expansion, because the verdict
does not depend on the RNTI mask. A younger job never passes an older one
that still waits for the screen. Exempt jobs (``screen`` clear) are skipped.

Verdicts come in job order, so a verdict belongs to the oldest job with its
screen reader set. The sequencer clears that flag and relays the verdict
combinationally on ``o_verdict_valid`` and ``o_verdict`` in the same cycle.
``core_res`` is 0 exactly when the verdict rejects a job that the core has not
started, and 1 otherwise. A reject has one of these effects:

=============================================== ============================================
Case                                            Sequencer action
=============================================== ============================================
job waiting for the core                        dropped: its core reader is cleared, the
                                                core never starts it, ``core_res`` = 0
job that the core would start in the verdict's  the reject wins: the job is dropped and the
cycle                                           core starts nothing in that cycle
                                                (``core_res`` = 0). A younger job can start
                                                from the next cycle.
job in the core, its result not yet shown       ``o_core_cancel`` in the verdict's cycle,
                                                ``core_res`` = 1
job in the core, result shown in that cycle     nothing is cancelled, ``core_res`` = 1
or earlier
=============================================== ============================================

We let the reject win over a start in the same cycle because the start would
only cost the core a flush for a job whose record is already known. The price
is one cycle of the core for the next job, and only in that coincidence. A
pass never delays a start. The cancel is combinational from the verdict, so the
core sees it while it still holds the job. A cancelled job still ends with an
LLR release and a core result (the cancel token), so its core reader and the
result unit's wait end as for any other job.

Aborts, the deadline and reset keep their rules. A job of an aborted context is
still screened if it was prepared, and the screen ends it within a few cycles
with a pass, so that the result unit gets its verdict and posts ABORTED. A job
that the deadline retires is never prepared, so it is never screened. A reset
clears every flag together with the screen, so no verdict of a job from before
the reset can arrive after it.

For example, with both pairs free, job 0 is prepared into pair 0 in cycle t and
its fills are done in t + 30. The screen and, once expansion has ended, the
core start it. If the verdict rejects it in t + 300 while the core decodes, the
sequencer pulses ``o_core_cancel`` in t + 300 and relays the verdict with
``core_res`` = 1. Pair 0 is free once the core has released the LLR buffer
after its flush and the result unit has posted SCREENED and released the
tables. Job 1 in pair 1, filled meanwhile, starts as soon as the core is ready
again.

Deadline
--------

The deadline of a slot is loaded in the cycle after the next strobe (opened or
dropped) as (CYCLES_PER_MS >> MU) - DEADLINE_GUARD. CYCLES_PER_MS and MU come
from the active bank of that cycle, so a commit applied at that strobe counts,
and DEADLINE_GUARD comes from the slot's own snapshot in its context. A guard
written for a new list size therefore never shortens or stretches the deadline
of a slot decoded at the old one. A value below 1 counts as 0. For a
strobe in cycle s and a value V the slot is past its deadline from cycle
X = s + 2 + V on, and the sequencer then retires the rest of its jobs one per
cycle, including jobs that expansion appends later.

A job has started once its soft bits have begun to be read. Rate recovery
pulses the soft-bit read start exactly one cycle after ``o_prep_start``, so a
job prepared in cycle t starts in t + 1, and preparation of the slot must stop
from X - 1 on. Each context keeps a stop flag for this, a register that is set
when the counter reaches 1 (or is loaded with 1 or less) and cleared when the
context is released. The flag is a register so that the issue decision does
not wait for a counter compare. In the load cycle s + 1 the new value comes
from the bank too late for the issue decision, so the context is held for
that cycle whatever its value. That costs at most one cycle of preparation
per strobe.

========== ================================================================
Cycle      Deadline of the previous slot (V = 1 as the example)
========== ================================================================
s          strobe k+1
s+1        value loaded, preparation of slot k held
s+2        counter at 1, stop flag set, no preparation
s+3 = X    slot k past its deadline, first ``CLOSE_RETIRE`` with DEADLINE
========== ================================================================

With V = 1 the rule would still allow a preparation in s + 1, but the
load-cycle hold takes it out, so the last job of the slot to start is one
prepared in the strobe cycle.

Abort
-----

``i_abort_req`` marks every context that was busy before the cycle, so a slot
opened by a strobe in the same cycle is not marked. The flag is held until the
context is released. In the request cycle itself the sequencer already treats
the marked contexts as aborted, so a job retired in that cycle, and every later
one, is ABORTED even if the deadline expires in the same cycle. Jobs already
prepared keep flowing, and the core and result unit end them early.

``o_abort_busy`` rises in the cycle after the request and falls once every
context marked by this or an earlier request has been released, with one
``abort_done`` event in that cycle. With no context busy, the event comes in the cycle after the request.
An aborted slot still waits for its packet to end before its summary.

Dropped slots
-------------

A strobe that cannot open its slot adds the slot to the overrun entry of the
context of the latest opened slot: the first sequence number, the number of
slots and the beats discarded for them (``i_disc_drop``). Both counts saturate
at 16 bits. A drop can only happen while that context is busy, because it
holds the newest slot. The result unit posts the entry after the context's
summary and releases the context, which clears the entry. A beat of a dropped
slot that arrives in or after the release cycle goes to the next summary's
beat count, so no beat is lost.

Example: slot 10 is in B and slot 11 in A, and the sink stalls. Strobe 12 needs
B, which still holds slot 10, so slot 12 joins A's entry. Once slot 10's
summary is posted and B is released, strobe 13 opens B. Strobe 14 needs A,
which still holds slot 11, so it joins B's entry. Two overrun summaries follow,
one after slot 11's summary and one after slot 13's.

UCI jobs
--------

In the base-station build (``UCI_EN`` = 1) expansion starts with the UCI pass.
Each cycle of the pass takes the lowest group of four descriptors (4g to 4g + 3)
that holds a VALID one and has not been taken yet. The groups that hold a
VALID descriptor are found in the first cycle of the walk, from the active
table that the strobe's commit has just updated, and are kept in an 8-bit
register, so a group without one costs no cycle. The descriptor walk is held
at descriptor 0 of the CSS pass while the pass runs. Expansion therefore takes
96 + G cycles, and a strobe in any of them is dropped.

The UCI pass runs through the same three stages as a descriptor and writes
the list in the stage-2 cycle of its group, so the list length and the PBCH
reservation see the UCI jobs exactly as they see PDCCH appends:

========= ==================================================================
Stage     Work
========= ==================================================================
0         pick the group, pack its VALID descriptors by rank
1         K = A + 6 (A up to 19) or A + 11, n_PC, n_PC^wm, log2 N by
          ``n_log_of`` with n_max 10 and the out-of-range tests
2         append the group's jobs at count to count + 3, no compare
========= ==================================================================

Stage 1 needs no divider or subtraction. E - K + 3 > 192 is tested as
E + 3 > K + 192, and the soft-bit end as 4 START + E > 10,368 with one 15-bit
adder. The N test is the compare of the stage-1 result with 9, made in stage 2.

For a strobe in cycle s with G groups:

============= ===========================================================
Cycle         Event
============= ===========================================================
s+1 to s+G    UCI groups read
s+4           first UCI job visible to the sequencer, earliest preparation
s+G+1         descriptor 0 of the CSS pass read
s+96+G        last descriptor of the second pass read
s+97+G        first cycle in which a strobe can open a slot again
s+99+G        job list final, earliest core start of a PDCCH or PBCH job
============= ===========================================================

UCI jobs count among the slot's jobs, so the PDCCH limit of 40 - P applies to
UCI and PDCCH jobs together. With 32 UCI and four PBCH jobs four PDCCH jobs
still fit and every further pair is skipped. A UCI job is never merged. The
first 32 entries of each list carry a UCI flag, and stage 1 of a descriptor
leaves flagged entries out of its compare. The UCI fields of those 32 entries
(first soft bit, E, K, CRC kind, PC bits, range flag and the 11-bit A) are kept
beside the list. A PDCCH or PBCH append to one of them clears only its flag,
and the sequencer reads the other fields only where the flag is set.

A UCI token holds:

================ =============================================================
Field            Value
================ =============================================================
uci              1
desc             UCI descriptor index (0 to 31)
css, cce, al     0
size_idx, cinit  0
rnti_mask        8'h01
a, k             A and K, both 0 when out of range
e                E
n_log            ``n_log_of(K, E, UCI_NLOG_MAX)``, 5 when out of range
first_sb         4 x START
crc_kind         ``CRC_6`` for A up to 19, ``CRC_11`` from 20, also out of range
n_pc, n_pc_wm    3 and the minimum-weight flag when 18 ≤ K ≤ 25, else 0
out_of_range     the RANGE rule of the interface specification
uci_a            the descriptor's A
pbch, v          0
================ =============================================================

The microarchitecture gives n_log as ``n_log_of(k, e, UCI_NLOG_MAX)`` with
k = 0 out of range, which is 5, so we keep that value rather than leave the
field open.

The sequencer handles a UCI job like any other, with two differences. A
prepared UCI token starts the core as soon as both preparation units are done
with it, without waiting for the end of expansion, because nothing can merge
into it. And an out-of-range job is never prepared. When the sequencer reaches
one in job order it pushes a ``CLOSE_RANGE`` token (status ``ST_NO_DCI``,
``buf_sel`` 0) in place of a preparation, also when the slot is past its
deadline, and no buffer is taken. When the slot is aborted it retires the job
with ``CLOSE_RETIRE`` and ABORTED, which gives the same record as a
``CLOSE_RANGE`` token that enters the FIFO after the abort.

For example, with UCI descriptors 0, 5 and 30 VALID, groups 0, 1 and 7 are
read in s+1 to s+3, jobs 0 to 2 are written in s+3 to s+5, and job 0 can be
prepared in s+4 and start the core a few cycles later. The first PDCCH job is
job 3, and the list is final in s+102.

Measured figures
----------------

The cycle figures above were read from the unit testbench, which prints the
earliest preparation and core start of each run
(``python3 scripts/run_tests.py --sim verilator --suite dv/unit/sched``, logs in
``build/tests/sched``): preparation at 4 cycles and core start at 99 cycles
after the strobe. In the base-station build the first UCI job started the core
7 cycles after the strobe in Verilator and 8 in the event simulator (test
``uci_merge_fast``, whose preparation takes 1 to 3 cycles).

Verification
------------

The unit testbench (``dv/unit/sched``) drives the scheduler with models of the
register file (commit at an accepting strobe), the soft-bit buffer (frozen,
short and discarded-beat pulses), rate recovery, the code constructor, the core
and the result unit, all with random delays. Expected job lists and skip counts
come from the reference model's ``expand``, written by ``gen_cases.py`` for
directed and random banks. Among the directed banks, one descriptor reaches the
limit of 40 with two of its pairs, and the next one repeats them on the same
candidate, so the pairs that stage 1 matched with pairs that found no room must
be skipped in stage 2. The testbench checks every token field, the job and
close order, the final RNTI mask and time of every core start, acceptance and
generation of every strobe, deadline and abort statuses, overrun entries, event
counts and that every discarded beat is counted once. A directed case
(``summary_after_take``) presents a summary in the cycle right after the
previous one was taken while beats are discarded, and checks the BEATS of
both summaries and of the next one against counts that ``gen_cases.py``
derives from the rule of the interface specification.

The PBCH tests (``pbch_*``) take each bank's PBCH fields and each job's
``pbch`` and ``v`` from the same model. The directed banks (``pbch_expand``)
cover the append order, gaps between valid descriptors, V at L_max 4 and 64,
a full list of 36 PDCCH and four PBCH jobs, the 40 - P limit reached inside a
descriptor and by the last descriptor, a PDCCH pair with a PBCH job's key and
two equal PBCH descriptors. Random banks with random PBCH fields run through
random traffic and commits, and the deadline and abort runs fail unless a PBCH
job is retired with DEADLINE or ABORTED. Every run checks that the list of the
latest slot is final exactly 99 cycles after its strobe, with the PBCH jobs
in it.

The formal expansion contract (``expand.sby``) also proves, at 4 entries and
one or two descriptors, that the PDCCH jobs stay below LIST_LEN - P during the
walk and that a finished list ends with exactly the P PBCH entries, in
descriptor order, with the fields of the table above. The scheduler proof
(``sched.sby``) checks the PBCH token fields. Their order in the close stream
follows from the two proofs together: expansion gives PBCH jobs the highest
job indices, and the sequencer closes jobs in job order.

The UCI tests (``uci_*``) run the base-station build with the expected UCI
jobs of ``uci_jobs`` in ``gen_cases.py``, a small reference written from the
interface and microarchitecture specifications, because the reference model
has no UCI jobs yet. The PDCCH part of each list still comes from the model's
``expand``, with the UCI jobs counted against its limit. The directed banks
(``uci_expand_order``) cover UCI jobs ahead of the PDCCH passes, G = 1 to 8,
two identical descriptors, 32 UCI and four PBCH jobs with a full list, every
out-of-range reason and the values right at each limit, and a bank without a
VALID descriptor. ``uci_expand_edge`` strobes in the second cycle of each
bank's expansion, which lies in the UCI pass when G is 2 or more, and in the
three cycles around the end of its 96 + G cycles, and checks that only the
first cycle after the end opens a slot. Random UCI tables run through random traffic, commits (the table
changes at the strobe) and a reset, and the deadline and abort runs take
banks whose UCI jobs come first. The runs fail unless a UCI job starts the
core before its expansion has ended, a RANGE token is closed, or a UCI job is
retired with DEADLINE or ABORTED, as each requires.

The tests ``reset_exp_2``, ``reset_exp_48`` and ``reset_exp_96`` hold the
reset low for a single cycle 2, 48 or 96 cycles after a strobe, while the slot
is expanded. They strobe again in the first cycle after the reset and run the
new slot to its summary. ``uci_reset_exp_2`` and ``uci_reset_exp_48`` do the
same in the base-station build with UCI jobs.

Every test that does not use UCI runs the phone build and the base-station
build side by side on the same inputs with an empty UCI table and fails on
any difference in their outputs, the tokens compared only where they are
valid.

The formal proofs cover the UCI jobs of the base-station build at reduced
sizes (see the verification page). Expansion is checked to 20 cycles with one
descriptor per pass and up to three UCI groups: UCI jobs first and in
descriptor order, every UCI and PBCH job kept in a full list, and a UCI entry
that does not change once it is in the list. The scheduler is proved with a
model of expansion that holds its walk for the UCI pass: a token is a UCI
token exactly when its entry is one, an out-of-range job is never prepared and
is closed by a RANGE token, and only a UCI token starts the core before its
expansion has ended. The same rules run in every simulation as concurrent
assertions in ``cmr_sched_sva``, beside the assertions in ``cmr_sched_uci``,
``cmr_sched_expand`` and ``cmr_sched_seq`` (expansion length, UCI jobs first,
written once and never merged, out-of-range jobs never prepared). The UCI
fields themselves (K, N, the PC bits and the range tests) are fixed in the
proof and checked by the simulation tests above only.

The screen tests (``screen_*``) force SCREEN_EN on in every bank, or in every
other bank (``screen_alt``), and add models of the screen and the core's
cancel at the scheduler's ports. The screen model issues each verdict after a
random delay, or timed against the core model: in the cycle in which the core
shows the job's result (``screen_reject_at_result``), some cycles after it
(``screen_verdict_after_result``), or, with the core ready only in verdict
cycles, in the cycle in which the core would start the job
(``screen_reject_at_start``). Once the job's context is aborted it passes the
job within three cycles. The core model ends a cancelled job within a few
cycles with a cancel token, and the result unit model waits for the relay of
every screened job and, when ``core_res`` is set, for its core result. The
testbench computes from the rules above and checks, cycle by cycle: when the
screen and the core must start and which job they take, the cancel pulse, the
relay and its ``core_res``, that no rejected job starts in or after its
verdict's cycle, that no pair is filled again before the verdict (screened
jobs), the LLR release or drop and the table release of its previous job, and
at the end that every screened job has exactly one relay and every job that was
not dropped has finished in the core. Each directed test fails unless its race
happened: a reject before the core start (``screen_reject_before_start``),
during the decode (``screen_reject_during_decode``), in the cycle of the core's
result or of its start, a pass and a reject after the core has ended
(``screen_core_ends_first``), an ABORT with a job in the screen
(``screen_abort``), and a reset with a job in the screen followed by a strobe
in the first cycle after it, with the screen free from that cycle
(``screen_reset``). ``screen_random`` mixes random verdicts with ABORTs and
commits, and ``screen_pass_random`` runs the random traffic of
``random_traffic`` with every verdict a pass. The rules of this section also
run as assertions at the end of ``cmr_sched_seq`` and in ``cmr_sched_sva``
(no pair filled while a reader holds it, a rejected job never started, one
relay per screened job in job order, cancel only of the job in the core), and
the races are cover points in ``cmr_sched_screen_cover``. The formal
scheduler proof runs with SCREEN_EN at 0 in every bank, so it covers none of
this yet.

The deadline check is one-sided: a preparation in the cycle before the
predicted expiry or later fails the test, because its soft-bit read would start
at or after the expiry, but a retirement one cycle late would pass.
