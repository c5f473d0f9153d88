Interface specification
=======================

Cormorant-SCL decodes the PDCCH candidates and the PBCH blocks of one serving
cell, and in its base-station build also the UCI that the cell's UEs send.
Firmware configures candidates, RNTIs, DCI sizes, PBCH blocks and UCIs through
APB registers, upstream
logic streams the soft bits of each slot, and the instance writes one record per
decoded job and one summary per slot on the result stream. This page specifies
everything that is visible at the ports, which is what the testbench and the
reference model are written from.

Ports
-----

The instance has one clock and one synchronous active-low reset.

============== ===== ===== ===========================================================
Port           Dir   Width Meaning
============== ===== ===== ===========================================================
i_clk          in    1     clock, also the APB clock
i_rst_n        in    1     synchronous reset, active low
i_psel         in    1     APB4 select
i_penable      in    1     APB4 enable
i_pwrite       in    1     APB4 write
i_paddr        in    12    APB4 byte address
i_pwdata       in    32    APB4 write data
i_pstrb        in    4     APB4 write strobes
i_pprot        in    3     APB4 protection (ignored)
o_prdata       out   32    APB4 read data
o_pready       out   1     APB4 ready
o_pslverr      out   1     APB4 error
i_slot_strobe  in    1     one-cycle pulse at each slot boundary
i_sb_tvalid    in    1     soft-bit stream valid
o_sb_tready    out   1     soft-bit stream ready
i_sb_tdata     in    64    eight soft bits, one per byte lane
i_sb_tuser     in    5     bit 0 start of slot, bits 4:1 slot tag (first beat only)
i_sb_tlast     in    1     last beat of the slot's packet
o_res_tvalid   out   1     result stream valid
i_res_tready   in    1     result stream ready
o_res_tdata    out   64    result beat
o_res_tlast    out   1     last beat of a record
o_irq          out   1     level interrupt, active high
============== ===== ===== ===========================================================

Builds
------

One top-level parameter of ``cmr_top`` selects the build. Both builds have the
ports above.

========= ==== ======= ========================================================
Parameter Type Default Meaning
========= ==== ======= ========================================================
UCI_EN    bit  1'b0    0 builds the phone build, 1 the base-station build,
                       which also decodes UCI jobs (see Uplink control)
========= ==== ======= ========================================================

The phone build contains no UCI logic or memory. Its records, registers and
cycle counts are those of release 1.2, except that VERSION reads release 1.4
and the CAPS register and the SC pre-screen's fields exist (with the screen
off, as after reset). It answers every UCI address as unmapped.
The base-station build with no VALID UCI descriptor gives exactly the phone
build's records, CYCLES included, and reads the same values at every address
that both builds map, except CAPS. Software tells the builds apart by CAPS.

Reset
-----

While ``i_rst_n`` is low every output is quiet: ``o_pready``, ``o_pslverr``,
``o_sb_tready``, ``o_res_tvalid`` and ``o_irq`` are 0 and no transfer is taken on
any port. No state survives a reset. Registers return to the reset values of the
register map, the generation and slot sequence number restart at 0, queued jobs
and records are lost, and the soft-bit banks are treated as empty. A record
being transferred is cut without its ``TLAST``, so the result sink must be
reset with the instance and drop a partial record. A soft-bit beat that is on
hold (see Soft-bit input) when reset comes is lost, neither written nor
counted.

``o_pready`` is a register. It is 0 during reset, in the first cycle after it
and in the wait state of every read, which is the cycle after the read's setup
phase. It is 1 in every other cycle, whether or not an access is in progress,
because the master samples it only in the access phase. So a write completes
with no wait state and a read with exactly one (see Registers). An APB access
whose setup phase is the first cycle after reset is served normally. A read
set up there returns the registers as they stand in the second cycle after
reset (see Read timing), so it sees the status bits set by an event of the
first cycle after reset. An access phase that was held through reset is served
as if the first cycle after reset were its setup phase. A held write gets one
wait state and completes in the second cycle after reset. A held read gets two
wait states and completes in the third cycle after reset, with the values of
the second cycle after reset.

``o_sb_tready`` is 0 until the cycle after the first slot strobe after reset.

Soft-bit input
--------------

A beat carries eight soft bits. Lane i (bits 8i+7 to 8i) holds a 6-bit two's
complement value in bits 8i+5 to 8i, and bits 8i+7 and 8i+6 are ignored. A
positive value favours bit 0. PDCCH and PBCH soft bits are as received, still
scrambled, while UCI soft bits arrive descrambled (see Uplink control).
A slot's soft bits come CCE by CCE, 108 per CCE, packed densely, so soft bit i
of the slot is in beat i/8, lane i mod 8, and CCE c starts at soft bit 108c. A
slot is one packet of at most 96 CCEs (1,296 beats). Its first beat has
``TUSER[0]`` set and carries the slot tag, the low 4 bits of the slot sequence
number, in ``TUSER[4:1]``. Its last beat has ``TLAST``.

Every slot strobe starts a new slot sequence number, whether the slot opens or
is dropped. The first strobe after reset is slot 0. Let d be the tag of a first
beat minus the low 4 bits of the current slot number (that of the latest
strobe), modulo 16. A first beat is handled as follows:

======================================== ==========================================
Case                                     Outcome
======================================== ==========================================
d = 0, slot open, no packet yet          packet is written into the slot's bank
d = 0, slot dropped                      packet discarded through its TLAST,
                                         counted in the overrun entry
d = 0, slot already has had its packet   packet discarded, counted
d from 1 to 7 (early)                    taken and put on hold, then handled as a
                                         first beat in the cycle after the strobe
                                         that makes its slot current (d = 0)
d from 8 to 15 (late)                    packet discarded through its TLAST, counted
======================================== ==========================================

Further rules:

* A beat without ``TUSER[0]`` where a first beat is expected is discarded and
  counted.
* Beats past 1,296 before ``TLAST`` are accepted, discarded and counted.
* A strobe while a packet is being written ends the packet. Its length is frozen,
  the slot is flagged short and the rest of the packet is discarded and counted.
* A first beat inside a packet or inside a discard ends it. The packet being
  written is frozen at that point and flagged short, and the new beat is handled
  as a first beat.
* A slot whose packet has not ended with ``TLAST`` by the next strobe is flagged
  short, and so is a slot that received no packet.

A slot's written length is frozen at its ``TLAST`` or at the first event above
that ends it. Soft bits past the written length read as zero, so a short slot
never decodes stale data. Discarded beats are always accepted. Each discarded
beat is counted exactly once. Its event (ERR_STATUS.BEATS_DROPPED,
IRQ_STATUS.ERROR and the BEATS_DROPPED count) is the cycle after its transfer
(see Read timing). It is counted in the overrun entry when the latest strobe
dropped its slot, and otherwise in the dropped-beat count of the next slot
summary to be presented for posting. A beat discarded while a summary is
already presented and waits for room in the result FIFO is counted in the
following summary. A beat discarded for a dropped slot in or after the cycle in
which the context holding its overrun entry is released is counted in the
dropped-beat count of the next slot summary.

``o_sb_tready`` is driven from flops only and never depends on the beat that is
offered. After the first strobe it is 1, so a packet moves at one beat per
cycle, except while a beat is on hold. The hold takes one beat. If an early
first beat is taken in cycle t, ``o_sb_tready`` is 0 from cycle t+1. When the
strobe that makes the beat's slot current comes in cycle s (s at least t), the
beat is handled in cycle s+1 exactly like a first beat taken in that cycle, and
``o_sb_tready`` is 1 again from cycle s+2. A strobe that leaves d at 1 or more
keeps the beat on hold.

For example, take slot 5 as current and a first beat tagged 7 taken in cycle
100. Strobes in cycles 300 and 900 make slots 6 and 7 current. The beat is still
early after the first of them (d = 1), so it is handled in cycle 901, as the
first beat of slot 7, and the next beat can be taken from cycle 902.

