Code construction
=================

The code constructor (``cmr_code_constructor``) turns a job's payload size A,
K = A + 24 and E = 108 x AL into the tables that the SCL core and the result
unit read: the frozen mask, the node list, the CRC interleaver table ``pi``, the
CRC column table ``crc_col`` and the initial syndrome ``crc_init``. It follows
3GPP TS 38.212, "Multiplexing and channel coding", section 5.3.1 (polar
coding), section 5.4.1 (rate matching for polar codes) and section 7.3.2
(channel coding of DCI). A DCI has no parity-check bits (n_PC = 0), no coded-bit
interleaving and n_max = 9, so N is at most 512. UCI jobs of the base-station
build follow the uplink rules (see Uplink control jobs). A PBCH job uses the same code
with A = 32 and E = 864 (section 7.1), and adds known bits (see PBCH jobs).

The constant tables come from the installed py3gpp through
``scripts/gen_const_pkg.py``, which writes ``rtl/common/cmr_const_pkg.sv``. The
PBCH tables are computed from the standard by ``scripts/gen_pbch_pkg.py``, which
checks them against py3gpp and writes ``rtl/common/cmr_pbch_pkg.sv``. The names
below are the packages'.

Mother code length
------------------

N = 2^n is chosen by the rule of section 5.3.1:

* n1 = ceil(log2 E) - 1 if E <= (9/8) x 2^(ceil(log2 E) - 1) and K/E < 9/16,
  otherwise n1 = ceil(log2 E)
* n2 = ceil(log2(8K)), from the minimum rate 1/8
* n = max(min(n1, n2, 9), 5).

The scheduler computes n with ``n_log_of`` in ``cmr_pkg``, with n_max given as
``NLOG_MAX``, and hands it over in ``job_t.n_log``. The constructor uses that
value and does not recompute it.
Every comparison above is made exactly in integers (8E <= 9 x 2^(ceil(log2 E) - 1)
and 16K < 9E).

For example, A = 12 at AL 1 gives K = 36 and E = 108. Here ceil(log2 108) = 7 and
108 > 72, so n1 = 7, n2 = ceil(log2 288) = 9, and N = 128.

Rate matching mode
------------------

The mode follows from K, E and N:

=============== ===================================
mode            condition
=============== ===================================
repetition      E >= N
puncturing      E < N and 16K <= 7E (K/E <= 7/16)
shortening      E < N and 16K > 7E
=============== ===================================

Sub-block interleaver
---------------------

The sub-block interleaver of section 5.4.1.1 sends coded bit d(J(m)) to position
m of the interleaved sequence, with

    J(m) = P(i) x N/32 + (m mod N/32),   i = floor(32m/N),

where P is ``CMR_SBI_PERM``. Rate matching transmits positions 0 to E-1 of the
interleaved sequence (repeated cyclically when E > N). Under puncturing the
first N - E positions are not sent, and under shortening the last N - E.

It is convenient to go the other way. Code bit u lands at position

    t(u) = P^-1(floor(32u/N)) x N/32 + (u mod N/32),

where P^-1 is ``CMR_SBI_INV``. J and t are inverse permutations.

Pre-frozen set
--------------

Section 5.3.1.2 freezes some positions before the information set is chosen.
The constructor tests every u below N directly:

=============== =====================================================
mode            u is pre-frozen when
=============== =====================================================
repetition      never
puncturing      t(u) < N - E, or u < T
shortening      t(u) >= E
=============== =====================================================

The puncturing threshold T has two branches:

* E >= 3N/4 (4E >= 3N): T = ceil(3N/4 - E/2) = 3N/4 - floor(E/2)
* E < 3N/4: T = ceil(9N/16 - E/4) = 9N/16 - floor(E/4).

The right-hand forms hold because 3N/4 and 9N/16 are integers for N >= 32, and
they are what the hardware computes.

Information set
---------------

``CMR_Q_REL`` holds the reliability sequence Q of section 5.3.1.2 for positions
below 512, least reliable first. The information set is the K most reliable
positions u of Q with u < N that are not pre-frozen. Every other position below
N is frozen. The frozen mask (``o_frozen``) has bit u = 1 for a frozen position,
including the pre-frozen ones and every u >= N.

