Soft-bit buffer and rate recovery
=================================

The input datapath takes the soft-bit stream into one of two banks, one per
slot context, and turns each job's E soft bits into the channel LLR buffer
that the SCL core reads. This page describes how ``cmr_softbit_buf`` and
``cmr_rate_recovery`` are built and how fast they are. The rules that are
visible at the ports are in the interface specification (Soft-bit input), and
the unit handshakes are in the microarchitecture page (Job pipeline, Soft-bit
read stream, Channel LLR buffers).

Soft-bit banks
--------------

Each bank holds 1,296 words of one beat each (eight 6-bit soft bits, 48 bits),
so word w holds soft bits 8w to 8w+7 of the slot. Bits 7 and 6 of every lane
are dropped on the way in. A bank is a ``cmr_ram_1r1w`` of 1,296 x 48 bits,
which the wrapper tiles from 21 ``fakeregfile_64x64`` macros (the last one
holds 16 words), so a bank has its own read port and write port and a stream write never competes with a
job's read.

A read of eight soft bits at a 4-aligned offset that is not 8-aligned needs
the upper half of one word and the lower half of the next. Because a job reads
its soft bits in order, we read one word per cycle and keep the upper half of
the previous word in a register, so the read stream still gives eight soft
bits per cycle. Such a request reads one word more than it has beats. We
chose this over two one-port macros of double width with alternating write
and read cycles, which would need a beat of write buffering and a partly
filled last word at every packet end, and over split even and odd half-beat
banks, which would need twice as many macros for the same bits.

Stream input
------------

``cmr_softbit_input`` decides for each beat whether it is written, discarded
or put on hold, by the rules of the interface specification. It keeps the slot
tag of the latest strobe (counted from the strobes, starting at 0), whether
the current slot can still take its packet, whether the latest strobe dropped
its slot, and the packet mode (expecting a first beat, writing, or discarding
through TLAST).

``o_sb_tready`` is low during reset, until the first strobe after reset, and
while a beat is on hold. A first beat with an early tag (d from 1 to 7) is
taken into a one-beat hold register, and while the hold is full the framing
logic looks at the held beat instead of the port, once per cycle against the
current slot tag. In the cycle after the strobe that makes its slot current it
is handled like a beat taken in that cycle, and the hold empties at the end of
it. Ready therefore comes from flops, and the replay takes the cycle in which
the port is closed, so the packet still moves at one beat per cycle after it.
A beat that is taken in
the same cycle as a strobe is handled as if it came before the strobe. The
strobe then acts on the state that the beat left behind, so a first beat of
the current slot taken in the strobe cycle is written as a one-beat packet
that the strobe ends and flags short.

Writes, the bank write pointers and the frozen and short flags all pass
through one register stage. A beat taken in cycle T is written in cycle T+1,
its word can be read from cycle T+2, and a TLAST in cycle T sets
``o_frozen`` from cycle T+2. Because the pointer and the flag change at the
same edge as the last write, a reader never sees a frozen length ahead of the
data. Opening a context at an accepting strobe clears its pointer and flags at
the strobe edge, so they read 0 from the next cycle.

``o_disc_open`` or ``o_disc_drop`` is high in the cycle after each discarded
beat. The choice is made with the drop state of the latest strobe before
that beat's cycle, which matches the rule that a beat in the strobe cycle
belongs to the previous slot.

Read stream
-----------

