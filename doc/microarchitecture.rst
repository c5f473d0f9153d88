Microarchitecture
=================

This page describes how the units inside ``cmr_top`` talk to each other. The
types named here live in ``cmr_pkg``. What is visible at the instance ports is
specified in the interface specification (``doc/interface.rst``), and the
decoding algorithm in the decoding specification (``doc/decoding.rst``).

Job pipeline
------------

Every (candidate, DCI size) pair of a slot becomes a job. The scheduler
(``cmr_sched``) expands the active descriptors into a job list per slot context
and hands out job tokens (``job_t``) strictly in order. A token carries the
context, the job and descriptor index, the candidate (first CCE, aggregation
level), the payload size A, K = A + 24, E = 108 x AL, log2 N (``n_log_of`` in
the package), the scrambling ``c_init`` of the descriptor's seed, the RNTI mask,
list size, early-termination enable and ``buf_sel``.

``buf_sel`` alternates with every token issued, so job i uses buffer i mod 2 in
both the channel LLR buffers of rate recovery and the tables of the code
constructor.

1. Preparation. The sequencer pulses ``o_prep_start`` with ``o_prep_job`` when
   rate recovery and the code constructor both show ``o_ready`` and the buffer
   ``buf_sel`` is free in both. Both units take the same token in the same
   cycle. Rate recovery requests the job's soft bits in the next cycle, and
   the job counts as started from that read start (deadline rule), so the
   sequencer issues no preparation for a slot from the cycle before its
   deadline expiry on. Each unit pulses ``o_done`` once per token, in token
   order, when the buffer is complete. A token of an aborted context may be
   finished early with any buffer contents, but ``o_done`` is still pulsed.
2. Decoding. The sequencer pulses ``o_core_start`` with ``o_core_job`` when the
   core shows ``o_ready``, both preparation units have finished that token, and
   the token's context has finished expansion. ``o_core_job`` carries the final
   merged RNTI mask, read from the job list in that cycle. The core reads the
   channel LLR buffer ``buf_sel`` and the code tables ``buf_sel``.
3. The core pulses ``o_llr_release`` once it will no longer read the channel LLR
   buffer of its job. The sequencer then clears the core's busy flag of that
   buffer pair.
4. The core presents ``core_res_t`` on ``o_res_valid``/``i_res_ready``. The
   result unit takes it in one cycle. It then reads the constructor's ``pi``
   table of the job's buffer to place the payload bits, and pulses
   ``o_cc_release`` when done. The sequencer then clears the result unit's
   busy flag of the pair.

A buffer pair is prepared again only when the busy flags of all its readers
are clear: the screen's (until its verdict, or never set for an exempt job),
the core's (until its LLR release, its cancellation, or the drop of a job it
never started) and the result unit's. The scheduler page (section Screen and
verdicts) gives the rules.

A job of an aborted context still passes every step, so the token accounting
stays simple. The core ends such a job within a few cycles with ``aborted`` set,
and the result unit records it as ABORTED.

Close tokens
------------

The result unit writes records in the order of the close tokens (``close_t``)
from the sequencer:

* ``CLOSE_DECODE`` is issued when a job starts preparation. The result unit
  waits for the core result of that job, which arrives in the same order, and
  for a screened job for its verdict as well (see Screen verdicts and cancel).
* ``CLOSE_RETIRE`` is issued for a job that never started, with status DEADLINE
  or ABORTED. Such jobs are always after the started jobs of their slot.
* ``CLOSE_SUMMARY`` is issued once every job of the slot has its close token, the
  slot's expansion has finished and its packet is frozen. It carries the slot
  sequence number, generation, job count, skipped pairs and the short flag. The
  dropped-beat count is filled in at the output of the close queue, with the
  beats discarded up to the cycle before the summary reaches the head of the
  queue, and stays stable while the summary waits. Tokens are held back while
  the result unit posts an overrun entry. The result unit adds the DCI, deadline and aborted counts that it
  wrote for the slot, and the aborted flag from ``i_ctx_aborted`` in the cycle
  the summary enters the FIFO.

Beside the head token, the close queue gives its decoded fields
(``close_dec_t``): the kind, the job's context and PBCH flag, whether the
status is DCI, and the payload beats of a DCI record for the job's A. They are
decoded when the token is pushed and kept in the queue with it, so they come
from registers, like the head. The result unit takes ``o_close_ready`` only
from these, its own registers and the context abort flags. It works out the
record length of a decoded job from the extract stage and that of a retired
job from the decoded fields, and checks each against a FIFO room flag, so the
decision never waits for the multiplexer that picks the record's job between
the token and the core result.