The hardware walks Q from index 511 downwards, eight entries per cycle, and
takes the eligible entries (u < N and not pre-frozen) until it has K of them.
The pass has a fixed length of 64 cycles, so no search loop is needed.

Information bits are numbered by decoding index k = 0 to K-1 in ascending u
order. Information bit k carries c'(k) of section 5.3.1.1, the output of the CRC
interleaver.

Node list
---------

The SCL core walks the code tree as a list of special nodes in decoding order.
A subtree of size 2^s covers u indices [b, b + 2^s). Starting from the whole
code (s = n, b = 0), a subtree is classified by the first rule that applies:

1. every position frozen: rate-0 (``NODE_R0``), at any size
2. every position information and 2^s <= 32: rate-1 (``NODE_R1``)
3. only the last position information and 2 <= 2^s <= 32: repetition
   (``NODE_REP``)
4. only the first position frozen and 4 <= 2^s <= 32: single parity check
   (``NODE_SPC``)
5. otherwise the subtree is split into its halves [b, b + 2^(s-1)) and
   [b + 2^(s-1), b + 2^s), left first.

A single position always ends the split: it is rate-0 if frozen and rate-1 if
information. The classified subtrees partition [0, N) and appear in the list in
ascending order of b. Each entry is a ``node_t``:

=========== ====== =========================================================
field       width  meaning
=========== ====== =========================================================
kind        2      ``NODE_R0``, ``NODE_R1``, ``NODE_REP`` or ``NODE_SPC``
size_log    4      s, log2 of the node size (0 to 9)
start       9      b, the node's first u index
k0          8      decoding index of the node's first information bit, which
                   is the number of information positions below b
=========== ====== =========================================================

``o_node_count`` gives the number of entries. Entries at and above the count
hold stale values and must not be read. The largest count over every payload
size A from 12 to 140 at AL 1, 2, 4, 8 and 16 is 50 (A = 140 at AL 8), well
inside NODE_MAX = 64. A sweep over every K from 36 to 164 with E from K to
1,728 in steps of 7 gave at most 55. Both figures come from the reference
model through ``dv/unit/code/gen_cases.py --stats``.

CRC tables
----------

The DCI CRC of section 7.3.2 is CRC24C computed over 24 ones followed by the
payload a(0) to a(A-1). The 24 CRC bits p(0) to p(23) follow the payload, and
the RNTI scrambles p(8) to p(23). The CRC interleaver input is c(i) = a(i) for
i < A and c(A+j) = p(j).

Every CRC vector below is 24 bits wide, and its bit j is row j, the coefficient
of x^(23-j) of a remainder modulo g(x), so that row j lines up with CRC bit
p(j). ``CMR_CRC_POW[m]`` is x^(24+m) mod g(x) in this order, for m = 0 to 163.
``CMR_CRC24C_POLY`` is the only exception: it holds g(x) without its x^24 term
in natural order (bit i = coefficient of x^i, 0xB2B117).

**pi.** The interleaver pattern for K is ``CMR_PI_IL_MAX`` (K_max = 164) with
every entry below 164 - K removed and 164 - K subtracted from the rest, in
table order. ``pi[k]`` is the k-th entry, so information bit k carries c(pi[k]).
Entries of ``o_pi`` at and above K hold stale values.

**crc_col.** Column k is the syndrome contribution of information bit k when it
is 1:

* ``pi[k] < A`` (payload bit a(pi[k])): ``CMR_CRC_POW[A - 1 - pi[k]]``
* ``pi[k] >= A`` (CRC bit p(pi[k] - A)): the unit vector with only bit
  pi[k] - A set.

**crc_init.** The contribution of the 24 leading ones, ``CMR_CRC_INIT[A]``, which
is the XOR of ``CMR_CRC_POW[m]`` for m = A to A + 23.