``cmr_softbit_reader`` takes one request at a time. It issues one bank read
per cycle while its four-entry output FIFO has room, in word order, as long as
the word has been written (word index below the context's write pointer). A
word past the write pointer of a frozen bank is not read but taken as zero,
and so is the spare word at the end of a request that started half-way into a
word. Lanes past E in the last beat are cleared. ``i_rd_cancel`` empties the
FIFO and drops the read in flight, and ``o_rd_idle`` is high again in the next
cycle.

With the data in the bank and ``i_rd_ready`` high, the first beat appears on
``o_rd_valid`` three cycles after ``i_rd_start`` and the rest follow one per
cycle. A request that follows the write pointer sees a beat on
``o_rd_valid`` four cycles after the stream transferred it.

Rate recovery
-------------

``cmr_rate_recovery`` works on one job at a time. In the cycle of ``i_start``
it latches the token, selects the rate-matching mode from K, E and N (E >= N
is repetition, otherwise 16K <= 7E is puncturing and the rest shortening),
sets the first interleaved position (N - E under puncturing, 0 otherwise) and
loads the Gold sequence generator with the advance tables of
``cmr_const_pkg``. In the next cycle it clears the selected buffer with its
fill pattern and issues the read request from soft bit 108 x CCE.

Every beat taken from the read stream goes through two stages:

1. The eight soft bits are clamped to -31 to 31 and negated where the chip
   c(n) is 1. A position counter gives the interleaved position j of lane 0,
   and lane i goes to j + i. When j is not a multiple of 8 (only under
   puncturing) the beat spans two interleaved words, so each LLR lane gets its
   own word address.
2. Each lane reads its LLR, adds the soft bit, saturates to -127 to 127 and
   writes the result back, all in one cycle from flops, so repeated positions
   never see stale values.

For N of 256 and 512 a block of the sub-block interleaver holds 8 or 16
positions, so an interleaved word of eight positions is one natural-order word
with its lanes in place. Rate recovery then writes straight to the
deinterleaved word address (for N = 512, interleaved word w goes to word
2 P(w/2) + (w mod 2), where P is the interleaver pattern). Smaller codes are
built in interleaved order, and the buffer is deinterleaved in place in one
cycle after the last beat.

The fill pattern marks the interleaved positions from E on as shortened
(+127) under shortening, mapped to natural order in the same way, and clears
every other position. Punctured positions are never written, so they stay 0.

A PBCH job (``job.pbch`` set) is rate recovered like a PDCCH job with E = 864
and N = 512, except for the descrambling sequence. Its chips are c(864 v) to
c(864 v + 863) of the sequence with c_init = N_ID, the second scrambling. At
the start the generator loads x1 and x2 from the tables ``PBCH_X1_ADV`` and
``PBCH_X2_ADV`` of ``cmr_pbch_pkg`` instead of the 1,600-chip tables. For each
of the eight values of v the x1 state at chip 1600 + 864 v is a constant, and
the x2 state is the XOR of the table columns of the N_ID bits that are set, so
the load takes the same start cycle. v comes from the token, where the
scheduler has already cleared bit 2 for L_max 4. For example, with N_ID = 1007
and v = 7 the first beat is descrambled with c(6048) to c(6055).

``i_ctx_aborted`` of the job's context, seen while the stream runs, cancels
the read and ends the job with ``o_done`` in the next cycle, leaving the buffer
incomplete.

UCI jobs
--------

A UCI job of the base-station build arrives descrambled, so its soft bits are
not negated. What the job must leave in the channel LLR buffer is defined by
the steps below. They invert the uplink rate matching of 3GPP TS 38.212,
clause 5.4.1 with I_BIL = 1. How the staging memory reaches this result is the
hardware's choice and is not part of the rule.

1. The E soft bits f(0) to f(E-1) are taken in received order and clamped to
   -31 to 31, as for a DCI.
2. The channel interleaver of clause 5.4.1.3 is undone. T is the smallest
   integer with T(T+1)/2 >= E. The transmitter writes e(0) to e(E-1) row by
   row into a triangle of T rows, where row i holds T - i cells, leaves the
   cells past E empty, and reads it column by column, skipping the empty
   cells. So f(m) is the m-th filled cell in column order, and the receiver
   puts it back at the e index of that cell.
3. e(0) to e(E-1) are combined into the buffer exactly as the soft bits of a
   DCI after descrambling: repetition, puncturing or shortening from K = A + L,
   E and N, each value added to the LLR of its codeword position in order of
   e index with saturation to -127 to 127 after every addition, punctured
   positions 0 and shortened positions +127, through the sub-block
   interleaver.

For example, E = 10 gives T = 4 (10 cells). Row 0 holds e(0) to e(3), row 1
e(4) to e(6), row 2 e(7) and e(8) and row 3 e(9), so the order sent is e(0),
e(4), e(7), e(9), e(1), e(5), e(8), e(2), e(6), e(3). With E = 11 the triangle
has T = 5 and 15 cells, of which the last four (row 2 column 2, row 3 and row
4) are empty, and the order sent is e(0), e(5), e(9), e(1), e(6), e(10), e(2),
e(7), e(3), e(8), e(4). At E = 8,192 the triangle has T = 128 and 8,256
cells.

N of 32 and 64 occur only for UCI jobs, and a sub-block of the interleaver
then holds one or two positions.

Staging memory
--------------

Consecutive soft bits of a UCI belong to e positions about T apart, so they
cannot be combined into the LLR buffer eight per cycle as they arrive. The
base-station build (``UCI_EN`` = 1) therefore puts ``cmr_rate_staging`` between
the read stream and the combining pass. It holds one UCI at a time in eight
banks of 1,088 soft bits, each a ``cmr_ram_1p`` of 1,088 x 6 bits that the
wrapper builds from three ``fakeram_512x8`` macros. The phone build has none
of it, and its jobs take the same cycles in both builds.

We place cell (i, j) of the triangle (row i, column j) in bank (i + j) mod 8.
Eight consecutive cells of a row, or of a column, then sit in eight different
banks. Inside a bank, row i takes S - floor(i/8) words, where S = floor((T -
1)/8) + 1, and the cell goes to word B(i) + floor((i + j)/8) - floor(i/8),
where B(i) is the row's first word. At T = 128 the rows take 1,088 words of
each bank. B(i) is never stored: the row pass adds S - floor(i/8) at every
new row, and the column pass keeps B of rows 8q and adds k (S - q) for row 8q
+ k of its group.

A UCI job passes these steps:

1. At the start, ``cmr_rate_triangle`` finds T, the rows that are full and the
   length of the last row that holds a cell, by successive approximation
   against a constant table of triangular numbers. It takes 13 cycles and
   overlaps the first reads.
2. The column pass takes the stream into a buffer of four beats and writes
   one group per cycle. A group is up to eight rows 8q to 8q + 7 of one
   column, so it never spans two columns, and it only needs the soft bits
   that have already arrived. Column j holds min(R, T - j) cells of the full
   rows, plus one when j is below the length of the last row.
3. Two cycles after the last write, the row pass reads one group per cycle,
   up to eight cells 8g to 8g + 7 of one row. The banks return the cells
   rotated by i mod 8, so lane k of the group is bank (i + k) mod 8, at word
   B(i) + g, or one more when that bank is below i mod 8.
4. The realigning buffer holds 32 soft bits, soft bit e in entry e mod 32.
   Every row group is written at its e positions, and a group of eight that
   starts at a multiple of eight goes to the combining pass as soon as it is
   complete, or at E. The combining pass then clamps, adds with saturation,
   punctures, shortens and deinterleaves as for a DCI, with no descrambling.

Each pass takes one cycle per group, which is ceil(E/8) plus at most T groups,
because a column or a row leaves at most one group partly filled. The column
pass follows the write pointer, so when the stream runs at one beat per cycle
it ends some T/2 cycles after the last soft bit, and the row pass follows. A
soft bit past the written length of a frozen packet is read as zero, as for
every job. An abort of the job's context empties the staging memory in the
next cycle.

The banks are one-port, and the two passes of a UCI never overlap, so rate
recovery takes no new job until the UCI's row pass is done. The two channel
LLR buffers stay double-buffered, so the core can decode the previous job
meanwhile.

The placement is proved for every T from 1 to 128 by ``formal/staging_banks.sby``
(run by ``make formal``): both passes give every cell the same word, the word
lies below 1,088, no two cells share a bank word, and the eight lanes of a
column group or a row group take eight banks. The harness states the word
formulas and the increments of the two passes in its own functions, so it
proves the scheme, not the RTL text. In simulation, ``a_write_lanes_apart``
and ``a_read_lanes_apart`` of ``cmr_rate_staging`` check that every group
enables as many banks as it has lanes, and the buffer checks of the UCI tests
check the placement end to end.

Both passes are built from incremental adders and compares of at most 14 bits,
with no division or square root. The column pass takes eight soft bits from
the input buffer through a 32-to-1 multiplexer and adds three terms of 11
bits for each lane's word, and every bank input is a registered 8-to-1
multiplexer.

Confidence sum and screen port
------------------------------

The SC pre-screen needs the confidence sum M of each job, the sum of
``|y[x]|`` over the buffer positions x that are not shortened (interface
specification, section SC pre-screen). Each of the two buffers keeps its own
M in a 16-bit register, given on ``o_conf``. The fill clears it, and every
accumulate adds the change in magnitude of the positions it writes, so M is
final with ``o_done`` and costs no cycle. Shortened, punctured and unused
positions (from N on) are never accumulated, so they add nothing. The in-place
deinterleaving of small codes only moves LLRs and leaves M as it is, and a UCI
job's combining pass updates M like a DCI job's.

For one lane with old LLR a and soft bit v (after descrambling), the change
is ``|sat(a + v)| - |a|``. When a and v have the same sign, or a is 0, it is
``min(|v|, 127 - |a|)``. When the signs differ it is ``-|v|`` if ``|v| <= |a|``
and ``|v| - 2|a|`` otherwise. For example, a = -20 and v = 31 give the new LLR
11, so M changes by 31 - 40 = -9. A change lies between -31 and 31, so a beat
moves M by at most 248, and M never wraps because 512 x 127 = 65,024.

The accumulate stage already reads, adds and saturates in one cycle, so the
magnitude update cannot follow it in that cycle, and a register stage after
it would make M final one cycle after ``o_done``. We therefore read each
lane's old LLR a second time, one cycle early, in the cycle in which the beat
is taken from the read stream, with the same lane addresses that go into the
accumulate stage's registers, and register its sign and magnitude. In the
accumulate cycle the eight changes are formed from registers only (a 5-bit
magnitude, two 7-bit compares and a subtract) and added to M as one sum of
nine terms, which synthesis can build as a carry-save tree and one 16-bit
adder. The early read never misses a write,
because a position comes back at the earliest N/8 (at least 4) beats later.
``a_early_read_current`` in ``cmr_rate_llr_buf`` checks that the early read
saw what the accumulate reads, and ``a_conf_in_range`` that M stays between 0
and 65,024.

M of a buffer holds from ``o_done`` of the job that filled it until the end
of the initializing cycle of the next job into that buffer, the cycle after
its ``i_start``. An aborted job leaves a partial M, as it leaves a partial
buffer.

The screen reads the buffers through a port of its own: ``i_scr_llr_buf``
selects the buffer and four word addresses ``i_scr_llr_addr`` give four words
of eight LLRs on ``o_scr_llr_data``, combinationally like the core's two
ports. The ports share no logic, so the core never waits for the screen.

Rate recovery synthesized alone at 2.5 ns (``make synth TOP=cmr_rate_recovery
SYNTH_F=rtl/rate/rate.f SYNTH_THREADS=2``, with the constraints of the whole
instance) meets timing with a netlist slack of +138.5 ps, 67,965 cells and
8,997.6 um\ :sup:`2`. The worst paths run from ``i_scr_llr_addr`` through the
screen port's 64-to-1 multiplexers to ``o_scr_llr_data``, so in the instance
that path is part of the screen's own read cycle. The estimate of the
layout leaves it 6 ps to spare. The early read ends at
+191.1 ps and the confidence sums at +370.6 ps. Before these changes rate
recovery met at +149.3 ps (see the synthesis page).

Cycle figures
-------------

The figures below were measured with the rate recovery testbench, which runs
the real soft-bit buffer in front of rate recovery (the ``cycles`` and
``overhead`` tests of ``dv/unit/rate/tests.txt``, run with
``scripts/run_tests.py --suite dv/unit/rate`` or the simulator directly).
The testbench prints them as ``MEASURE`` lines.

====================================================== ======= ==========
Figure                                                 Budget  Measured
====================================================== ======= ==========
last soft bit transferred to ``o_done``, N = 512       16      6 to 7
``i_start`` to ``o_done``, N of 256 and 512, data in   \-      ceil(E/8)
bank                                                           + 6
``i_start`` to ``o_done``, N of 128 or less, data in   \-      ceil(E/8)
bank                                                           + 7
``i_start`` to ``o_done``, PBCH job against an AL 8    equal   equal
PDCCH job at the same CCE, data in bank
====================================================== ======= ==========

The first figure is 6 cycles for a job that is already waiting on the write
pointer. It is 7 when the job starts one cycle after its slot's first beat,
because the reader and the stream then both move one beat per cycle and the
reader stays one beat behind. Codes of 128 bits or less take the one extra
cycle of the in-place deinterleaving. A job of AL 16 (E = 1,728) thus takes
222 cycles from its start when all its soft bits are already in the bank.

The PBCH row is measured by the ``pbch_cycles`` test, which compares 21 pairs
and prints ``MEASURE rate_pbch_cycles_equal_al8``.

The UCI figures below come from the ``uci_cycles`` test, with the stream at
one beat per cycle and the job started before its first soft bit arrives,
unless the row says the data is in the bank. We measure to ``o_done``, which
follows the end of the row pass by the combining pass and the deinterleaving.

======================================================= ============== ==========
Figure                                                  Budget         Measured
======================================================= ============== ==========
last soft bit transferred to ``o_done``, UCI, E = 8,192 ceil(E/8) + T  1,154
                                                        + 32 = 1,184
least slack against ceil(E/8) + T + 32, every UCI of    0              9 (E = 1)
the ``uci``, ``uci_triangle`` and ``uci_cycles`` tests
``i_start`` to ``o_done``, UCI, E = 8,192, data in bank E/4 + 2T       2,176
                                                        = 2,304
======================================================= ============== ==========

The testbench fails a UCI that misses either budget. The E/4 + 2T figure is
the time that the base-station DEADLINE_GUARD values allow for a UCI's rate
recovery. Small UCIs have the least slack, because about 25 cycles of the
path are fixed (the reader, the shape search, the drain between the passes and
the combining pass), so a UCI of E = 1 ends 25 cycles after its soft bit.

The testbench runs the phone build and the base-station build side by side on
one stream. Every PDCCH and PBCH job goes to both, which must agree on every
buffer word and finish in the same cycle, and UCI jobs go to the base-station
build alone. The UCI buffers are checked against a reference in the test
generator, written from the rules of the UCI jobs section, because the
reference model has no UCI rate recovery yet. The ``uci_triangle`` test runs
E = T(T+1)/2 and T(T+1)/2 + 1 for every T from 1 to 127, and E = 8,192. The
``uci`` test covers repetition, puncturing and shortening at N of 32 to 512
(E = 8,192 at N = 32 is 256 repetitions of every position), UCIs of the uplink
rule, starts in the middle of a beat (START odd), packets that end inside the
UCI by TLAST or at a strobe, and aborts in either pass between PDCCH jobs.

The testbench checks every buffer word against ``rate_recovery.recover`` of
the reference model for every aggregation level with payload sizes from 12 to
140, for E one below, at and one above N and the 16K = 7E boundary, for codes
of 32 and 64 bits (which need K below the PDCCH minimum), for short slots
ended by TLAST or by a strobe, and for jobs that start before, while and after
their soft bits are written. The ``pbch`` test checks PBCH jobs against
``pbch.llrs`` of the model at every v with N_ID 0, 1, 511, 512, 1006, 1007 and
four random values, with throttled, aborted and short packets.

The confidence sum is checked in every test. At ``o_done`` of each job that
was not aborted, ``o_conf`` of its buffer must equal M of the model's
expected buffer, summed by the test generator over the positions that the
model's rate matching does not shorten, and it must then hold until the next
job into that buffer starts. Every buffer check also reads the buffer through
the screen port, and while a job runs the screen port reads random words of
the other buffer, which must still hold the job before. The ``conf`` test
adds repetition into saturation (soft bits that keep one sign per position
after descrambling, as a codeword's do, at N of 32 to 512), puncturing and
shortening at every N, PBCH and UCI jobs, and each buffer refilled back to
back with aborted jobs in between. The ``screen_port`` test alternates the
buffers so that the screen port reads one buffer in every cycle of the fill
of the other, and fails with fewer than 5,000 such reads.