Requests that meet in one cycle:

============================================ ======================================
Case                                         Outcome
============================================ ======================================
beat taken in a strobe cycle                 belongs to the slot before that strobe
early first beat taken in a strobe cycle     d is taken against the slot before that
                                             strobe, the beat is put on hold, and if
                                             that strobe makes its slot current it
                                             is handled in the next cycle
held beat handled in a strobe cycle (its     handled like a beat taken in that
slot was made current by a strobe in the     strobe cycle, so it belongs to its own
cycle before)                                slot, and the strobe then ends that
                                             slot's packet if it is still open
reset while a beat is on hold                the beat is lost, neither written nor
                                             counted
============================================ ======================================

A job may start decoding before its slot's packet has ended, as soon as its own
soft bits have been written.

A job's soft bits are complete when the beat that holds its last soft bit,
soft bit 108 (CCE + AL) - 1 (108 (CCE + 8) - 1 for a PBCH job and
4 START + E - 1 for a UCI job), lies within its slot's written length.
Otherwise the job waits until the length is frozen, decodes what was written
with zeros for the rest, and its record has ``INCOMPLETE`` set. A DCI record
can still report a DCI then, because the CRC under the RNTI guards it, but a
PBCH or UCI record is never FOUND from incomplete soft bits (see Broadcast
channel and Uplink control). For example, a packet whose ``TLAST`` comes with
beat 499 (the first 500 beats, soft bits 0 to 3,999) completes CCE 0 to 36, so
a job at CCE 32 with AL 4 (last soft bit 3,887, beat 485) is complete and a job
at CCE 36 with AL 1 (last soft bit 3,995, beat 499) is complete too, while a
job at CCE 36 with AL 2 (last soft bit 4,103, beat 512) is incomplete. A
slot that received no packet has every job incomplete.

Slots and contexts
------------------

The instance has two slot contexts, A and B. A slot occupies a context from its
strobe until its summary (and the overrun entry that follows it, if any) has
entered the result FIFO. Slots are opened alternately in A and B, starting with
A after reset. The context is free from the cycle after the one in which it was
released. Summaries are posted, and contexts released, in the order in which
the slots opened. An empty slot's summary, for example, waits for that of a
heavy slot opened before it.

A strobe opens a slot when the context it needs is free and no expansion is
running. Otherwise the slot is dropped, any pending commit stays pending, and
the slot joins the overrun entry of the context of the latest opened slot. An
overrun entry records the first dropped sequence number, the number of dropped
slots and the beats discarded for them. It is posted as a summary with the
OVERRUN flag right after that context's own summary, so two separate runs of
dropped slots are reported separately.

Opening a slot takes a snapshot of the active configuration (generation, RNTIs,
list size, numerology, early-termination enable, and the PBCH fields N_ID,
L_max, known mask and known values) into the context. Every job of the slot runs
under that snapshot. The descriptor tables (candidate, PBCH and UCI
descriptors) are not part of the snapshot. Expansion reads them from the
active bank while it runs and copies what a job needs into the job. They cannot
change during expansion, because only a strobe that opens a slot applies a
commit and no slot opens while expansion runs.

Expansion
---------

Expansion starts in the cycle after the strobe and takes exactly 96 cycles in
the phone build. The base-station build first runs a UCI pass, which appends
the UCI jobs and takes G cycles, G being the number of groups of four UCI
descriptors that hold a VALID one (see Uplink control), so there expansion
takes 96 + G cycles, at most 104. The PDCCH passes read the 48 active
descriptors twice, first those with CSS set and then the others, each pass in
descriptor order, one descriptor per cycle. For each
descriptor with VALID set it forms one pair per size-mask bit, in size-table
order. A pair is skipped and counted when:

* the descriptor's CCE range passes CCE 95 (CCE + AL > 96) or its AL code is
  above 4,
* the selected size is 0 (unused),
* the RNTI mask is empty,
* K = A + 24 exceeds E = 108 x AL, or
* the slot already has 40 - P jobs, where P is the number of PBCH descriptors
  of the active bank with VALID set (see Broadcast channel). UCI jobs count
  among the slot's jobs. A pair that merges into an existing job (see below)
  takes no entry and is not skipped for the job limit.

A pair whose first CCE, aggregation level, payload size A and scrambling
``c_init`` value equal those of an existing job of the slot merges into it: its
RNTI mask is ORed into the job and nothing else changes. Otherwise the pair is
appended as a new job with the next job index (0 to 39), carrying its
descriptor index, CSS flag, size index and RNTI mask. After the second pass,
each PBCH descriptor with VALID set is appended as a PBCH job, in descriptor
order (see Broadcast channel). The PBCH jobs take no expansion cycle of their
own. Jobs are decoded in job order. A job may be prepared while expansion runs,
but its decoding starts only after expansion has ended, so that a later
descriptor can still add RNTIs. UCI jobs are the exception: nothing merges into
them, so each may start decoding as soon as it has been appended.

Each PDCCH job is decoded with the DCI size A, K = A + 24, E = 108 x AL soft bits
starting at soft bit 108 x CCE, N chosen by the rule of 3GPP TS 38.212 section
5.3.1 (n_max = 9), and the descrambling sequence of 3GPP TS 38.211 section
7.3.2.3 with the descriptor's ``c_init`` restarted at the job's first soft bit. Rate
recovery clamps each soft bit to -31 to 31, inverts its sign where the sequence
is 1, and adds it into the LLR of its codeword position in order of soft-bit
index, saturating to -127 to 127 after every addition. Punctured positions get
0 and shortened positions +127.

Deadline
--------

The deadline of slot k is loaded at strobe k+1 (opened or dropped) as
CYCLES_PER_MS >> MU minus DEADLINE_GUARD. CYCLES_PER_MS and MU are those of the
active bank after any commit applied at that strobe, and DEADLINE_GUARD is the
one of slot k's own snapshot, because the guard describes slot k's own jobs. The
value counts down by one per cycle.
A result below 1 expires at once. Once it has expired, every job of slot k that
has not started (whose soft bits have not begun to be read) is retired with
status DEADLINE, including jobs that expansion appends later. Started jobs
always finish. An out-of-range UCI job (status RANGE, see Uplink control) is
final when it is appended and is never retired by the deadline. For strobe k+1 in cycle s and a loaded value V, slot k is past
its deadline from cycle s + 2 + V (s + 2 when V is below 1), and no job of the
slot starts in or after that cycle.

Configuration, commit and generation
------------------------------------

The register file holds a shadow bank, which firmware writes, and an active
bank, which the hardware reads. Both hold the same fields. Writing COMMIT sets
COMMIT_PENDING. At the next strobe that opens a slot, if COMMIT_PENDING was set
before that cycle, the whole shadow bank is copied into the active bank at the
end of the strobe cycle, GENERATION increments and COMMIT_PENDING clears. The
slot opened by that strobe is the first to use the new generation. A dropped
strobe leaves the commit pending.

A shadow write that is set up while COMMIT_PENDING is set is refused with
PSLVERR and has no effect, so the committed bank is applied whole. This includes
a write set up in the strobe cycle that applies the commit and a write whose
access phase is that cycle (see Error timing). Writing CANCEL clears
COMMIT_PENDING so that firmware can edit again. The shadow bank keeps its
contents after a commit.

Requests that meet in one cycle:

=============================================== ============================================
Case                                            Outcome
=============================================== ============================================
COMMIT write in the cycle of an applying strobe the pending commit is applied, and
                                                COMMIT_PENDING is set again for the
                                                following strobe
COMMIT write in a strobe cycle, none pending    COMMIT_PENDING is set, applied at the next
                                                opening strobe
CANCEL write in the cycle of an applying strobe the commit is applied, CANCEL has no effect
COMMIT and CANCEL in one write                  PSLVERR, no effect
shadow write in a strobe cycle, none pending    written, and needs a COMMIT to take effect
strobe during expansion                         slot dropped, commit stays pending (expansion
                                                lasts 96 cycles, 96 + G in the base-station
                                                build)