The syndrome of a path is ``crc_init`` XOR the columns of its information bits
that are 1. For a codeword sent under RNTI r, row j is 0 for j < 8 and bit 23-j
of r for j = 8 to 23.

Worked example
--------------

Take A = 12 at AL 1, so K = 36, E = 108 and N = 128 (see above). E < N and
16K = 576 <= 7E = 756, so the code is punctured. Since 4E = 432 >= 3N = 384,
T = 96 - 54 = 42. The punctured positions t(u) < 20 are u = 0 to 19, which
already lie below T, so the pre-frozen set is u = 0 to 41.

The 36 most reliable remaining positions are 47, 55, 59, 61, 62, 63, 79, 87, 91,
92 to 95, 103, 105 to 111 and 113 to 127. The node list has 12 entries:

===== ====== ========== ====== ====
entry kind   size_log   start  k0
===== ====== ========== ====== ====
0     R0     5          0      0
1     REP    4          32     0
2     REP    3          48     1
3     REP    2          56     2
4     SPC    2          60     3
5     REP    4          64     6
6     REP    3          80     7
7     REP    2          88     8
8     R1     2          92     9
9     REP    3          96     13
10    SPC    3          104    14
11    SPC    4          112    21
===== ====== ========== ====== ====

For K = 36 the interleaver keeps the entries of ``CMR_PI_IL_MAX`` from 128 up,
which gives pi = 1, 4, 6, 10, 11, 12, 0, 2, 5, 7, 13, 3, 8, 14, 9, 15, 16, ...,
35. Information bit 0 (u = 47) is therefore a(1), with column
``CMR_CRC_POW[10]`` = 0x340D6F, and information bit 5 (u = 63) is c(12) = p(0),
with column 0x000001. ``crc_init`` is ``CMR_CRC_INIT[12]`` = 0xC5AD5E.

PBCH jobs
---------

A PBCH job (``job_t.pbch`` set) has A = 32, K = 56, E = 864 and N = 512, so it is
a repetition code with no pre-frozen positions and the same information set as
a PDCCH job with A = 32 at AL 8. Its CRC has no leading ones and no RNTI. What
differs is the known bits, which the host asserts through the PBCH fields of
the slot's context snapshot (``i_ctx_cfg[job.ctx].pbch``).