After a summary has entered the FIFO, the result unit posts the context's
overrun entry (``i_overrun[ctx]``) if it is pending, reading the entry in the
cycle in which the overrun record enters the FIFO, and pulses
``o_ctx_free[ctx]`` in that cycle (in the summary's cycle when no entry is
pending). ``o_ctx_free`` is combinational, so ``o_close_valid`` must not depend
on it within the cycle. ``o_close_ready`` is high in the cycle in which the
token's record enters the FIFO. ``o_cc_release`` is a registered one-cycle
pulse, one per decode token, two cycles after a NO_DCI, NOT_FOUND or aborted
result is taken (an incomplete PBCH block or UCI included, see Incomplete soft
bits), 2 + ceil(K/16) cycles after a DCI result or a found UCI and
4 + ceil(K'/16) cycles after a found PBCH block, where K' is 56 less the number
of applied known bits. The
result unit's events are registered, one cycle after the record enters the
FIFO.

Configuration and strobe
------------------------

``cmr_regs`` owns the shadow and active banks. In the strobe cycle the scheduler
drives ``o_slot_accept`` combinationally (the strobe opens a slot: the needed
context is free and no expansion is running). The register file applies a
commit in that cycle if commit-pending was set before it and ``i_slot_accept``
is high, so the active bank and generation change at the end of the strobe
cycle. ``o_slot_accept`` is low while ``i_rst_n`` is low, and ``i_disc_open`` and
``i_disc_drop`` are never high in the same cycle. The scheduler takes its context snapshot (``slot_cfg_t``) and starts
expansion one cycle later, from the updated active bank. Expansion reads the
descriptors of the active bank directly. They cannot change while it runs,
because only an accepted strobe applies a commit.

The APB side registers its decode at the end of the setup phase: the word
address, the refusal and the target of a shadow write. A write completes in the
next cycle and takes only ``i_pwdata`` from the bus. A read is given one wait
state, in which the read multiplexer selects from the registered word address
over the globals, the counters and both banks, and ``o_prdata`` is loaded at
its end. We added the wait state because the multiplexer grew with the PBCH
words and missed the clock when it started from ``i_paddr``, behind the port's
input delay. ``o_pready`` is a register that drops only in that wait state and
in the first cycle after reset. A flag marks the wait state, so that an access
phase held through reset, which also meets ``o_pready`` low, is still told
apart from it and decoded in the first cycle after reset.

Soft-bit read stream
--------------------

Rate recovery asks the soft-bit buffer for a job's soft bits with one pulse of
``i_rd_start`` (context, first soft-bit index, a multiple of 4, and count E)
while ``o_rd_idle`` is high. The buffer returns ceil(E/8) beats of eight soft
bits on ``o_rd_valid``/``i_rd_ready`` with ``o_rd_last`` on the final beat.
Lanes past E in the final beat are zero. A soft bit that has not been written
yet holds the stream back until it is, or until the packet is frozen, after
which unwritten soft bits read as zero. ``i_rd_cancel`` ends a request at once.

Incomplete soft bits
--------------------

A job is incomplete when the beat that holds its last soft bit lies at or past
its bank's written length. The soft-bit buffer exports that length, and the
result unit forms the flag when it takes the job's core result.

=============================== ==== ======= ==========================================
Port                            Dir  Width   Meaning
=============================== ==== ======= ==========================================
``cmr_softbit_buf.o_written``   out  2 x 11  beats written into banks A and B, reset
                                             when the context opens
``cmr_result.i_sb_written``     in   2 x 11  the same, into the extract stage
=============================== ==== ======= ==========================================

When the extract stage takes a core result it registers the job's last beat,
``last_beat_of(cce, al)`` in the package, which is (108 (CCE + AL) - 1) / 8, or
(``first_sb`` + E - 1) / 8 for a UCI job, a 15-bit add. In
the next cycle (the SUM state) it compares that beat with the written length of
the job's context and registers the flag. The record carries it in bit 56
(INCOMPLETE) only for a decoded job whose status is DCI or NO_DCI, so DEADLINE
and ABORTED records, including an aborted core result, have it at 0. A DCI found
from incomplete soft bits is still posted, because the CRC under the RNTI
guards it. An incomplete PBCH block has its found flag cleared in the SUM
cycle and skips the scatter and the restore, so it is posted NOT_FOUND with
METRIC and PAYLOAD 0, its MASK and CYCLES as usual, and it is neither counted
in PBCHS nor raised as a PBCH event. Its code tables are released two cycles
after the core result, as for any NOT_FOUND block.

For example, with a packet of 500 beats a job at CCE 36 with AL 2 ends with
soft bit 4,103 in beat 512, so it is incomplete, while a PBCH block at CCE 28
ends with soft bit 3,887 in beat 485 and is complete.

The comparison can be made this late because the length it reads has settled
for this job. The reader issues a word only once it is written or the bank is
frozen, and the core starts a job only after rate recovery has read all its
soft bits. When the core result arrives, the job's last beat is therefore
either written, and the written length only grows until the context opens
again, or the bank is frozen and its length no longer changes. A context
opens again only after its summary, which follows every record of the slot,
so the length cannot be reset under a record that waits for the FIFO. A job
of an aborted context may have had its read cut short, but its record is
ABORTED and the flag is not used. These assertions check the argument:

================================= ======================== =============================================
Assertion                         Module                   Checks
================================= ======================== =============================================
``a_written_grows``               ``cmr_softbit_input``    the written length grows by at most one beat
                                                           per cycle until the context opens again
``a_frozen_length_fixed``         ``cmr_softbit_input``    the written length stays fixed once frozen
``a_incomplete_settled``          ``cmr_top``              when a core result that is not aborted is
                                                           taken, its last beat is written or its bank
                                                           is frozen
``a_last_beat``                   ``cmr_result_extract``   the registered beat holds soft bit
                                                           108 (CCE + AL) - 1
``a_incomplete_holds``            ``cmr_result_extract``   the flag still matches the written length
                                                           while the result waits
``a_incomplete_block_not_found``  ``cmr_result_extract``   an incomplete PBCH block is not found
``a_incomplete_decoded``          ``cmr_result``           the flag is set on DCI and NO_DCI records
                                                           only
``a_incomplete_block_empty``      ``cmr_result``           an incomplete PBCH record is NOT_FOUND with
                                                           METRIC and PAYLOAD 0
================================= ======================== =============================================

Timing is short on both sides of the register. The last beat is an 8-bit add
of CCE and the aggregation level (a shift of its code), a constant multiply by
108 as three shifted adds 14 bits wide, and a shift by three, registered at
the accept. The SUM cycle compares 11 bits against one of two flop banks and
registers the result, already cleared for an aborted core result, and the same
compare clears the found flag and steers the next state. The flag then reaches
bit 56 of the record through one AND with the token's decode kind and the
abort flag of the extract job's context. We keep it off the record's status,
which depends on the token's kind through the job multiplexer: a first version
that used the status measured +84.9 ps of netlist slack in the unit. Each stage
is a fraction of the 2.5 ns cycle, against about 1.1 ns for a 32-bit add at the
slow corner. Synthesis of the result unit alone (``make synth TOP=cmr_result
SYNTH_F=rtl/result/result.f``, two threads) gives a netlist worst slack of
+167.0 ps (+127.8 ps before the change, in a run of the same script), still
from the close token's kind into the FIFO words, with 3,370 um\ :sup:`2`
against 3,359. Since the ready decision was moved to registers
(Close tokens), the result unit reads the token's kind from the decoded fields
only, and its newer figures are on the synthesis page. The soft-bit buffer with its new port (``make synth
TOP=cmr_softbit_buf SYNTH_F=rtl/top/top.f``) gives +712.3 ps.

Channel LLR buffers
-------------------

Rate recovery owns two buffers of 512 internal LLRs, as 64 words of eight LLRs.
Word w holds LLRs 8w to 8w+7 of the mother codeword in natural (deinterleaved)
order, lane j in element j. The core reads two words per cycle through
``i_llr_buf``, ``i_llr_addr0`` and ``i_llr_addr1``, and the screen four words
per cycle through its own port (``i_scr_llr_buf``, ``i_scr_llr_addr``). The
read data is combinational from flops, and each reader registers it. Rate
recovery also keeps the confidence sum M of each buffer (``o_conf``), final
when the job's ``o_done`` is pulsed (see the rate recovery page).

Code tables
-----------

The constructor exposes both of its buffers whole, as flop arrays:

* ``o_frozen``: one bit per u index, 1 = frozen (pre-frozen included).
* ``o_nodes``, ``o_node_count``: the node list in decoding order (``node_t``:
  kind, log2 size, first u index, index k0 of the node's first information bit
  in decoding order).
* ``o_pi``: for each decoding index k (the k-th information bit in ascending u
  order), the index of that bit in the CRC-interleaver input c (0 to K-1).
  Payload bit a_i is c_i for i < A, and CRC bit p_j is c_(A+j).
* ``o_crc_col``: for each decoding index k, the 24-bit syndrome column of bit k.
  For a payload bit it is the bit's contribution to the CRC remainder, and for
  CRC bit p_j it is the unit vector of row j.
* ``o_crc_init``: the syndrome contribution of the 24 leading ones.

Syndrome bit j (row j) of a path is the XOR of ``o_crc_init`` and the columns
of its information bits that are 1. Row j is zero for a correct codeword when
j < 8, and equals bit 23-j of the RNTI register (so j = 8 is the RNTI's most
significant bit) for j of 8 to 23.

Inside the SCL core
-------------------

The core holds the path sorter (``cmr_path_sorter``) and the CRC tracker
(``cmr_crc_tracker``).

The sorter takes, per path slot s (0 to L-1), the stored metric and an occupied
flag, and per candidate c = 2s + choice a valid flag and a 16-bit penalty. It
ranks the valid candidates on (parent metric + penalty, c), smaller first, and
two cycles later gives survivor r (r below the smaller of L and the number of
valid candidates) as its candidate index. Survivor r takes path slot r. Every
survivor's new metric is its candidate metric minus the best candidate metric,
saturated to 12 bits, and the best candidate metric is given out so that the
core can add it to the job's metric offset. Each slot also gives the sorter a
4-bit tag (the slot's origin in the node), which survivor r carries out with its
candidate index. The core passes the origin this way so that a new slot's
origin comes from a register and not from a lookup behind the sorter.

The sorter is built for 16 slots and 32 candidates and takes a decision in
every cycle. Its first stage adds each penalty to its parent metric (17 bits,
so the sum is exact) and compares every pair of candidates, 496 comparators in
all, and registers for each pair which of the two goes first. The second stage
counts for each candidate the candidates that go ahead of it (31 inputs), which
gives its rank, and places the candidate of rank r in survivor slot r. A
31-input count, the compaction and a 12-bit subtract in series do not fit
2.5 ns, so the normalization does not wait for rank 0. The best candidate is the
competing one that no other candidate goes ahead of. The first stage finds it
from the compare results before they are registered and registers it as a
one-hot mark in two halves, one for the candidates 0 to 15 that could go
ahead and one for 16 to 31, and the second stage ANDs the halves. The second
stage therefore starts its best-metric select from a register, and the metric
is subtracted from every candidate metric while the ranks are counted. The
compaction then moves the normalized metric and the tag of each survivor beside
its candidate index.
Slots from L upwards take no part in the sort whatever their inputs, so at L of
8 or less candidates 2L to 31 are left out, and every output equals that of the
eight-slot sorter of release 1.1 bit for bit. Absent survivors and the best
metric of a sort without candidates read zero. The metric, penalty and sum
widths are parameters of the module only so that the formal proof can run the
sorter narrower; every build keeps the widths of the package.

The compaction's select for survivor r, one bit per candidate, is registered
and given out as well (``o_surv_take``). The node unit picks each survivor's
penalty for the next round with it, an AND-OR over 32 candidates. Decoding the
5-bit candidate index there instead put a 32-way select with 30 to 38 loads per
net on the round loop from the sorter's output back into its compare matrix,
which missed 2.5 ns by 151.6 ps in the core (see the synthesis page).

The tracker keeps per path slot a 24-bit syndrome, an alive flag and an 8-bit
RNTI hypothesis mask. It is loaded at job start and takes one event per node,
after the node's last sort: the parent slot of each new slot (composed over the
node's rounds), the occupied flags, k0, the number of information bits n (0 to
32) and the n decided bits of each new slot. It takes every event in the cycle
it is offered, because it clears an event in at most four cycles and a node
takes at least six from one decision to the next, so the core never holds a
node back for it. The core waits for it only at the end of a job.

Path halves at L = 16
~~~~~~~~~~~~~~~~~~~~~

At L = 16 the 16 path slots share the 64 PEs in two halves. Slot 8h + g uses
PE group g when half h of a beat is issued (``step_t.half``). The controller
issues every beat twice, half 0 in one cycle and half 1 in the next, and goes on
to the next beat after half 1. A node's first beat, issued with the node unit's
done pulse, is half 0, and the idle cycle after the last beat of a two-beat step
follows that beat's half 1. At L of 8 or less half is always 0, slot q uses group
q, and the core issues, reads and writes exactly as in release 1.1.

Each of the two LLR RAMs, which hold the lower and the upper half of every stage
vector, is built from two tile sets, one per path half. A set is its own
``cmr_ram_1r1w`` of 32 words of 512 bits with its own write enable, and set h
holds banks 8h to 8h + 7, slot 8h + g's own bank in position g. Half h writes
only set h, in its own cycle, because the macros have no write mask. A beat is
read once, in its half-0 cycle, from all four sets at the same address. The
wrapper's read data changes only on a read, so it still holds the beat in the
half-1 cycle, and the forwarding flag and word of each set are loaded only on a
read for the same reason. The read crossbar gives group g the bank that slot 8h
+ g's pointer names for the stage, any of the 16. The pointer table has 16 rows
of 4-bit bank indices, the flop stages 1 to 3 hold 16 slots, and half h writes
flop slots 8h to 8h + 7. At a node end the pointers, partial sums and
information bits of the 16 slots are copied from their parent slots.

The node unit takes a beat of all 16 slots at once. The core keeps half 0's PE
results in the lower slots of its capture register while half 1 runs, and
presents the whole beat with half 1's results one cycle after half 0's. At L of
8 or less the upper slots of the capture read zero.

A RAM read returns the old word when the word is written in the same cycle. A
step of b beats per slot issues half h of beat j in cycle t + 2j + h and writes
its child word two cycles later, and the next step reads word j in cycle t + 2b
+ gap + 2j. Only the two-beat step (parent stage 5, child stage 4) meets its
reader, as the example shows. Set 1's upper word is written in the cycle of the
read, and that set's forwarding supplies it. Without the gap the read would come
a cycle before the write. Every other word is written at least a cycle before it
is read, and the flop stages are read at the earliest in the cycle after their
last write. The assertions ``a_lower_half_written_before_read``,
``a_no_write_after_read`` and ``a_half_one_uses_held_read`` in
``cmr_scl_llr_mem`` check this in simulation.

===== ======================== ===================================
cycle issue (cycle A)          RAM write (cycle C)
===== ======================== ===================================
t     beat 0, half 0
t+1   beat 0, half 1
t+2   beat 1, half 0           stage 4 lower word, set 0
t+3   beat 1, half 1           stage 4 lower word, set 1
t+4   gap                      stage 4 upper word, set 0
t+5   next step, half 0 (read) stage 4 upper word, set 1 (forwarded)
===== ======================== ===================================

With early termination off and no abort, a job at L = 16 takes exactly B + 2 dR
more core cycles than the same job at L = 8. B is the number of beats the
controller issues for the job at L = 8, capture beats included, and each of them
costs its half-1 cycle. The one cycle by which every sort fed from the PEs starts
later is the half-1 cycle of the node's last capture beat, so B includes it. dR
is the number of extra sorter rounds at L = 16, the sum over rate-1 and parity
nodes of rounds(16) - rounds(8), at two cycles a round. B follows from the node
list: node i's walk has one step for every stage from its first parent stage
down to its size_log + 1, where the first parent stage is n for node 0 and t + 1
for a later node whose first u index has its lowest set bit at t, and a step
whose parent is at stage s has max(1, 2^(s-4)) beats.

PBCH jobs
---------

A PBCH job (``job_t.pbch`` set) passes the same units as a PDCCH job. The
scheduler fills its token with ``desc`` = the PBCH descriptor index (0 to 3),
``css`` = 0, the descriptor's ``cce``, ``al`` = 3, ``size_idx`` = 0, ``a`` = 32,
``k`` = 56, ``e`` = 864, ``n_log`` = 9, ``cinit`` = N_ID of the slot's snapshot,
``rnti_mask`` = 8'h01, ``v`` = the descriptor's V with bit 2 cleared at L_max 4,
and ``list_code``, ``et_en`` and ``buf_sel`` as for any job. PDCCH tokens have
``pbch`` = 0 and ``v`` = 0. The context snapshot ``slot_cfg_t`` carries the
PBCH configuration (``pbch_cfg_t``), so every unit that needs N_ID, L_max or the
known bits reads them from ``i_ctx_cfg[job.ctx]``, which cannot change while the
context holds jobs.

Per unit:

* ``cmr_regs`` holds the PBCH fields in both banks (``bank_t.pbch``,
  ``bank_t.pbch_desc``), counts ``event_t.pbch`` in PBCHS and raises the PBCH
  interrupt cause from it.
* ``cmr_sched`` snapshots ``bank_t.pbch`` into ``slot_cfg_t.pbch``, appends the
  PBCH jobs after the second pass within the 96 expansion cycles, and reserves
  their entries from the start of expansion.
* ``cmr_rate_recovery`` descrambles a PBCH token with the sequence of
  ``c_init`` = ``job.cinit`` started at chip 864 ``v``, through generated advance
  tables for the eight values of ``v``. Nothing else changes.
* ``cmr_code_constructor`` gains the input ``i_ctx_cfg`` and, per buffer, the
  outputs ``o_flip`` (``[1:0][NMAX-1:0]``) and ``o_pbch`` (``pbch_buf_t``). For a
  PBCH job it forms the applied mask, the transmitted known values and their
  CRC-input positions, freezes the u positions of the applied known bits, builds
  the node list on that extended frozen map, writes ``pi`` and ``crc_col`` over
  the remaining information bits only (decoding index k counts the
  information bits that are not known), sets ``crc_init`` to the XOR of the CRC
  columns of the known bits whose transmitted value is 1 (there are no leading
  ones), writes ``o_flip`` = u_known G_N (bit x for codeword position x, natural
  order) and fills ``o_pbch``: L_max, the applied mask, ``known_pos`` and
  ``known_bits`` over the CRC-input positions c_0 to c_31, and the chips c(0) to
  c(115) of the sequence with c_init = N_ID. For a PDCCH job ``o_flip`` of the
  buffer is all zero and ``o_pbch`` is don't-care.

  The CRC table writes ``crc_init`` of the buffer when it starts, 0 for a PBCH
  job, and ``cmr_code_pbch`` loads the value of the known bits two cycles later
  (``o_init_load``). The load must come after that start or the table would
  overwrite it, so ``a_init_after_table_start`` at the end of
  ``cmr_code_constructor`` ties the two. The transmitted value of a scrambled
  known bit takes its chip c(v' M + j) from ``scrambling_chip`` in
  ``cmr_pbch_chip_pkg``, the function that the result unit uses to undo the
  scrambling. With the position a constant, the function is an 8:1 multiplexer
  on the L_max group and v'.
* ``cmr_scl_core`` gains the input ``i_flip`` and negates channel LLR x of the
  job's buffer where ``i_flip[buf_sel][x]`` is 1, before any use. For a PBCH job
  every RNTI hypothesis value is 0, so the tracker's rows 8 to 23 are checked
  against zero and all 24 rows are checked outright. Node decoders, sorter and
  early termination are unchanged.

  The core selects the flip bits of both channel words in the issue cycle, with
  the same addresses as the words, and registers them beside the words. The
  negation is applied to the root operands in the PE cycle, because the issue
  cycle's path already runs through the buffer's read mux in rate recovery.
  Synthesis of the core alone with two threads (``make synth TOP=cmr_scl_core
  SYNTH_F=rtl/scl/scl.f``) keeps the worst path of the RTL before the change,
  from the step register into the LLR memory's flop stages, with a netlist slack
  of 55.3 ps against 118.8 ps before. The estimate meets the clock with 935 ps
  of speed spare (921 ps before), and the area grows by 148 um\ :sup:`2`. A PBCH
  decode at L = 8 with early termination off takes 469 cycles with no known
  bits, 464 with the SFN and half-frame bits known and 303 with all 32 payload
  bits known, within the 650-cycle budget of the (512, 64) decode (``make
  test``, test ``pbch_budget`` of ``dv/unit/scl``).
* ``cmr_result`` gains the input ``i_pbch``. For a PBCH result it places the
  decided bits through ``pi``, overlays ``known_bits`` at ``known_pos``, reads
  v' from the decoded a_25 and a_26 (CRC-input positions 6 and 24),
  undoes the first scrambling with ``chips`` and the payload interleaving, posts
  the PBCH record and then pulses ``o_cc_release``. It counts FOUND PBCH records
  in the summary's PBCHS field and pulses ``event_t.pbch`` for each.

  The pi table of a PBCH job holds only the K' bits that are not known, so the
  result unit reads K' entries, counting the known positions in ``known_pos``
  when it takes the core result. Two cycles follow the scatter of a found block.
  The first lays ``known_bits`` over the known positions and registers v', and
  the second picks each scrambled bit's chip (``scrambling_chip``) out of the
  four that v' can select for the buffer's L_max, XORs it in and applies G^-1 as
  wiring. Every read of the buffer is done before the release. From the core
  result to the record's last beat a found block with nothing known takes 12
  cycles with the sink ready, measured by ``make test`` (``dv/unit/result``,
  test ``pbch_latency``), within the budget of 40.

UCI jobs
--------

The base-station build (``UCI_EN`` = 1 on ``cmr_top``) adds UCI jobs. Every
unit that gains UCI logic takes the same parameter and keeps that logic in
generate blocks under it. In the phone build the new token fields are zero, so
the units behave exactly as before.

``cmr_regs`` keeps the UCI table of each bank in its own array
(``uci_bank_t``, 32 ``uci_desc_t``) and gives the active one on
``o_active_uci`` beside ``o_active``. ``cmr_sched`` reads it on
``i_active_uci``. The phone build builds no UCI flops and drives the port with
zero, so the UCI pass finds no VALID descriptor and costs no cycle. Like the
other descriptor tables, the UCI table is read from the active bank during
expansion and is not part of ``slot_cfg_t``.

The UCI words would deepen the read multiplexer of the wait state, which is the
worst path of the register file, so they take a register of their own. At the
end of the setup phase the base-station build selects the addressed UCI word,
CAPS or UCIS from ``i_paddr`` into a 32-bit word register, which holds zero
after any other access, and the wait state ORs that register into the read
data. The word is selected as it will stand in the wait state: the active copy
comes from the shadow table when a commit is applied in the setup cycle, and
UCIS is taken with its pending increment. No write can change a UCI word in a
read's setup cycle, because that cycle is not the access phase of a write.

Job token
~~~~~~~~~

The scheduler fills a UCI token as follows. Fields not listed are as for any
job (``ctx``, ``job``, ``list_code``, ``et_en``, ``buf_sel``) or zero.

================ ==============================================================
Field            UCI job
================ ==============================================================
``uci``          1 (0 for PDCCH and PBCH jobs)
``desc``         UCI descriptor index, 0 to 31
``rnti_mask``    8'h01, a single hypothesis whose value is 0
``a``            A, or 0 when out of range
``k``            K = A + 6 or A + 11, or 0 when out of range
``e``            E (14 bits for every job)
``n_log``        ``n_log_of(k, e, UCI_NLOG_MAX)``, 5 to 9 in range
``first_sb``     4 x START
``crc_kind``     ``CRC_6`` for A up to 19, ``CRC_11`` from 20 (``CRC_24`` for
                 PDCCH and PBCH jobs)
``n_pc``         3 when 18 ≤ K ≤ 25, else 0
``n_pc_wm``      1 when ``n_pc`` is 3 and E - K + 3 > 192, else 0
``out_of_range`` the RANGE rule of the interface specification
``uci_a``        the descriptor's 11-bit A, for the record
================ ==============================================================

The sequencer waits for the end of expansion only before the core start of a
PDCCH or PBCH token. A UCI token may start as soon as its entry is written. An
out-of-range token never goes to rate recovery, the constructor or the core.
When the sequencer reaches it in job order it issues a close token of kind
``CLOSE_RANGE``, with status ``ST_NO_DCI`` and ``buf_sel`` 0, also when the
slot is past its deadline. When the context is aborted it retires the job as
ABORTED instead, which gives the same record because the abort came before the
record entered the FIFO. An out-of-range token carries ``n_log`` 5, the value
of ``n_log_of`` for K = 0.

Code tables and node list
~~~~~~~~~~~~~~~~~~~~~~~~~

For a UCI job the constructor writes:

* ``o_nodes``: each PC position as a node of its own of kind ``NODE_PC``
  (``size_log`` 0, ``start`` its u index, ``k0`` the number of information
  bits before it). PC positions never sit inside a rate-1, parity or
  repetition node.
* ``o_pc`` (new, ``[1:0]`` of ``pc_table_t``): ``count``, the number of PC
  leaves (0 or 3), and for PC leaf p in decoding order a mask over decoding
  indices, bit k set when information bit k lies below the leaf in u order and
  in the leaf's class modulo 5. Decoding indices count information bits only,
  never PC leaves, so they run from 0 to K - 1 as for every job.
* ``o_pi``: the identity, since there is no CRC interleaving.
* ``o_crc_col``: the CRC6 or CRC11 columns in rows 0 to 5 or 0 to 10 and zero
  above, with ``o_crc_init`` zero. With the single hypothesis of value 0 the
  tracker then checks all 24 rows outright, as it does for a PBCH block.

Core result
~~~~~~~~~~~

At a ``NODE_PC`` leaf every path takes as its bit the XOR of its own
information bits selected by the leaf's mask, adds the magnitude of the LLR to its stored metric
when the LLR's sign disagrees, and writes the bit into its partial sums. The
leaf neither splits paths nor ranks them (in hardware it keeps an empty sorter
round for its timing, see SCL core below). ``core_res_t.metric_base`` is the job's
sum of the best candidate metrics that its sorts subtracted, saturated to 16
bits. That sum is already kept exactly in ``offset``, so the core can drive
``metric_base`` from its offset register with a saturating compare. It is zero
for PDCCH and PBCH jobs, whose records keep ``offset``.

The result unit does not read ``metric_base``. It reports sat16(``offset`` +
stored metric) of the chosen path, which equals sat16(``metric_base`` + stored
metric) because both terms are never negative. The extract stage already forms
``offset`` + stored metric for a DCI in its SUM cycle, so the UCI case costs
only a 16-bit saturation there and no second adder.
``a_uci_metric_base`` in ``cmr_result_extract`` checks that a UCI core result
that is not aborted carries ``metric_base`` = sat16(``offset``).

SCL core
~~~~~~~~

``cmr_scl_core`` takes ``UCI_EN`` and hands it to its controller, node unit and
LLR memory. The base-station build adds one input port:

========== ==== ================= ==============================================
Port       Dir  Width             Meaning
========== ==== ================= ==============================================
``i_pc``   in   2 x pc_table_t    PC leaf count and class masks of each
                                  constructor buffer (``o_pc``), read at the
                                  job's ``buf_sel``. It defaults to zero, so
                                  the phone build can leave it open.
========== ==== ================= ==============================================

A PC leaf goes through the node unit like a rate-0 leaf of one position. Its
LLR arrives with the capture, the unit forms the penalty of deciding 0 and of
deciding 1, and the leaf's round goes to the sorter with no valid candidate.
When the empty round returns, every occupied slot adds the penalty of its own
bit to its stored metric, saturating at 4,095, and the round's survivors are
dropped. The node ends with every slot as its own origin and its bit as the
node's beta, so the slots keep their places, the offset does not change and
the tracker gets an event with no information bit.

We keep the empty round so that the leaf has exactly the schedule of a rate-0
leaf. Node events then stay at least six cycles apart, which the tracker's
one-event queue relies on (``a_tracker_keeps_up``), and the node pipeline
keeps the timing that the progress checks describe. A leaf costs the cycles of
a rate-0 leaf of one position, two more than it would without the round.

Each slot's bit is registered from its information bits and the mask of the
current leaf, which a count of the job's passed leaves selects. That is one AND
and a 25-input XOR per slot. The bit is ready in the third cycle after a node
end and is read when the leaf ends, at least five cycles later
(``a_pc_bit_settled``). Because K is at most 25 whenever a code has PC bits,
mask bits from 25 up are not read, and ``a_pc_mask_inside`` checks that they
are zero. The PC penalty is a 2-to-1 select of the registered sums and one
17-bit add into the stored metric register, so the node unit's penalty select
for the next round, the worst path of the core, is not touched.

``metric_base`` is taken from the offset register with a 16-bit saturating
compare in the finish cycle of a UCI job. The offset stays below 127 N, so the
saturation is only a guard. Early termination and abort zero it like the
offset.

N of 32 and 64 need nothing new in the LLR memory, the PE array or the
controller, with one exception. At N = 64 the root step has four beats and the
RAM holds stages 5 and 4. At N = 32 the root step is the two-beat step with its
write forwarding, as for any parent at stage 5. The exception is a code that is
a single node, which only N = 32 allows: A = 20 or 21 with E = 32 gives a
parity or rate-1 node of all 32 positions. Such a node has no parent step, so
the controller plans a g step at stage n + 1 from the root (four beats of
channel words, ``step_t.whole``), and the LLR memory loads zero as its upper
operand. Since g(a, 0, 0) = sat(a) = a, the PEs pass the channel LLRs through,
and the partial sums that g reads at stage n are still zero from the job start.

At L = 8 with early termination off, ``make test`` (``dv/unit/scl``, test
``uci_budget``) measures 227 to 314 core cycles for PC codes of N = 128 and 256
(A = 12 to 19), against 450. CRC11 codes at N = 512 take 498 cycles at K = 64
(budget 650) and 758 to 790 at K = 164 (budget 800). Shortened codes with K
near 164 have up to 55 nodes against at most 50 for a DCI code, and take up to
831 cycles (``uci_budget_short``), which misses the budget.

Close tokens and events
~~~~~~~~~~~~~~~~~~~~~~~

``close_dec_t`` gains ``uci`` (from ``job.uci``, the optional last argument of
``close_decode``) and ``out_of_range`` (a ``CLOSE_RANGE`` token). The result
unit writes a UCI record of two beats for a RANGE, NOT_FOUND, DEADLINE or
ABORTED job and of 2 + ceil(A/64) beats for a FOUND one, counts the FOUND
records in the summary's UCIS field and pulses ``event_t.uci`` for each. The
register file counts that event in UCIS and raises the UCI interrupt cause
from it.

``cmr_result`` and ``cmr_result_extract`` take ``UCI_EN``. The result unit
gains no port, and in the phone build the generate blocks tie the UCI record,
the UCIS counts and the RANGE decode to zero, so the records and cycles are
those of release 1.2. In the base-station build a UCI record is built beside
the job and PBCH records and picked by ``job.uci`` through the same job
multiplexer as ``job.pbch``. Its status is the job record's status code
(FOUND for DCI, NOT_FOUND for NO_DCI, then DEADLINE and ABORTED, which have
the same codes), except that a ``CLOSE_RANGE`` token gives RANGE. The result
unit reads no other field of a ``CLOSE_RANGE`` token than its kind and job,
so the sequencer may leave its ``status`` at any value. Like a retired job, a
RANGE record comes whole from the token, and the abort flag of its context in
the cycle it enters the FIFO turns it into ABORTED, which then counts in the
summary's ABORTS. The ready decision uses the decoded fields only: a retired
or RANGE UCI is always two beats long, so ``close_dec_t.dci`` is ignored for a
UCI token, and a decoded UCI takes its length from the extract stage as a DCI
does, 2 + ceil(A/64) beats when found.

The extract stage handles a UCI as a DCI with the identity ``pi`` table. The
payload register is widened from 140 to 153 bits in the base-station build
(K at most 164 less the 11 CRC bits), which still fits the three payload beats
of the longest record. An incomplete UCI has its found flag cleared in the SUM
cycle, like an incomplete PBCH block, so it skips the scatter and is posted
NOT_FOUND with INCOMPLETE set, METRIC 0 and its CYCLES. From the core result
to the record's last beat a found UCI of A = 153 (K = 164, five beats) takes
19 cycles with the sink ready, as a DCI of A = 140 does, measured by test
``uci_latency`` of ``dv/unit/result`` against the budget of 40.

The unit testbench instantiates both builds on the same inputs and holds the
one that a test does not select in reset (``+uci_build``). The UCI tests expect
records from a reference of the record rules in ``dv/unit/result/uci_cases.py``,
because the model has no UCI chain yet, and the ``_base`` tests run phone-build
scenarios on the base-station build to show that its records are unchanged
with no UCI job.

SC pre-screen
-------------

``cmr_screen`` (``rtl/screen/``, file list ``rtl/screen/screen.f``) decodes a
DCI job with one path over the job's node list and issues one verdict per job,
as the decoding specification defines it (section SC pre-screen). It has its
own 16 f/g PEs with the arithmetic of the core's PEs, its own LLR memory and
partial sums in flops, and its own read port on each channel LLR buffer and
each table set, so it never stalls the core.

Ports
~~~~~

=================== ==== ==================== ==========================================
Port                Dir  Width                Meaning
=================== ==== ==================== ==========================================
``i_start``         in   1                    start of a job, taken when ``o_ready``
``i_job``           in   job_t                the job token, read in the start cycle
``o_ready``         out  1                    no job in the screen
``i_ctx_cfg``       in   2 x slot_cfg_t       T of the job is
                                              ``glob.screen_thr[job.al]`` of ``job.ctx``
``i_ctx_aborted``   in   2                    abort flag of each context
``o_llr_buf``       out  1                    buffer read, ``job.buf_sel``
``o_llr_addr``      out  4 x 6                word addresses, registered
``i_llr_data``      in   4 x 8 x llr_t        words read, combinational from the address
``i_conf``          in   2 x scr_conf_t       M of each buffer
``i_nodes``         in   2 x 64 x node_t      node lists of both table sets
``i_node_count``    in   2 x 7                node counts of both table sets
``o_verdict_valid`` out  1                    one-cycle pulse, no backpressure
``o_verdict``       out  verdict_t            ctx, job, reject, P and M of the job
=================== ==== ==================== ==========================================

T and M are taken in the start cycle and their product is formed in the next
one, so the verdict is a single 24-bit compare of 256 P against T M. When the
job's context is aborted, the screen ends the job and pulses its verdict two
cycles after it first sees the flag, with reject, P and M all 0. An aborted
job's record is ABORTED whatever the verdict, so P and M carry nothing there.

Pipeline
~~~~~~~~

A beat is one cycle of the 16 PEs and goes through three stages:

1. Plan. The walk (``cmr_screen_walk``) issues the beat. For each node it
   issues one g step at the stage where the path turns right (the lowest set
   bit of the node's start, none for node 0) and then f steps down to the
   node. A step whose child has 2^t entries takes max(1, 2^t / 16) beats.
2. Read. Root beats take two channel words for each operand half through
   ``o_llr_addr``. Other beats take a row of the parent stage from the LLR
   memory (``cmr_screen_llr_mem``), and g beats their beta bits from the
   partial sums (``cmr_screen_psum``).
3. Execute. The PEs write the child's row back, and a beat of the node's own
   LLRs goes on to the leaf unit (``cmr_screen_leaf``).

The LLR memory keeps stages 1 to 8 (256 + 128 + ... + 2 LLRs, 4,080 flops).
Stage 0 is never a parent, so it is not kept. A step that reads its parent's
results is planned two cycles after the parent's last beat, which leaves one
empty cycle.

Rate-0 and rate-1 nodes know their beta from the PE output, so the leaf unit
announces it in the execute cycle of the node's last beat. Repetition and
parity nodes reduce their beats in three stages (the sum of all LLRs, whose
sign picks the repetition word, and the smallest magnitude with its lowest
position), so their beta is ready three cycles later. In the cycle the beta is
ready, the walk plans the next node's g beat, and its read stage gets the
partial sums through the fold. The fold carries the leaf beta up through the
stages where the leaf is a right child, up to the stage of the next g step,
and writes every stage it passes. Penalties reach P two cycles after the
reductions, off the walk's loop.

Cycle budget
~~~~~~~~~~~~

The cycle count depends on the node list only. Let B be the number of cycles
from the first planned beat to the last, beats and empty cycles together. There
is one empty cycle after each step that is not a leaf step, one after a rate-0
or rate-1 leaf and four after a repetition or parity leaf. A job then takes
B + 10 cycles from ``i_start`` to ``o_verdict_valid``: two before the first
beat (the start and the node-list read) and eight after the last one (read,
execute, five leaf stages and the compare), counting the start cycle as 0.
At N = 512 the f and g steps of stages 5 to 8 alone take 128 beats
whatever the code.

The unit tests of ``dv/unit/screen`` (``make test-event
SUITES=dv/unit/screen``, tests ``budget`` and ``budget_sweep``) measure:

========= ======== ======== ========
A         AL 4     AL 8     AL 16
========= ======== ======== ========
40        259      259      259
140       351      373      373
========= ======== ======== ========

against the budget of 450 cycles. ``budget_sweep`` runs one job of every A
from 12 to 140 that gives N = 512 at AL 4, 8 and 16, and none exceeds the
budget.

Synthesis
~~~~~~~~~

Synthesis of the screen alone (``make synth TOP=cmr_screen
SYNTH_F=rtl/screen/screen.f SYNTH_THREADS=2``) meets 2.5 ns with a netlist
worst slack of +317.5 ps and no failing endpoint, and an estimate slack of
+235 ps: 24,782 cells, 5,676 registers and 3,522.5 um\ :sup:`2`. That is
10.9% of the 226,690 cells of the SCL core in the release table of the
synthesis page, against the limit of 15%. The worst path runs from the leaf
stage register through the fold and the beta read into the g operand
register.

Note that P cannot reach its saturation in a real job. Every position of a
node adds at most 127 to P, so P stays at or below 127 N = 65,024. The
saturating add is kept because the decoding specification defines P that way,
and no test reaches it. It is the one branch of the screen that its own suite
leaves uncovered: in Verilator (``make test-verilator SUITES=dv/unit/screen``,
then ``make coverage SUITES=dv/unit/screen``) the suite covers 203 of 203 lines
and 149 of 150 branches of ``rtl/screen/``.

Screen verdicts and cancel
--------------------------

With the SC pre-screen on, the core can be cancelled in the middle of a job,
and the result unit takes the screen's verdicts beside the core results.

SCL core cancel
~~~~~~~~~~~~~~~

============ ==== ===== ========================================================
Port         Dir  Width Meaning
============ ==== ===== ========================================================
``i_cancel`` in   1     one-cycle pulse that cancels the job in the core. It
                        defaults to 0, so a core without a screen can leave it
                        open.
============ ==== ===== ========================================================

The controller treats ``i_cancel`` like the abort flag. In a walk state
(first step, step or node) it stops the walk, which raises the same flush as
an abort, and the job drains and finishes as an aborted one does. A pulse in
any busy cycle up to the finish cycle, the drain included, is kept in a flag
until the next job starts, and the core's report then has ``cancelled`` set,
``early_term`` clear and every path field zero, while ``aborted`` follows the
abort flag as before. A pulse in an idle cycle (the ``i_start`` cycle
included) or while ``o_res_valid`` is high is dropped. The sequencer must
therefore cancel a job only after its ``i_start`` cycle.

A flush reaches the finish at most 11 cycles after it (the progress checks'
``STOP_CYCLES``), so ``o_res_valid`` rises at most 12 cycles after the cancel.
``a_cancel_bound`` in ``cmr_scl_core`` checks that bound, and
``a_cancel_flag`` and ``a_cancel_report_empty`` check the report. Tests
``cancel`` and ``cancel_backpressure`` of ``dv/unit/scl`` (``make test``) cancel
five jobs (L = 2, 8 and 16, a PBCH block and a job that early termination
ends) at their first cycles, in their first, middle and last sorts, in the
second stage of the last sort, in the cycle before the result, in its first
cycle, while idle, together with an abort, and in every cycle of a window
around the end. They measure 6 cycles from most cancels to the result, and up
to 12 from cancels in the last few nodes (12 in four of the five jobs, 10 at
L = 8). Every test that ran before the cancel keeps its records and cycle
counts.

Result unit
~~~~~~~~~~~

=================== ==== ============= ============================================
Port                Dir  Type          Meaning
=================== ==== ============= ============================================
``i_verdict_valid`` in   logic         one-cycle pulse, no backpressure
``i_verdict``       in   verdict_rel_t the verdict and ``core_res``, set when a
                                       core result or cancel token of the job has
                                       come or will come
=================== ==== ============= ============================================

Both default to 0, so that a build without the screen can leave them open.

Verdicts enter a FIFO of two entries and wait there until the extract stage
holds their job. At that point the head verdict is bound to the extract
stage's job in a register of its own and leaves the FIFO, and it stays bound
until the job's record has entered the result FIFO. A verdict belongs to a job
that holds a channel buffer and a table set, and a table set is released only
when extraction is done and the verdict is known, so besides the bound verdict
at most two are waiting. ``a_verdict_room`` checks that the FIFO never
overflows.

A screened decode token (``job.screen`` set) takes its record once the extract
stage is done and its verdict is bound. On a reject the record is SCREENED
unless the abort check at the FIFO entry gives ABORTED: it is built as a
NO_DCI record, so INCOMPLETE is formed as for NO_DCI, with bit 57 set, RIDX 15,
M in the RNTI field, P in the METRIC field and CYCLES 0. The job's status bits
59:58 are then 0, because we read the interface specification's "STATUS 4" with
bit 57 as the field's upper bit, which keeps every other record's bits and
keeps SCREENED apart from DEADLINE (see Known issues). The record length and
the DCI count use the bound verdict, a register, so the ready decision still
reads registers only. On a pass the record is the core's record unchanged. A
reject of a job whose core result found a DCI still yields SCREENED, after the
extract stage has run its scatter.

A job that the core never started (``core_res`` 0) has no core result. When
its token is at the head and its verdict at the head of the FIFO, the extract
stage takes the token's job as an empty result (the token path). The job is
picked after the path selection, at the registers, so the selection still
starts from the core result's registers. The job goes through the SUM cycle
like a NO_DCI result, forms INCOMPLETE and pulses ``o_cc_release`` two cycles
later, so the release still comes once per decode token and in order. While the oldest waiting verdict has
``core_res`` 0, the extract stage takes only the core result of the head
token's job, so that the result of a later job, which the core can finish
before that token reaches the head, does not overtake it.

The order rests on two things that the sequencer must give: every decode token
with ``job.screen`` set gets exactly one verdict, also in an aborted context,
and the verdict of a job that the core never starts reaches the result unit
before the core result of any later job. The first is needed for progress (a
missing verdict holds the record stream), and a break of the second is caught
by ``a_decode_matches_core``. These assertions check the rest:

=========================== ==================== ==========================================
Assertion                   Module               Checks
=========================== ==================== ==========================================
``a_verdict_bind_job``      ``cmr_result``       a verdict is bound to the extract stage's
                                                 job only if it is that job's
``r_verdict_head_job``      ``cmr_result_sva``   the same, for the token path too
``r_verdict_of_record``     ``cmr_result_sva``   a screened decode record is posted with
                                                 its own verdict bound
``r_screened_record``       ``cmr_result_sva``   a SCREENED record is two beats with RIDX
                                                 15, its verdict's M and P and CYCLES 0,
                                                 from a rejected job of a context that is
                                                 not aborted
``a_screened_no_payload``   ``cmr_result``       the same record has no payload beat
``r_no_core_for_unstarted`` ``cmr_result_sva``   no core result is taken for a job whose
                                                 verdict has ``core_res`` 0
``a_inject_no_core``        ``cmr_result``       the token path never meets a core result
                                                 of the same job
``a_cancel_rejected``       ``cmr_result``       a cancel token belongs to a rejected job
=========================== ==================== ==========================================

The summary counts SCREENED records per context in beat 1, bits 11:6, and
clears the count with the summary. DCIS, DEADLINE and ABORTS count as before,
and the record event, which the RECORDS counter takes, includes SCREENED
records.

The unit tests with screened jobs (``screen``, ``screen_backpressure``,
``screen_early_core``, ``screen_abort``, ``screen_random``,
``screen_random_late``, ``screen_reset_mid_traffic`` and
``screen_random_base`` of ``dv/unit/result``) give each verdict once the table
set of the job two decode tokens back is released, before its core result,
after it or at any time, and with ``+early_core`` give core results before
their tokens reach the head. Their expected SCREENED beats are packed in
``dv/unit/result/gen_cases.py`` from the interface specification, because the
model's record rules do not have SCREENED yet.