=============================================== ============================================

Abort
-----

Writing ABORT marks every busy context as aborted. Jobs of an aborted context
that have not started are retired with status ABORTED, jobs appended to it later
too, and started jobs end within a few hundred cycles. A job record of an
aborted context carries status ABORTED, no payload, a metric of 0, RNTI index
15 and 0 cycles. Records enter the result FIFO whole, in one cycle, and the
abort check is made with the context's abort flag as it stood before that
cycle's clock edge, so a record entering at the same edge as the ABORT write is
posted normally. The same holds for a slot's summary, so a summary that
enters the FIFO at the edge of the ABORT write is posted without the ABORTED
flag. A RANGE record follows the same rule, so one that enters the FIFO after
the ABORT write is posted ABORTED. A posted record is never withdrawn. Each aborted slot whose summary has
not yet entered still yields its summary, with the ABORTED flag. Soft-bit input continues, a pending
commit is kept and the next strobe opens a slot normally.

=============================================== ============================================
Case                                            Outcome
=============================================== ============================================
ABORT in a strobe cycle                         the contexts busy before the strobe are
                                                aborted, the slot opened by it is not
ABORT and deadline expiry in one cycle          the jobs are ABORTED
ABORT as a record enters the FIFO               that record is posted unaborted
ABORT with no context busy                      the ABORT_DONE event is the cycle after the
                                                write's access phase, so the IRQ_STATUS
                                                bit (and ``o_irq``, if enabled) is 1 from
                                                the second cycle after it
ABORT after DEADLINE retirements of the slot    DEADLINE records already posted stay,
began                                           and every record of the slot that enters
                                                the FIFO later is ABORTED, retired by the
                                                deadline or not
=============================================== ============================================

ABORT_BUSY reads 1 from an ABORT write until every context aborted so far has
been released, and ABORT_DONE is raised when it clears. For example, when
ABORT is written while slot X holds a context and again after slot Y has
opened, the release of X raises nothing and that of Y raises ABORT_DONE. A
slot's summary waits until the slot's packet has ended (``TLAST`` or the next
strobe), so an aborted slot's ABORT_DONE does too. No job of an aborted context
starts in the cycle of the ABORT write.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Writes complete with
no wait state and reads with exactly one, refused reads included (see Read
timing), except for an access phase held through reset (see Reset). PSLVERR
is returned, with no effect and read data 0, for an unmapped or unaligned
address, a write with PSTRB other than 4'hF, a write to a read-only register, a
shadow write set up while COMMIT_PENDING is set, and a write of an illegal
field value (LIST = 0 or 5 to 7, a DCI size other than 0 or 12 to 140, an AL code above 4,
a CCE above 95, an N_ID above 1007, an LMAX code of 3 or a PBCH descriptor CCE
above 88). No UCI descriptor field is refused for its value (see Uplink
control). PPROT is ignored. Reserved bits read 0 and ignore writes.

The shadow bank is at 0x040 to 0x1DC in the phone build and at 0x040 to 0x2FC
in the base-station build, and reads back what was written. The active bank
reads at the same offsets plus 0x400 (0x440 to 0x5DC, or 0x440 to 0x6FC) and
is read only. Unused words inside these ranges (0x04C, 0x070 to 0x07C, 0x0A0
to 0x0FC, 0x1CC, 0x1E0 to 0x1FC and their active copies) are unmapped. In the phone build the UCI descriptors (0x200 to 0x2FC and 0x600 to
0x6FC) and UCIS (0x3F4) are unmapped too, so an access to them ends with
PSLVERR and read data 0. CAPS exists in both builds.

======= ================ ====== =========== =====================================================
Address Register         Access Reset       Fields
======= ================ ====== =========== =====================================================
0x000   ID               RO     0x434D5253  block identifier
0x004   VERSION          RO     0x00010004  bits 31:16 major, bits 15:0 minor (release 1.4)
0x008   CTRL             WO     0           bit 0 COMMIT, bit 1 CANCEL, bit 2 ABORT (write 1)
0x00C   STATUS           RO     0           bit 0 COMMIT_PENDING, bit 1 ABORT_BUSY,
                                            bit 2 CTX_A_BUSY, bit 3 CTX_B_BUSY,
                                            bits 31:16 GENERATION (active). A busy
                                            bit is 1 while its context holds a slot,
                                            from the slot's strobe until the context's
                                            release (see Slots and contexts), so a 0
                                            means that the context is free for the
                                            next strobe that needs it.
0x010   IRQ_STATUS       W1C    0           bit 0 SUMMARY, bit 1 DCI, bit 2 COMMIT,
                                            bit 3 ABORT_DONE, bit 4 ERROR, bit 5 PBCH,
                                            bit 6 UCI (reserved in the phone build)
0x014   IRQ_ENABLE       RW     0           bits 6:0, as IRQ_STATUS (bit 6 is reserved
                                            in the phone build)
0x018   SLOT_SEQ         RO     0           bits 15:0 sequence number of the latest strobe
0x01C   ERR_STATUS       W1C    0           bit 0 BEATS_DROPPED, bit 1 PAIRS_SKIPPED,
                                            bit 2 SLOT_DROPPED, bit 3 DEADLINE
0x020   SLOTS_OPENED     RO     0           count of opened slots
0x024   SLOTS_DROPPED    RO     0           count of dropped slots
0x028   RECORDS          RO     0           count of job, PBCH and UCI records posted
0x02C   DCIS             RO     0           count of DCI records posted
0x030   BEATS_DROPPED    RO     0           count of discarded soft-bit beats
0x034   PAIRS_SKIPPED    RO     0           count of skipped pairs
0x038   DEADLINE_JOBS    RO     0           count of DEADLINE retirements, made in job
                                            order as the pipeline reaches each job.
                                            After an ABORT the rest of the slot is
                                            retired ABORTED, and a job counted here
                                            can still be posted ABORTED.
0x03C   PBCHS            RO     0           count of PBCH records with status FOUND posted
0x040   CFG              RW     0x00000003  bits 2:0 LIST (1 = 2, 2 = 4, 3 = 8, 4 = 16 paths),
                                            bits 5:4 MU (0 to 3 for 15 to 120 kHz),
                                            bit 8 ET_EN (early termination),
                                            bit 12 SCREEN_EN (see SC pre-screen)
0x044   DEADLINE_GUARD   RW     0x00000800  bits 15:0, cycles
0x048   CYCLES_PER_MS    RW     0x00061A80  bits 19:0, clock cycles per millisecond
0x050   CINIT0           RW     0           bits 30:0, scrambling c_init of seed 0
0x054   CINIT1           RW     0           bits 30:0, scrambling c_init of seed 1
0x058   SCREEN_THR0      RW     0x4C483420  screen thresholds of AL 1 to 8 (see SC pre-screen)
0x05C   SCREEN_THR1      RW     0x0000004D  screen threshold of AL 16 (see SC pre-screen)
0x060   DCI_SIZE0..3     RW     0           bits 7:0 payload size A (0 = unused),
                                            at 0x060 + 4i
0x080   RNTI0..7         RW     0           bits 15:0, at 0x080 + 4i
0x100   DESC0..47        RW     0           at 0x100 + 4i: bit 0 VALID, bit 1 CSS,
                                            bit 2 SEED, bits 10:4 CCE, bits 14:12 AL code
                                            (log2 of the aggregation level),
                                            bits 19:16 SIZE_MASK, bits 31:24 RNTI_MASK
0x1C0   PBCH_CFG         RW     0           bits 9:0 N_ID (0 to 1007), bits 17:16 LMAX
                                            (0 = 4, 1 = 8, 2 = 64)