**Applied mask.** When a_25 and a_26 (the SFN bits that give v') are both in the
known mask, the whole mask is applied. Otherwise only the mask bits of the
unscrambled payload bits are applied: a_25, a_26 and a_28, and a_29 to a_31
at L_max 64. A PDCCH job has an empty applied mask.

**Positions and transmitted values.** Payload bit a_i is CRC-input bit c_m with
m = ``PBCH_G_PERM[i]``. Its transmitted value is the asserted value XOR the
first-scrambling chip c(v' M + j) when position m is scrambled
(``PBCH_SCR_MASK``), with M from ``PBCH_M`` and j from ``PBCH_SCR_J``, and the
asserted value otherwise. v' = 2 a_25 + a_26 is taken from the asserted values,
which is safe because v' only matters when both bits are applied. The chips
c(0) to c(115) of c_init = N_ID are ``PBCH_CHIP_X1`` XOR the parity of
``PBCH_CHIP_NID[n]`` AND N_ID.

**Extended frozen map.** Known CRC-input bit c_m sits at u = ``PBCH_U_POS[m]``,
which is frozen. The node list is then built on the extended map, so k0 and the
decoding index k count only the information bits that are not known. ``pi`` and
``crc_col`` drop the entries of known positions and are compacted, so a job
with n known bits has 56 - n entries. The columns of the remaining bits follow
the PDCCH rule with A = 32 (``PBCH_CRC_COL`` holds the same columns).

**Initial syndrome and flip pattern.** ``crc_init`` is the XOR of
``PBCH_CRC_COL[m]`` over the known positions whose transmitted value is 1, since
there are no leading ones. The flip pattern ``o_flip`` is s = u_known G_N, the
XOR of ``PBCH_GN_ROW[m]`` over the same positions, with bit x for codeword
position x. The SCL core negates channel LLR x where s is 1 and decodes with the
known positions frozen at 0. Transmitted values are used in both places, never
the asserted ones.

**PBCH buffer.** ``o_pbch`` holds, for the result unit, L_max, the applied mask
(bit i = a_i), ``known_pos`` and ``known_bits`` over c_0 to c_31, and the chips.
For a PDCCH job ``o_flip`` is zero and ``o_pbch`` holds an empty mask.

For example, N_ID = 2 at L_max 8 with the ten SFN bits and the half-frame bit
known and SFN = 8 gives the applied mask 0x1F00007E. SFN bit 3 (a_24) is
asserted 1 and lands on c_10, the eighth scrambled position from 0 (j = 8) at
u = 375. With v' = 0 its chip is c(8) = 1, so it is sent as 0 and bit 10 of
``known_bits`` is 0. The job gets ``known_pos`` = 0x418705C1, ``known_bits`` =
0x40070100, 45 entries of ``pi``, ``crc_init`` = 0xDCE0C8, 28 nodes and a flip
pattern with 192 ones.

Uplink control jobs
-------------------

The tables of a UCI job in the base-station build follow the uplink rules of
3GPP TS 38.212, section 6.3.1.2 (CRC), 6.3.1.3 (polar coding with n_max = 10,
no input interleaving and PC bits) and 6.3.1.4 (rate matching with the channel
interleaver). The inputs are the payload size A (12 or more) and E, and the
steps are those of the DCI tables wherever this section does not say
otherwise.

============  ==========================================================
quantity      value
============  ==========================================================
L             6 (CRC6) for A of 12 to 19, 11 (CRC11) for A of 20 or more
K             A + L
n_PC          3 when 18 <= K <= 25, else 0
n_PC^wm       1 when n_PC = 3 and E - K + 3 > 192, else 0
============  ==========================================================

So PC bits come with CRC6 only (K of 18 to 25), and n_PC^wm = 1 from E = K + 190
on. For A = 12 the switch lies between E = 207 and E = 208.

**Mother code length.** n follows the rule of Mother code length with n_max =
10 in place of 9. K there is A + L without the PC bits, because section 5.3.1
sizes the code for the K bits to encode and only asks that K + n_PC <= E. The
instance decodes N of 32 to 512, so a UCI whose rule gives N = 1,024 is out of
range. With K of 65 or more (A of 54 or more) that happens exactly when E is
577 or more, and never for a smaller K.

**Pre-frozen set and information set.** The mode and the pre-frozen set follow
Rate matching mode and Pre-frozen set with the same K = A + L, since section
5.4.1.1 decides between puncturing and shortening from K/E <= 7/16 with that K.
The constructor then takes the K + n_PC most reliable positions of Q that are
below N and not pre-frozen. Of these, in order of reliability:

* the n_PC - n_PC^wm least reliable are PC positions,
* when n_PC^wm = 1, one more PC position is taken among the K most reliable of
  the K + n_PC: the one of smallest row weight, and the most reliable of those
  on a tie. The row weight of u is 2 to the number of ones in the binary form
  of u,
* the K positions that are left carry c(0) to c(K-1) in ascending u order.

``CMR_Q_REL`` is enough for this, because the sequence of section 5.3.1.2 for N
= 1,024 lists the positions below 512 in the order of the N = 512 sequence.

**Frozen and PC masks.** The frozen mask has a 1 at every position that does
not carry an information bit, the PC positions included. The PC mask has a 1 at
each PC position. It is kept inside the constructor for the node list and the
class masks and is not an output, because the ``NODE_PC`` nodes give the SCL
core every PC position. Information bits are numbered as for a DCI (decoding
index k in ascending u order), and PC positions take no index, so ``k0`` of a
node is the number of information positions below it.

**Node list.** The DCI rules apply with one rule in front of them. A subtree
that contains a PC position is split when it has more than one position, and a
single PC position is a node of kind ``NODE_PC`` (size_log 0). Rules 1 to 5
therefore only see subtrees without a PC position, so a PC position never sits
inside a rate-0, rate-1, repetition or parity node, and its neighbours are
decomposed as for a DCI. ``node_t.kind`` needs a fifth value for ``NODE_PC``, so the field
grows to 3 bits. Over every A of 12 to 153 and every E in range the node list
has at most 55 entries (for example A = 153 and E = 359), inside NODE_MAX =
64. The figure comes from ``python -m cmrmodel.uci`` in ``dv/model``, which
sweeps E from K to 1,100 and adds E = 8,192, because above 1,100 every code in
range is a repetition code whose tables no longer change with E.

**CRC tables.** There is no CRC interleaving (I_IL = 0), so ``pi[k] = k`` and
information bit k carries c(k), the payload a(0) to a(A-1) first and then the
CRC bits p(0) to p(L-1). The CRC of section 5.1 is computed over the payload
alone, with g(x) = x^6 + x^5 + 1 for CRC6 and g(x) = x^11 + x^10 + x^9 + x^5 + 1
for CRC11, and there is no RNTI. Row j of a column is the coefficient of
x^(L-1-j), so that row j lines up with p(j):

* ``crc_col[k]`` for k < A is x^(L + A - 1 - k) mod g(x),
* ``crc_col[k]`` for k >= A is the unit vector of row k - A,
* ``crc_init`` is 0.

The columns use the low L bits of the 24-bit table entries and leave the rest 0.

**PC class masks.** For each PC position P, in ascending order, the constructor
writes a mask over the decoding indices with bit k set when information
position u(k) is below P and P - u(k) is a multiple of 5. The SCL core takes
the XOR of the path's information bits under that mask as the value of the PC
bit (see the decoding page). With K at most 25 whenever there are PC bits, a
mask has 25 bits.

**Out of range.** A UCI job is out of range, and is reported without decoding,
when any of these holds:

* A below 12,
* E above 8,192,
* K above 164 (which also covers every case of code block segmentation),
* K + n_PC above E,
* N above 512.

**Example.** A = 12 and E = 32 give L = 6, K = 18, n_PC = 3 and, since E - K + 3
= 17, n_PC^wm = 0. Here ceil(log2 32) = 5 and 8E > 9 x 16, so n1 = 5, n2 =
ceil(log2 144) = 8 and N = 32. E = N, so the code is repeated and nothing is
pre-frozen. The 21 most reliable positions are, least reliable first, 10, 18,
12, 20, 24, 7, 11, 19, 13, 14, 21, 26, 25, 22, 28, 15, 23, 27, 29, 30 and 31. The
first three are the PC positions 10, 12 and 18, and the other 18 carry the
information bits, u(0) = 7, u(1) = 11, u(2) = 13, u(3) = 14, u(4) = 15 and
u(5) to u(17) = 19 to 31. The class masks are 0x0 for u = 10 (no information
position at 5 or 0), 0x1 for u = 12 (position 7) and 0x4 for u = 18 (position
13). ``o_pc`` holds them in ascending u order as masks 0, 1 and 2 with
``count`` = 3. A job without PC bits, and every DCI or PBCH job of the
base-station build, has ``count`` = 0 and all masks 0, and mask bits from 25
up are always 0. The node list has 12 entries:

===== ====== ========== ====== ====
entry kind   size_log   start  k0
===== ====== ========== ====== ====
0     REP    3          0      0
1     R0     1          8      1
2     PC     0          10     1
3     R1     0          11     1
4     PC     0          12     2
5     R1     0          13     2
6     R1     1          14     3
7     R0     1          16     5
8     PC     0          18     5
9     R1     0          19     5
10    R1     2          20     6
11    R1     3          24     10
===== ====== ========== ====== ====

The CRC6 column of a(0) is x^17 mod g(x) = 0x2B, and information bits 12 to 17
are p(0) to p(5) with columns 0x01 to 0x20.

With E = 600 instead, A = 12 gives N = 256, repetition and n_PC^wm = 1. The two
least reliable of the 21 positions, 190 and 221, are PC positions. Among the 18
most reliable, the smallest row weight is 64 (six ones), held by 222, 237, 243,
238, 245, 246, 249, 250 and 252 in order of rising reliability, so 252 is the
third PC position. Position 235, the third least reliable, carries an
information bit. The class masks are 0x0 for u = 190, 0x2 for u = 221 and
0x825 for u = 252.

Hardware
--------

The constructor takes one job at a time. It accepts ``i_start`` while
``o_ready`` is high, builds the tables in buffer ``i_job.buf_sel`` and pulses
``o_done`` once that buffer is complete. The other buffer is never written, so
the SCL core and the result unit can read it throughout.

==================== ===== ==================================================
port                 dir   meaning
==================== ===== ==================================================
``i_start``          in    take ``i_job``, only while ``o_ready`` is high
``i_job``            in    job token (a, k, e, n_log, ctx, buf_sel are used)
``o_ready``          out   idle
``o_done``           out   one-cycle pulse, the job's buffer is complete
``i_ctx_aborted``    in    per context abort mark
``i_ctx_cfg``        in    per context snapshot, only its PBCH fields are used
``o_frozen``         out   frozen mask per buffer
``o_nodes``          out   node list per buffer
``o_node_count``     out   node count per buffer
``o_crc_col``        out   CRC columns per buffer, by decoding index
``o_pi``             out   interleaver table per buffer, by decoding index
``o_crc_init``       out   initial syndrome per buffer
``o_flip``           out   flip pattern s per buffer, by codeword position
``o_pbch``           out   PBCH buffer per buffer (``pbch_buf_t``)
``o_pc``             out   PC leaf count and class masks per buffer
                           (``pc_table_t``), zero in the phone build
==================== ===== ==================================================

The parameter ``UCI_EN`` (default 0) selects the base-station build. With it
off, none of the UCI logic below is built, ``o_pc`` is tied to zero and every
table and cycle count is that of the phone build. With it on, a job whose
``job.uci`` is 0 gets exactly the tables and cycles of the phone build, and its
buffer's ``o_pc`` reads zero.

Five blocks run per job:

* ``cmr_code_pbch`` takes the PBCH fields of the job's context in the
  ``i_start`` cycle. One cycle later it writes the applied mask, the known
  positions and the chips to ``o_pbch``, and clears the buffer's ``o_flip``. The
  next cycle it writes ``known_bits``, where each position picks its chip from
  eight fixed candidates by L_max group and v'. In the third cycle the known
  syndrome replaces the zero ``crc_init`` of a PBCH job, and the flip pattern is
  then accumulated eight G_N rows per cycle over four cycles. It is done long
  before the scan, and the constructor waits for it as it does for the CRC
  table.

* ``cmr_code_info_scan`` computes the mode and thresholds, then streams
  ``CMR_Q_REL`` eight entries per cycle, most reliable first, through a
  four-stage pipeline and clears the frozen bits of the information positions,
  except those of known PBCH bits.
* ``cmr_code_tree`` is combinational. It forms the all-frozen, all-information,
  repetition and parity flags of every subtree bottom-up from the frozen mask,
  marks the listed subtrees top-down, and gives kind and size at each node's
  first position.
* ``cmr_code_node_emit`` reads the tree in windows of 16 positions through a
  fetch register. The work stage fixes each node's rank in the window when it
  takes the window and hands up to four nodes per cycle, with their k0, to a
  write stage. A window with more than four nodes is held for extra cycles. The
  list is banked by index modulo four, so each bank takes at most one write per
  cycle.
* ``cmr_code_crc_table`` streams ``CMR_PI_IL_MAX`` two entries per cycle
  through six stages and writes ``pi`` and ``crc_col``. Its second stage drops
  the entries of known CRC-input positions before the destination count. It
  runs alongside the scan and finishes first.

In the base-station build a UCI job changes three of these blocks, and a
fourth one is added:

* ``cmr_code_info_scan`` takes K + n_PC entries instead of K. Its take stage
  knows the rank of each entry from the end of the taken set, so it keeps the
  last n_PC - n_PC^wm of them frozen and marks them in the job's PC mask. A
  fifth stage picks, by a pairwise tree, the entry of fewest ones among the K
  most reliable of each group of eight, the lower lane on a tie. A sixth stage
  keeps it when it has strictly fewer ones than the best so far, so the most
  reliable one wins a tie. The cycle after the stream that position is frozen
  again and added to the PC mask. A UCI job therefore leaves the scan three
  cycles later than a DCI. The PC mask covers u below 256 only,
  since PC bits need K of 25 or less and so N of 256 or less.
* ``cmr_code_tree`` carries a has-PC flag up the tree and never lets a subtree
  with a PC position become a leaf, so every PC position comes out as a
  ``NODE_PC`` node of size 1. The node writer is unchanged, and the frozen mask
  that it reads already excludes the PC positions from k0.
* ``cmr_code_crc_table`` does not read the interleaver pattern for a UCI job.
  It walks j = 0 to K-1 two per cycle, writes ``pi[k] = k`` and takes the
  payload column of k = A-1-j as x^(L+j) mod g(x), which a small LFSR steps by
  x^2 each cycle from x^L. Entries from j = A on are the unit vectors of the
  CRC bits. ``crc_init`` is written as 0.
* ``cmr_code_pc_table`` starts with the node writer and reads the finished
  frozen and PC masks in windows of 16 positions from u = 0, for N/16 cycles.
  It keeps the running decoding index and one mask per residue of u modulo 5.
  A PC position takes the mask of its residue, plus the information bits 5, 10
  and 15 lanes below it in the same window. The leaves therefore come out in
  ascending u order, which is the order of ``o_pc``. Mask bits 25 and up, and
  the masks of absent leaves, are zero. Every job of the base-station build
  clears its buffer's ``o_pc`` when the scan starts, so a DCI, a PBCH job or a
  UCI without PC bits reads ``count`` = 0.

When the job's context is marked aborted, the constructor stops the blocks,
pulses ``o_done`` and leaves the buffer partly written, which is allowed for an
aborted job.

At N = 512 a job takes 108 cycles from ``i_start`` to ``o_done`` (2 cycles of
setup, 64 scan cycles and 4 pipeline cycles, then 32 windows and the drain), and
109 where one window holds more than four nodes. The specification's budget is
120 cycles. The unit testbench measures every N = 512 job it runs and prints the
worst one. The ``cycles`` test (``+cases=cycles +mode=cycles``) also prints each
job and fails above 120.

A UCI job takes three cycles more than a DCI of the same N and node list, for
the weight stages of the scan. At N = 512 that is 111 cycles plus the node
writer's extra cycles. UCI jobs at N = 512 have no PC bits, and over every A
from 12 to 153 and every E in range (E up to 1,100 and 8,192) no node list has
more than two extra cycles there, so no UCI job takes more than 113 cycles.
Smaller codes have up to four extra cycles, but their scan ends the same and
their node list has at most 16 windows, so they finish well before. The sweep
is ``dv/unit/code/gen_cases.py --uci-stats`` and takes about six minutes. It
also finds the largest UCI node count, 55. The ``uci_cycles`` test
(``+cases=uci_cycles +mode=cycles``) prints every job and fails above 120. It
measured 113 cycles for A = 153 and E = 353, 112 for the other N = 512 jobs, 98
to 99 at N = 256 with PC bits and 83 to 84 at N = 32, the same in both
simulators.

A PBCH job takes 108 cycles plus one for every extra cycle that a window with
more than four nodes costs the node writer. Known bits split subtrees into more
nodes, so a PBCH job takes 108 to 114 cycles. The worst case is 114 cycles, for
the known masks 0x26422101 and 0x26D22000, and the ``pbch_cycles`` test
(``+cases=pbch_cycles +mode=cycles``, part of ``make test``) measured both at
114 in both simulators. No mask can do worse. Only rate-0 nodes span more
than 32 positions, so each aligned block of 32 positions adds its extra cycles
independently. ``dv/unit/code/gen_cases.py --stats`` enumerates every set of
known positions within each block on the model's frozen map and reports at
most 6 extra cycles over all of them.