0x1C4   PBCH_KMASK       RW     0           bit i: payload bit a_i is known
0x1C8   PBCH_KVAL        RW     0           bit i: asserted value of a_i (used where
                                            PBCH_KMASK bit i is set)
0x1D0   PBCH_DESC0..3    RW     0           at 0x1D0 + 4i: bit 0 VALID, bits 10:4 CCE
                                            (0 to 88), bits 14:12 V
0x200   UCI_DESC_LO0..31 RW     0           at 0x200 + 8i: bit 0 VALID, bits 27:16 START
                                            (the first soft bit is 4 x START),
                                            base-station build only
0x204   UCI_DESC_HI0..31 RW     0           at 0x204 + 8i: bits 13:0 E, bits 26:16 A,
                                            base-station build only
0x3F0   CAPS             RO     see below   bit 0 UCI, bit 1 SCREEN, bits 15:8 UCI
                                            descriptors per bank
0x3F4   UCIS             RO     0           count of UCI records with status FOUND posted,
                                            base-station build only
======= ================ ====== =========== =====================================================

CAPS reads 0x00002003 in the base-station build (UCI and SCREEN set, 32
descriptors per bank) and 0x00000002 in the phone build (SCREEN set). Its other
bits are 0.

CTRL reads as 0 without PSLVERR. A CTRL write with both COMMIT and CANCEL set
is refused whole, so its ABORT bit has no effect either. A COMMIT write while
COMMIT_PENDING is set keeps it set, and a CANCEL write with none pending changes
nothing. Only the fields named here are checked for illegal values, and a
descriptor's CCE and AL code, and a PBCH descriptor's CCE, are checked whether
VALID is set or not. V is never refused: bit 2 of V is ignored while LMAX is 0
(L_max 4), whichever of the two registers was written last.
SLOT_DROPPED is set by every strobe that drops its slot. ERROR is set in every
cycle in which an event sets an ERR_STATUS bit, whether or not that bit was
already set. PAIRS_SKIPPED and its ERR_STATUS bit count one skipped pair per
cycle and can follow the end of expansion by up to 192 cycles.

The counters are 32 bits and wrap. An IRQ_STATUS or ERR_STATUS bit that is set
by an event in the same cycle as a W1C write clears it stays set. ``o_irq`` changes
at the same clock edge as IRQ_STATUS and IRQ_ENABLE, so in every cycle it equals
the OR of IRQ_STATUS AND IRQ_ENABLE as they stand in that cycle.

Interrupt causes:

=========== ===============================================================
Cause       Set when
=========== ===============================================================
SUMMARY     a slot summary (overrun summaries included) enters the FIFO
DCI         a job record with status DCI enters the FIFO
PBCH        a PBCH record with status FOUND enters the FIFO
UCI         a UCI record with status FOUND enters the FIFO (base-station build)
COMMIT      a commit is applied
ABORT_DONE  ABORT_BUSY clears (see Abort)
ERROR       any ERR_STATUS bit is set by an event
=========== ===============================================================

Read timing
~~~~~~~~~~~

A read takes three cycles: its setup phase (cycle c), a wait state (cycle c+1,
``o_pready`` 0) and the cycle in which it completes (cycle c+2, ``o_pready``
1). The address is decoded at the end of the setup phase, and ``o_prdata`` is
loaded from the register file at the end of the wait state. So a read returns
every register as it stands in its wait state, after the clock edge that starts
that cycle. A change made at the edge that ends the wait state, or later, is
seen by the next read. From the first clock edge of reset on, ``o_prdata`` is 0
in every cycle but the last of a read, the wait state included, and it is 0 for
a read that ends with PSLVERR. Writes have no wait state. They and W1C clears
take effect at the clock edge that ends the access phase, and PSLVERR is decided
one cycle earlier (see Error timing).

An event in cycle e sets its IRQ_STATUS and ERR_STATUS bits at the edge that ends
cycle e and steps its counter one edge later, at the end of cycle e+1. A strobe
in cycle s that applies a commit changes COMMIT_PENDING, GENERATION and the
active bank at the end of cycle s. So a read whose setup phase is cycle c sees
an event's status bit when e is at most c, its count when e is at most c-1, and
the commit when s is at most c. The busy bits of STATUS and SLOT_SEQ are read as
they stand in cycle c+1.

For example, when ``o_irq`` rises in cycle 501 because a DCI record set
IRQ_STATUS.DCI at the end of cycle 500, a read set up in cycle 500 already
returns DCI set, because it samples in cycle 501. DCIS includes that record
only in a read set up in cycle 501 or later, which completes in cycle 503.

Reads that meet other requests:

=============================================== ============================================
Case                                            Outcome
=============================================== ============================================
event or applying strobe in the setup phase of  the read sees its status bit and the
a read                                          commit, but not its count
event or applying strobe in the wait state or   the read returns the value before it, and
the last cycle of a read                        the next read sees it
counter event in the cycle before a read's      the read sees the count after it
setup phase
read set up in the first cycle after reset      one wait state, values of the second cycle
                                                after reset, so a status bit set by an
                                                event of the first cycle is seen and its
                                                count is not
read access phase held through reset            two wait states, completes in the third
                                                cycle after reset with the values of the
                                                second cycle after reset
read set up right after a write's access        the read sees the write, including a W1C
phase (back to back)                            clear and a bit that an event in the
                                                write's access phase set again
write set up right after a read completes       the read's data is not affected, and the
                                                write has no wait state
read set up right after a read completes        each read returns the values of its own
                                                wait state
=============================================== ============================================

Error timing
~~~~~~~~~~~~

``o_pslverr`` is driven from two registers, a completion flag and the refusal,
and is gated by reset. The refusal is loaded at the end of the setup phase, or
at the end of the first cycle after reset for an access phase held through
reset, so we decide a refusal in that cycle. The completion flag is loaded at
the same edge for a write and at the end of the wait state for a read. The
decision uses the address,
PWRITE, PSTRB and PWDATA of that cycle and COMMIT_PENDING as it stands in it,
after the clock edge that starts it. APB keeps the transfer's signals stable
into the access phase, so the only input that can differ there is
COMMIT_PENDING, which an applying strobe in the setup cycle clears. A read is
refused for its address only. The decision holds for the whole transfer. A
write refused in its setup cycle has no effect even when COMMIT_PENDING is clear
in its access phase, and a write accepted in its setup cycle is taken.
``o_pslverr`` is 1 only in the cycle in which a refused transfer completes and
0 in every other cycle, including the setup phase that decided it and the wait
state of a refused read.

For example, when firmware writes COMMIT and then, back to back, a descriptor,
COMMIT_PENDING is set at the edge that ends the COMMIT write's access phase.
That edge starts the descriptor write's setup cycle, so the descriptor write is
refused.

Refusals that meet other requests:

=============================================== ============================================
Case                                            Outcome
=============================================== ============================================
shadow write set up in the cycle of a strobe    PSLVERR, no effect, the commit is applied
that applies a commit
shadow write whose access phase is the cycle    PSLVERR, no effect, the commit is applied
of an applying strobe
shadow write set up in a strobe cycle that      PSLVERR, no effect, the commit stays pending
drops its slot, with a commit pending
shadow write set up in the cycle after an       written
applying strobe
shadow write set up right after a COMMIT        PSLVERR, no effect, also when its setup
write's access phase (back to back)             cycle is an applying strobe cycle, which
                                                then applies that COMMIT
shadow write set up right after a CANCEL        written, also when the CANCEL's access phase
write's access phase                            was the cycle of an applying strobe
access set up right after a refused access      PSLVERR only in the cycle in which the
                                                refused access completes
access set up in the first cycle after reset    decided from the reset values, a write with
                                                no wait state and a read with one
write access phase held through reset           one wait state, decided in the first cycle
                                                after reset from the reset values, so a
                                                shadow write that COMMIT_PENDING would have
                                                refused before the reset is written
read access phase held through reset            two wait states, decided in the first cycle
                                                after reset, PSLVERR in the third
=============================================== ============================================

Records
-------

Results are 64-bit beats on an AXI4-Stream with backpressure. Each record is one
packet with ``TLAST`` on its last beat. Every job yields exactly one record (a
job, PBCH or UCI record) and every opened slot exactly one summary, written after the last job record of
that slot. Records of a slot are in job order. Fields not listed are 0.

Job record, beat 0:

====== ========== ==================================================
Bits   Field      Meaning
====== ========== ==================================================
63:60  TYPE       1
59:58  STATUS     0 DCI, 1 NO_DCI, 2 DEADLINE, 3 ABORTED
56     INCOMPLETE the job's soft bits were not all written (see
                  Soft-bit input), 0 for DEADLINE and ABORTED
55:40  SLOT       slot sequence number
39:24  GEN        generation of the slot's configuration
23:18  JOB        job index
17:12  DESC       index of the descriptor that created the job
11:5   CCE        first CCE
4:2    AL         aggregation level code
1:0    SIZE       size-table index of the pair that created the job
====== ========== ==================================================

Job record, beat 1:

====== ======== ==================================================
Bits   Field    Meaning
====== ======== ==================================================
63:56  A        payload size
55:52  RIDX     RNTI index of a DCI, 15 otherwise
51:36  RNTI     RNTI value of a DCI, 0 otherwise
35:16  METRIC   path metric of a DCI (saturating), 0 otherwise
15:0   CYCLES   decode cycles from the job's start in the core to
                its result (saturating), 0 for DEADLINE, ABORTED
                and SCREENED. They depend only on the job (code,
                soft bits, list size and early termination).
====== ======== ==================================================

A DCI record has ceil(A/64) further beats holding the payload in transmission
order: payload bit a_i is in beat 2 + i/64, bit 63 - (i mod 64). The longest
record is five beats.

A PBCH job yields a PBCH record of three beats instead of a job record, whatever
its status. Its STATUS is 0 FOUND, 1 NOT_FOUND, 2 DEADLINE or 3 ABORTED.

PBCH record, beat 0:

====== ========== ==================================================
Bits   Field      Meaning
====== ========== ==================================================
63:60  TYPE       3
59:58  STATUS     0 FOUND, 1 NOT_FOUND, 2 DEADLINE, 3 ABORTED
56     INCOMPLETE the block's soft bits were not all written, 0 for
                  DEADLINE and ABORTED
55:40  SLOT       slot sequence number
39:24  GEN        generation of the slot's configuration
23:18  JOB        job index
13:12  PDESC      index of the PBCH descriptor
11:5   CCE        first CCE
2:0    V          SSB index LSBs used for the second scrambling (bit 2
                  is 0 at L_max 4)
====== ========== ==================================================

PBCH record, beat 1:

====== ======== ==================================================
Bits   Field    Meaning
====== ======== ==================================================
63:56  A        32
53:52  LMAX     LMAX code of the slot's configuration
35:16  METRIC   path metric of a FOUND block (saturating), 0 otherwise
15:0   CYCLES   decode cycles (saturating), 0 for DEADLINE and ABORTED
====== ======== ==================================================

PBCH record, beat 2:

====== ======== ==================================================
Bits   Field    Meaning
====== ======== ==================================================
63:32  PAYLOAD  a_0 to a_31 in natural order, a_i in bit 63 - i,
                0 unless FOUND
31:0   MASK     known mask applied, a_i in bit 31 - i, 0 for DEADLINE
                and ABORTED
====== ======== ==================================================

Summary, beat 0:

====== ========= =================================================
Bits   Field     Meaning
====== ========= =================================================
63:60  TYPE      2
58     ABORTED   the slot was aborted
57     OVERRUN   this summary reports dropped slots
56     SHORT     the slot's packet was short or missing
55:40  SLOT      slot sequence number (first dropped slot for OVERRUN)
39:24  GEN       generation of the slot (of the slot it follows for OVERRUN)
23:18  JOBS      number of jobs
17:12  DCIS      DCI records
11:6   DEADLINE  DEADLINE records
5:0    ABORTS    ABORTED records
====== ========= =================================================

Summary, beat 1:

====== ============= =============================================
Bits   Field         Meaning
====== ============= =============================================
63:48  BEATS         discarded soft-bit beats (saturating)
47:38  SKIPPED       skipped pairs
34:32  PBCHS         PBCH records with status FOUND
31:16  DROPPED       dropped slots (OVERRUN only, saturating)
5:0    UCIS          UCI records with status FOUND
====== ============= =============================================

A job record takes SLOT and GEN from the configuration snapshot of its slot.
DCIS, DEADLINE and ABORTS of a summary count the slot's job records by the
status they were posted with, after the abort check. JOBS, DEADLINE and ABORTS
include PBCH and UCI jobs and records, DCIS counts job records of TYPE 1 only,
PBCHS counts the PBCH records posted FOUND and UCIS the UCI records posted
FOUND. A RANGE record is counted in JOBS only, while the record of an
out-of-range job that is posted ABORTED counts in ABORTS like every ABORTED
record. RECORDS counts job, PBCH and
UCI records, DCIS only DCI records. An overrun summary carries
only TYPE, OVERRUN, SLOT, GEN, BEATS and DROPPED, with the GEN of the summary it
follows. It enters the FIFO in a later cycle than that summary, and its BEATS
include beats discarded up to the cycle before it enters.

A record enters the result FIFO whole, in one cycle, once the FIFO has room for
all its beats. The FIFO holds 64 beats. While it cannot take a record the
decoder stalls.

Decoding result
---------------

A job's record reports a DCI when some live path has passed every CRC check
under at least one RNTI of the job's mask. The path is the one with the best
metric among those, ties going to the lower path slot. Its RNTI index is the
lowest index left in its hypothesis mask, and the payload is read from its
information bits. Otherwise the status is NO_DCI. With early termination on or
off a job yields the same record except for CYCLES. The decoding algorithm,
including the exact metric, is specified in the decoding specification.

List size
---------

The list size L is 2, 4, 8 or 16 paths (LIST codes 1 to 4, the base-2
logarithm of L). Every job of a slot, PDCCH, PBCH and UCI, is decoded at the list
size of the slot's snapshot, so a commit that changes LIST takes effect with the
first slot opened after it and never changes a slot that is already open. A
larger list finds more weak DCIs and takes longer per job. At L of 8 or less
the records and CYCLES are those of release 1.1 on the same jobs.

The deadline guard covers two jobs in flight plus the posting of their
results, so it depends on the list size. Firmware writes DEADLINE_GUARD in the
same commit as LIST:

====== ======================= ===========================================
L      DEADLINE_GUARD          Decode budget per job (N = 512)
====== ======================= ===========================================
2 to 8 2,048 (the reset value) 650 cycles for K up to 64, 800 up to 164
16     3,072                   1,000 cycles for K up to 64, 1,400 up to 164
====== ======================= ===========================================

A guard that is too small for the list size costs DEADLINE records, never a
mixed generation or a lost record. Because slot k's deadline uses the guard of
slot k's snapshot, a commit at strobe k+1 that changes LIST and
DEADLINE_GUARD together moves the deadline of slot k+1 and not that of slot k.

The base-station build needs a larger guard once UCI descriptors are in use,
because a UCI job whose rate recovery begins just before the deadline still
has to be staged, decoded and posted. For E = 8,192 the channel interleaver
has T = 128 rows, so rate recovery takes about E/4 + 2T = 2,304 cycles, and the
decode at N = 512 has the budget of 800 cycles (1,400 at L = 16). We add both to
the phone build's guard (5,152 and 6,776 cycles) and round up to a multiple of
256. Shortened CRC11 codes with K near 164 take up to 831 cycles at L = 8, above
the budget (see Known issues), and 2,304 + 831 + 2,048 = 5,183 still rounds up
to the same guard.
The DEADLINE_GUARD values are then:

====== ============ ==================================
L      Phone build  Base-station build, UCI descriptors
                    in use
====== ============ ==================================
2 to 8 2,048        5,376
16     3,072        6,912
====== ============ ==================================

The reset value is 2,048 in both builds, so that the base-station build with no
UCI descriptor keeps the phone build's deadlines and records. Firmware writes
the base-station value in the same commit that first sets a UCI descriptor
VALID.

PBCH jobs come last in a slot's job order, so under a heavy slot they are the
first jobs retired at the deadline. The core decodes one job at a time, and
slots that follow each other with the same load must each fit in one slot
period on average. At numerology 3 with the reset CYCLES_PER_MS (400,000, a slot
of 50,000 cycles) and the decode budgets above, all four PBCH jobs of every slot
finish under any job list at L of 8 or less ((50,000 - 4 x 650) / 800 is above
the 36 PDCCH jobs that fit beside four PBCH jobs), and at L = 16 under at most
32 PDCCH jobs of K up to 164 beside the four PBCH jobs ((50,000 - 4 x 1,000) /
1,400 = 32.9). A job list past this load can lose its PBCH jobs to the
deadline in every slot. In the base-station build the UCI jobs come first in
job order, so under load the deadline retires PDCCH and PBCH jobs first and
UCI jobs last.

Broadcast channel
-----------------

The instance also decodes the PBCH of its cell's SS/PBCH blocks (3GPP TS 38.212
section 7.1 and TS 38.211 section 7.3.3), as jobs of the same pipeline. A PBCH
block is a polar code with A = 32, K = 56, E = 864 and N = 512, CRC24C with no
leading ones and no RNTI, CRC interleaving, repetition rate matching and no
coded-bit interleaving. The payload a_0 to a_31 is in its natural order: the 24
MIB bits, then the four SFN LSBs (a_24 is the 4th LSB, a_25 the 3rd, a_26 the
2nd, a_27 the LSB), the half-frame bit a_28, and a_29 to a_31.

Configuration. PBCH_CFG, PBCH_KMASK, PBCH_KVAL and the four PBCH_DESC
registers are bank fields and follow the shadow, commit, generation and refusal
rules of every other field. A descriptor names the first CCE unit of the
block's 864 soft bits, which fill eight units from soft bit 108 x CCE, so CCE is
at most 88. PBCH soft bits share the 96 CCE units of a bank with the CORESET's
candidates and may overlap them, in which case both jobs decode from the same
soft bits. A bank holds 10,368 soft bits: for example 56 CCEs of CORESET and
four non-overlapping PBCH blocks (32 units) fit in 88 units. A slot can hold
more SS/PBCH blocks than four, and the host chooses which to decode.

Jobs. Expansion appends a PBCH job for each descriptor with VALID set, in
descriptor order, after the PDCCH jobs of the second pass, and reserves their
list entries from its start (see the job limit of 40 - P in Expansion), so a
PBCH job is never skipped. PBCH jobs are never merged with PDCCH pairs. They
follow the same rules as every job for order, deadline, abort, records and
summaries, and yield one PBCH record each.

Descrambling. The job's soft bits are descrambled with the sequence of TS 38.211
section 5.2.1 with c_init = N_ID, starting at c(864 v), where v is the
descriptor's V with bit 2 cleared when L_max is 4 (the second scrambling of
section 7.3.3.1). Rate recovery then clamps, descrambles and combines the
repetitions exactly as for a PDCCH job with E = 864 and N = 512.

Known bits. PBCH_KMASK bit i asserts that payload bit a_i has the value of
PBCH_KVAL bit i. The unscrambled bits are a_25, a_26 and a_28, and a_29 to a_31
too at L_max 64. The payload interleaving of TS 38.212 section 7.1.1 moves
a_i to CRC-input position G(g), where g runs through the table in groups: the
SFN bits a_1 to a_6 and a_24 to a_27 take g = 0 to 9 in that order, a_28 takes
g = 10, a_29 to a_31 take g = 11 to 13, and a_0 and a_7 to a_23 take g = 14 to
31. For example a_24 goes to G(6) = 10, a_25 to G(7) = 6 and a_26 to
G(8) = 24. The first scrambling of section 7.1.2 XORs
the bit at each scrambled position with c(v' M + j), where c is the sequence
with c_init = N_ID, M is 29 at L_max 4 and 8 and 26 at L_max 64, j counts the
scrambled positions before it in CRC-input order, and v' = 2 a_25 + a_26. When both a_25
and a_26 are in the mask, v' is known and the whole mask is applied. Otherwise
only the mask bits of unscrambled bits are applied. A known bit that is applied
is frozen at its transmitted value (its asserted value XOR its first-scrambling
chip, when it is scrambled), so the decoder uses it as a frozen bit. The mask
that was applied is reported in the record. A known value that contradicts the
transmission makes the block harder or impossible to find: the record is then
NOT_FOUND, or FOUND with a payload whose CRC passes under the applied known
values. Known bits change nothing else.

Result. A PBCH record is FOUND when some live path passes all 24 CRC rows, the
path being chosen as for a DCI (best metric, ties to the lower path slot). Its
payload is read from the path's decided bits and the applied known values, with
v' read from the decoded a_25 and a_26, the first scrambling undone and the
payload interleaving undone. METRIC and CYCLES are as for a DCI. With early
termination on or off a PBCH job yields the same record except for CYCLES.

A PBCH job whose soft bits are incomplete is decoded as usual, but its record
is NOT_FOUND with ``INCOMPLETE`` set, whatever the decoder found. Its METRIC and
PAYLOAD are 0, and CYCLES and MASK are as for any NOT_FOUND record. A block
that was never received would otherwise decode as the all-zero CRC input, which
passes CRC24C because the PBCH CRC has no leading ones and no RNTI.

Requests that meet a PBCH job:

=============================================== ============================================
Case                                            Outcome
=============================================== ============================================
PBCH_KMASK lacks a_25 or a_26                   only unscrambled known bits are applied,
                                                the record's MASK says which
V with bit 2 set while LMAX is 0 (L_max 4)      bit 2 is ignored, the record's V has it
                                                cleared
PBCH descriptor CCE above 88                    PSLVERR, no effect
full job list                                   PDCCH pairs that need a new job are skipped,
                                                every valid PBCH descriptor yields a job
PBCH block overlapping a candidate's CCEs       both jobs decode from the same soft bits
deadline expiry or ABORT before a PBCH job      PBCH record with status DEADLINE or
starts                                          ABORTED, beat 2 zero
packet ends before the block's last soft bit    record NOT_FOUND with INCOMPLETE set,
(ended before the block or inside it)           METRIC and PAYLOAD 0
commit changing N_ID or the known bits while    every PBCH job runs under its own slot's
the previous slot's PBCH jobs are queued        snapshot, and its record names that slot's
                                                generation
=============================================== ============================================


Uplink control
--------------

The base-station build also decodes the UCI that the cell's UEs send on PUCCH
formats 2, 3 and 4 and on PUSCH, coded with the uplink polar chain of 3GPP TS
38.212 (clauses 5.3.1, 5.4.1, 6.3.1 and 6.3.2). UCI jobs run in the same
pipeline as PDCCH and PBCH jobs, under the same slot snapshot, list size and
early-termination setting. Everything in this section exists only in the
base-station build.

A UCI of A payload bits (A at least 12) carries CRC6 for A up to 19 and CRC11
from A = 20, with no leading ones and no RNTI (clause 6.3.1.2.1), so K = A + 6
or K = A + 11. The code has n_max = 10 and no CRC interleaving, and for
18 ≤ K ≤ 25 it carries n_PC = 3 parity-check bits, one of them at a
minimum-weight position (n_PC^wm = 1) when E - K + 3 > 192 (clause 6.3.1.3.1).
Rate matching is that of clause 5.4.1 followed by the triangular channel
interleaver (I_BIL = 1, clause 5.4.1.3). The decoding specification gives the
code construction, the PC bits and the decoding rule. Here we state only what
is visible at the ports.

Configuration
~~~~~~~~~~~~~

Each bank holds 32 UCI descriptors of two words each, UCI_DESC_LOi at
0x200 + 8i and UCI_DESC_HIi at 0x204 + 8i:

====== ===== ====== =========================================================
Word   Bits  Field  Meaning
====== ===== ====== =========================================================
LO     0     VALID  the descriptor yields a UCI job
LO     27:16 START  first soft bit of the UCI in units of 4 soft bits, so the
                    UCI begins at soft bit 4 x START of the slot's packet
HI     13:0  E      number of soft bits (rate-matching output length)
HI     26:16 A      payload size in bits
====== ===== ====== =========================================================

The descriptors are bank fields and follow the shadow, commit and generation
rules of every other field. Expansion reads them from the active bank, as it
does the candidate descriptors, so a job carries the fields of its own slot's
generation. No field is refused for its value. A VALID descriptor always yields
a record, and values that the decoder cannot handle give the RANGE status
(see Out-of-range UCIs). A write to a UCI descriptor is therefore refused only
by the rules that apply to every bank word: a shadow write set up while
COMMIT_PENDING is set, PSTRB other than 4'hF, a write to the active copy and
an unaligned address.

Soft bits
~~~~~~~~~

UCI soft bits arrive descrambled and demultiplexed, so a UCI job applies no
descrambling. The UCI's E soft bits are contiguous in the slot's packet from
soft bit 4 x START, in the order f_0 to f_(E-1) of the rate-matching output,
after the channel interleaver. They share the bank's 10,368 soft bits with the
CORESET and the PBCH blocks and may overlap them, in which case every job
decodes from the same soft bits. A UCI's soft bits are complete when the beat
that holds soft bit 4 x START + E - 1 lies within the slot's written length
(see Soft-bit input).

Jobs
~~~~

Expansion begins with the UCI pass. It reads the descriptors four at a time,
in groups 4g to 4g + 3, and appends one UCI job per VALID descriptor in
descriptor order. A group with a VALID descriptor takes one cycle and a group
without one takes none. The PDCCH passes then run as in the phone build, and
the PBCH jobs are appended after them. So expansion takes 96 + G cycles, where
G (0 to 8) is the number of groups that hold a VALID descriptor, and UCI jobs
take the first job indices. For example, with descriptors 0, 5 and 30 VALID,
groups 0, 1 and 7 cost a cycle each, expansion takes 99 cycles, the UCI jobs
are jobs 0, 1 and 2, and the first PDCCH job is job 3. With no VALID
descriptor expansion takes 96 cycles and every cycle count is that of the
phone build.

UCI jobs are never merged, even when two descriptors are identical. Each is
final when it is appended and may start decoding at once, before expansion
ends. UCI jobs count among the slot's jobs for the limit of 40 - P (see
Expansion), so with at most 32 UCI and 4 PBCH jobs a full list skips PDCCH
pairs only, and at least four entries remain for them.

A strobe at any cycle of the longer expansion is a strobe during expansion and
drops its slot. The UCI pass skips no pair and delays the PDCCH passes and the
end of expansion alike, so PAIRS_SKIPPED can still follow the end of
expansion by up to 192 cycles.

Out-of-range UCIs
~~~~~~~~~~~~~~~~~

The decoder handles mother codes of at most 512 bits and K of at most 164, as
for DCIs. A VALID descriptor is out of range when any of these holds:

* A is below 12.
* K is above 164 (A above 153).
* N, by the rule of clause 5.3.1 with n_max = 10, is above 512.
* K + n_PC is above E.
* E is above 8,192.
* 4 x START + E is above 10,368.

In range, K is at most 164 and A at most 153, so a UCI is always a single code
block and its payload fits three beats. An out-of-range job is final when it is
appended. It never enters rate recovery or decoding, takes no decode slot and
is not retired by the deadline. It yields a UCI record with status RANGE in job
order, with INCOMPLETE, METRIC and CYCLES 0 and no payload beats. RANGE sets no
ERR_STATUS bit and raises no interrupt. The abort check is made when the record
enters the FIFO, as for every record, so a RANGE record that enters after an
ABORT write is ABORTED.

For example, A = 12 at E = 20 is out of range because K + n_PC = 21 is above
E. A = 150 at E = 100 is out of range because K = 161 is above E, and A = 100
at E = 1,700 because N is 1,024.

Result
~~~~~~

A UCI is FOUND when some live path passes every CRC6 or CRC11 row. The path is
the one with the best metric among those, ties going to the lower path slot,
as for a DCI or a PBCH block. The record carries its payload a_0 to a_(A-1) in
natural order and its absolute metric: the per-job saturating sum of the
metrics that the sorts subtracted plus the path's stored metric, saturated to
16 bits (see the decoding specification). Otherwise the status is NOT_FOUND.
With early termination on or off a UCI job yields the same record except for
CYCLES.

CRC6 over eight final paths passes noise often, so the host should judge a
FOUND UCI against a DTX threshold on METRIC. A noise-only UCI has a large
absolute metric even though its best stored metric is 0.

A UCI job whose soft bits are incomplete is decoded as usual, but its record
is NOT_FOUND with ``INCOMPLETE`` set, whatever the decoder found, and its
METRIC is 0. Its CYCLES are as for any NOT_FOUND record. A UCI that was never
received would otherwise decode as the all-zero CRC input, which passes
because the uplink CRC has no leading ones.

Latency
~~~~~~~

A UCI's latency runs from the cycle in which the beat that holds its last soft
bit (soft bit 4 x START + E - 1) is transferred to the cycle in which the last
beat of its record is transferred. At L = 8, with the instance idle and the
sink ready, it is at most 1,000 + ceil(E/8) cycles for every in-range A and E,
whichever of the 32 descriptors the UCI comes from. The ceil(E/8) term allows
for the row pass of the channel deinterleaving, which can only begin once the
last soft bit has arrived. A DCI has no such term, and its latency is counted
in the same way.

UCI record
~~~~~~~~~~

A UCI job yields a UCI record. It has two beats, and a FOUND record has
ceil(A/64) payload beats after them (at most three).

UCI record, beat 0:

====== ========== ==================================================
Bits   Field      Meaning
====== ========== ==================================================
63:60  TYPE       4
59:57  STATUS     0 FOUND, 1 NOT_FOUND, 2 DEADLINE, 3 ABORTED, 4 RANGE
56     INCOMPLETE the UCI's soft bits were not all written, set only
                  with NOT_FOUND
55:40  SLOT       slot sequence number
39:24  GEN        generation of the slot's configuration
23:18  JOB        job index
16:12  UDESC      index of the UCI descriptor
====== ========== ==================================================

UCI record, beat 1:

====== ======== ==================================================
Bits   Field    Meaning
====== ======== ==================================================
63:53  A        the descriptor's A, whatever the status
31:16  METRIC   absolute metric of a FOUND UCI (saturating), 0
                otherwise
15:0   CYCLES   decode cycles (saturating), 0 for DEADLINE, ABORTED
                and RANGE
====== ======== ==================================================

Payload bit a_i of a FOUND record is in beat 2 + i/64, bit 63 - (i mod 64).
For example, a FOUND record with A = 70 has four beats, with a_0 to a_63 in
beat 2 and a_64 to a_69 in bits 63 to 58 of beat 3.

Requests that meet a UCI job:

=============================================== ============================================
Case                                            Outcome
=============================================== ============================================
commit changing UCI descriptors while the       every UCI job keeps the fields of its own
previous slot's UCI jobs are queued             slot's expansion, and its record names that
                                                slot's generation
shadow UCI descriptor write set up while        PSLVERR, no effect
COMMIT_PENDING is set
write to an active UCI descriptor (0x600 to     PSLVERR, no effect
0x6FC)
UCI descriptor with E above 8,192, A below 12   written, and the job gets a RANGE record
or any other out-of-range value
two VALID descriptors with the same fields      two jobs and two records
UCI overlapping CORESET candidates or a PBCH    every job decodes from the same soft bits
block
full job list                                   PDCCH pairs that need a new job are skipped,
                                                every VALID UCI descriptor yields a job
deadline expiry before a UCI job starts         UCI record with status DEADLINE, two beats
deadline expiry before a RANGE job's record     RANGE record, the deadline does not apply
is posted
ABORT before a UCI job starts, or before a      UCI record with status ABORTED, two beats
RANGE record enters the FIFO
ABORT in the cycle a RANGE record enters the    the record is posted as RANGE
FIFO
packet ends before the UCI's first soft bit     record NOT_FOUND with INCOMPLETE set,
or inside the UCI                               METRIC 0, no payload
packet ends with the beat that holds the UCI's  the UCI is complete and decoded as usual
last soft bit
out-of-range UCI whose soft bits are also       RANGE record, INCOMPLETE 0
incomplete
strobe during the UCI pass                      slot dropped, commit stays pending
UCI descriptor or UCIS access in the phone      PSLVERR, read data 0
build
=============================================== ============================================

What the host places in the packet
----------------------------------

A bank holds 10,368 soft bits (1,296 beats), and the host lays out each slot's
packet in it as it likes. The CORESET's candidates and the PBCH blocks are
addressed in CCE units of 108 soft bits: a candidate at CCE c with AL a uses
soft bits 108c to 108 (c + a) - 1, and a PBCH block at CCE c uses the 864 soft
bits from 108c. A UCI is addressed in units of 4 soft bits and uses soft bits
4 x START to 4 x START + E - 1. Regions may overlap, and soft bits that no job
reads are ignored. The host writes PDCCH and PBCH soft bits as received and
UCI soft bits descrambled, each UCI in the order of its rate-matching output.

For example, a slot with a CORESET of 40 CCEs, two PBCH blocks and three UCIs
fits exactly:

================= ============ ================ ============================
Region            Soft bits    Descriptor       Fields
================= ============ ================ ============================
CORESET           0 to 4,319   DESC             CCE 0 to 39
PBCH block 0      4,320 to     PBCH_DESC0       CCE 40
                  5,183
PBCH block 1      5,184 to     PBCH_DESC1       CCE 48
                  6,047
UCI 0             6,048 to     UCI_DESC0        START 1,512, E 2,000
                  8,047
UCI 1             8,048 to     UCI_DESC1        START 2,012, E 1,152
                  9,199
UCI 2             9,200 to     UCI_DESC2        START 2,300, E 1,168
                  10,367
================= ============ ================ ============================

A packet that ends with beat 1,149 (soft bits 0 to 9,199) leaves UCI 2
incomplete and UCI 0 and UCI 1 complete. Because 4 x START need not be a
multiple of eight, a UCI can begin in the middle of a beat. START 1,513, for
example, begins at soft bit 6,052, lane 4 of beat 756.

SC pre-screen
-------------

The pre-screen runs a single-path SC decode of each DCI job beside the SCL
core and rejects the jobs whose SC path metric is too large for a codeword, so
that the core is freed for the other candidates. It is built in both builds
and is off after reset. With it off, every record, count and cycle figure is
that of release 1.3. With it on, a candidate that list decoding would have
decoded can be rejected, which the error-rate target of the screen bounds.

Configuration
~~~~~~~~~~~~~

SCREEN_EN and five thresholds are bank fields like every other. They are
written in the shadow bank, copied at a commit, taken into the slot's snapshot
at the strobe, and refused while COMMIT_PENDING is set. No value of them is
refused.

======= ================ ====== =========== =====================================================
Address Register         Access Reset       Fields
======= ================ ====== =========== =====================================================
0x040   CFG              RW     0x00000003  bit 12 SCREEN_EN, beside the fields above
0x058   SCREEN_THR0      RW     see below   bits 7:0 T_1, bits 15:8 T_2, bits 23:16 T_4,
                                            bits 31:24 T_8 (threshold of AL 1, 2, 4 and 8)
0x05C   SCREEN_THR1      RW     see below   bits 7:0 T_16 (threshold of AL 16)
======= ================ ====== =========== =====================================================

The active copies are at 0x458 and 0x45C. CAPS bit 1 (SCREEN) is set in both
builds, so CAPS reads 0x00000002 in the phone build and 0x00002003 in the
base-station build, and VERSION reads 0x00010004. The reset thresholds are the
defaults of the decoding specification (section SC pre-screen).

Rule
~~~~

Every job of a slot whose snapshot has SCREEN_EN set, except PBCH and UCI
jobs, is screened. Rate recovery forms the confidence sum M of the job, the
sum of ``|y[x]|`` over the positions x of the channel LLR buffer that are not
shortened (16 bits, it never saturates because 512 x 127 fits). The screen
decodes the job with one path and forms the SC path metric P (16 bits,
saturating), as the decoding specification defines. The job is rejected
exactly when 256 P > T M, with T the threshold of the job's aggregation
level. Otherwise it passes.

A passed job is decoded and reported exactly as with the screen off, CYCLES
included. A rejected job yields a job record with status SCREENED and no
payload.

Order of verdict and decode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The screen and the core each take jobs in job order. The core starts the
oldest prepared job that has not been rejected without waiting for its
verdict, so an idle instance starts a decode at the same cycle whatever
SCREEN_EN says. A reject that arrives while the core decodes that job cancels
the decode within the abort's cycle bound. A job rejected before the core
reaches it never enters the core. The record is posted once the verdict and,
where the core started the job, the core's result or cancellation are both
known, so it depends on the verdict and never on which came first:

=============================================== ============================================
Case                                            Outcome
=============================================== ============================================
reject before the core starts the job           SCREENED, the core never starts the job
reject while the core decodes the job           SCREENED, the decode is cancelled
reject in the cycle the core's result is ready  SCREENED
or after it
pass after the core finished the job            the core's record, unchanged
core ends the job (early termination) before    the core's record once the verdict passes,
the verdict                                     SCREENED if it rejects
ABORT while the job is in the screen or the     ABORTED, whatever the verdict
core
deadline expiry before the job's rate recovery  DEADLINE, no screen decode
begins
commit changing SCREEN_EN or a threshold,       applies from the slot opened at the next
written before the strobe's cycle               strobe, every job keeps its own slot's
                                                snapshot
commit written in the strobe's cycle            applies at the following strobe
SCREEN_EN set, every threshold 255              only a job with 256 P > 255 M is rejected
SCREEN_EN set, every threshold 0                every job with P above 0 is rejected
=============================================== ============================================

With the screen on the core can be freed early, so a job that the deadline
retires with the screen off can start and be decoded with it on. The
deadline guard is unchanged, because the screen adds no cycle to a started
job.

SCREENED record
~~~~~~~~~~~~~~~

A SCREENED record is a job record with STATUS 1 (NO_DCI) and bit 57
(SCREENED) set. Bit 57 is 0 in every other record, so software that does not
know the screen reads a SCREENED record as a job without a DCI.

====== ========== ==================================================
Bits   Field      Meaning
====== ========== ==================================================
63:60  TYPE       1
59:58  STATUS     1
57     SCREENED   1, the screen rejected the job
56     INCOMPLETE as for NO_DCI
55:0   ...        as in a job record
====== ========== ==================================================

Beat 1 of a SCREENED record carries A, RIDX 15, M in bits 51:36 (the RNTI
field of a DCI), P in bits 35:16 (the METRIC field, zero-extended) and CYCLES
0. It has no payload beats. A SCREENED job counts in JOBS and in the new
SCREENED field of its summary (beat 1, bits 11:6), and in RECORDS. An ABORTED
record is posted whenever the abort check at the record's entry into the FIFO
finds the context aborted, whatever the verdict, as for every record.
