Decoding
========

The SCL core decodes one job at a time with CRC-aided successive-cancellation
list decoding over a pruned tree (Fast-SSCL). All path slots step together
through the job's node list. Every node except a PC leaf of an uplink job ends
with one or more sorts through the path sorter, and after each sort survivor ``r`` of the ranking takes path
slot ``r``. The CRC tracker watches the decisions and kills paths whose CRC
bits fail. This page defines every value the core reports, so that a
bit-exact model can be written from it. Hardware scheduling (pipelining, lazy
copy, memory layout) never changes a result and is not described here.

Numbers and conventions
-----------------------

Internal LLRs are 8-bit two's complement and are kept in -127 to 127. A
positive LLR favours bit 0. The hard decision of an LLR ``a`` is

* ``hd(a) = 0`` when ``a >= 0`` (so an LLR of 0 decides 0),
* ``hd(a) = 1`` when ``a < 0``.

``sat(x)`` clips an integer to -127 to 127. ``sat12(x)`` clips to 0 to 4095.

The node functions on two LLRs ``a`` and ``b`` are min-sum ``f`` and the usual
``g`` with the partial-sum bit ``s``:

* ``f(a, b)`` has magnitude ``min(|a|, |b|)`` and is negative exactly when one
  of ``a`` and ``b`` is negative and the other is not. When either input is 0
  the result is 0.
* ``g(a, b, s) = sat(b + a)`` when ``s = 0`` and ``sat(b - a)`` when ``s = 1``.

Examples: ``f(-5, 9) = -5``, ``f(-5, -9) = 5``, ``f(0, -9) = 0``,
``g(100, 60, 0) = 127``, ``g(100, 60, 1) = -40``, ``g(-100, -60, 0) = -127``.

The penalty of deciding bit ``b`` on an LLR ``a`` is ``|a|`` when ``b`` differs
from ``hd(a)`` and 0 otherwise. An LLR of 0 therefore costs nothing either way.

Channel LLRs
------------

The channel LLR buffer holds the N LLRs of the mother codeword in natural
order, ``y[0]`` to ``y[N-1]``, N = 2^n with n = ``job.n_log`` (5 to 9). The
core reads them as they are, except that a value of -128 is taken as -127 and
that ``y[x]`` is negated where bit x of the job's flip pattern is 1 (see
Broadcast channel jobs). Words past N are never read.

The polar transform is ``x = u F^{(x)n}`` with ``F = [[1, 0], [1, 1]]`` and no
bit reversal. Node ``v`` of the tree at stage ``s`` covers the u indices
``[b, b + 2^s)``. Its LLR vector ``alpha_v`` has 2^s entries and its partial-sum
vector ``beta_v`` (the node's codeword bits) has 2^s bits. The root is at stage
n with ``alpha_root = y``. For a node with half size ``h = 2^(s-1)``:

* left child: ``alpha_l[i] = f(alpha_v[i], alpha_v[i + h])``,
* right child: ``alpha_r[i] = g(alpha_v[i], alpha_v[i + h], beta_l[i])``,
* ``beta_v[i] = beta_l[i] XOR beta_r[i]`` and ``beta_v[i + h] = beta_r[i]``,

for ``i`` from 0 to h - 1. Every path slot has its own ``alpha`` and ``beta``,
computed from the same channel LLRs and its own decisions.

Node list
---------

The code constructor gives the node list, the leaves of the pruned tree in
decoding order. Entry ``i`` has ``kind``, ``size_log`` (stage s of the node,
node size ``M = 2^s``), ``start`` (first u index b) and ``k0``, the number of
information bits before ``b``. The entries cover 0 to N - 1 without gaps. The
core walks entries 0 to ``node_count - 1``.

A node is processed for all occupied slots at once. Each slot first computes
its ``alpha`` of the node by the f and g rules above. The node then runs its
rounds (below), each round ends with a sort, and after the last round the node's
``beta`` and information bits of every new slot are fixed. A PC leaf has no
round (see Uplink control jobs).

The information bits of a node are its u bits at information positions, in
ascending u order, taken from ``u = beta F^{(x)s}`` (the node's own transform,
which is its own inverse):

=========  =====================  ================================
kind       information bits n     bits
=========  =====================  ================================
``R0``     0                      none
``REP``    1                      ``u[M-1]``
``R1``     M                      ``u[0]`` to ``u[M-1]``
``SPC``    M - 1                  ``u[1]`` to ``u[M-1]``
``PC``     0                      none (M = 1, see Uplink control jobs)
=========  =====================  ================================

Information bit ``k0 + j`` of the job is bit ``j`` of the node.

Candidates and rounds
---------------------

A round offers the sorter up to two candidates per occupied slot ``q < L``. The
candidate index is ``c = 2q + choice``. A candidate's metric is the slot's
stored metric plus its penalty. The sorter ranks the valid candidates by
metric, smaller first, and on equal metric by smaller ``c``. The first
``min(L, number of candidates)`` of them survive, survivor ``r`` takes slot
``r`` with parent ``q = c / 2`` and its choice, and the remaining slots become
unoccupied. In every kind, choice 0 is always offered.

Rate-0 node, one round
  Choice 0 only, ``beta = 0``. The penalty is the sum of ``|alpha[i]|`` over
  ``alpha[i] < 0``.

Repetition node, one round
  Choice 0 gives ``beta = 0`` with the penalty of rate-0. Choice 1 gives
  ``beta`` all ones, with the penalty the sum of ``alpha[i]`` over
  ``alpha[i] > 0``.

Rate-1 and single-parity-check nodes use bit-flip rounds. Each slot orders the
node's positions by ``(|alpha[i]|, i)``, smallest first, so that ties of equal
magnitude go to the lower position. ``p_t`` is position number t of that order
and ``m_t = |alpha[p_t]|``. The slot's ``beta`` starts as ``hd(alpha)``. A new
slot inherits its parent's ``alpha``, order and current ``beta``, so later
rounds of the node keep using the order of the slot it descends from.

Rate-1 node, ``R = min(L - 1, M)`` rounds, t = 0 to R - 1
  Choice 0 keeps ``beta``, penalty 0. Choice 1 inverts ``beta[p_t]``, penalty
  ``m_t``.

Single-parity-check node, ``R = min(L, M) - 1`` rounds, t = 1 to R
  ``p_0`` is the parity position. Let ``gamma`` be the XOR of ``hd(alpha)``
  over the node. Before round 1, ``beta[p_0]`` is inverted when ``gamma = 1``,
  so ``beta`` has even parity. In round t choice 1 inverts both ``beta[p_t]``
  and ``beta[p_0]``. The penalties are:

  * round 1: choice 0 ``gamma * m_0``, choice 1 ``m_1 + (1 - gamma) * m_0``,
  * round t of 2 or more: choice 0 is 0. Choice 1 is ``m_t + m_0`` when
    ``beta[p_0]`` of the slot still equals ``hd(alpha[p_0])`` and ``m_t - m_0``
    otherwise.

  Every penalty is at least 0, because ``m_0`` is the smallest magnitude. The
  node considers the ``min(L, M)`` least reliable positions, ``p_0`` included.

A node of one position is rate-0 (frozen) or rate-1 (information), so a rate-1
node of size 1 is the ordinary bit decision with one round.

Metrics and offset
------------------

Each slot stores a 12-bit metric. Slot 0 starts at 0 and the job offset at 0.
In each sort, candidate metric = stored metric + penalty (17 bits, exact), the
best candidate metric ``B`` is the smallest of them, and survivor ``r`` stores
``sat12(candidate metric - B)``. So the best survivor always stores 0. ``B`` is
added to the 24-bit job offset. The offset cannot wrap, because slot 0 always
stores 0 and its choice 0 costs at most 127 per node position in a node's first
round and nothing in later rounds, so the offset stays at or below 127 N. The result unit reports the metric of the
path it picks as offset + stored metric.

Penalties are 16-bit. The largest is a rate-0 node of 256 positions, at most
32,512.

Path state after a sort
-----------------------

After each sort, new slot ``r`` with parent ``q`` takes a copy of the state of
``q`` before the sort: its ``alpha`` at every stage, its ``beta`` of every
completed subtree, its information bits and, within a rate-1 or parity node, its
order and current node ``beta``, and then applies its choice. When the node's
last round is over, the node ``beta`` enters the partial sums, and the node's
n information bits are written at positions ``k0`` to ``k0 + n - 1`` of the
slot's information bits.

CRC tracking
------------

The tracker holds per slot a 24-bit syndrome, an alive flag and an 8-bit mask
of RNTI hypotheses. At job start slot 0 is alive with syndrome ``crc_init`` and
the job's RNTI mask (``job.rnti_mask``). After the last sort of every node,
every occupied new slot ``r`` with parent ``q`` (the slot before the node from
which it descends, through all the node's rounds) takes:

1. syndrome = syndrome of ``q`` XOR ``crc_col[k0 + j]`` for every information
   bit j of the node that is 1,
2. alive and mask of ``q``,
3. then, for every information bit j of the node with
   ``row = pi[k0 + j] - A >= 0`` (a CRC bit):

   * ``row < 8``: the path dies unless syndrome bit ``row`` is 0,
   * ``row >= 8``: every hypothesis ``h`` whose RNTI bit ``23 - row`` (of
     RNTI register ``h`` of the job's context, or 0 for a PBCH or UCI job) differs
     from syndrome bit ``row`` leaves the mask, and the path dies if the mask
     becomes empty.

A dead path keeps its slot and metric and still competes in later sorts. Its
children are dead. Unoccupied slots are not alive. Because the CRC interleaver
places each CRC bit after all bits it covers, checking at the end of the node
equals checking at each bit.

List sizes
----------

``job.list_code`` gives L = 2, 4, 8 or 16. Only slots 0 to L - 1 take part,
and slots L and above stay unoccupied. Rate-1 and parity nodes use L in their
round counts, so at L = 16 a rate-1 node runs up to 15 rounds and a parity node
up to 15. Every other rule is the same at every list size, the metric
normalization included, so the output at L of 8 or less is that of release
1.1.

Broadcast channel jobs
----------------------

A PBCH job (``job.pbch`` = 1) is decoded like any other job with N = 512. Its
known payload bits are handled by the code constructor and by one step in the
core, so node decoders, sorter, tracker and early termination run unchanged.

The constructor freezes the u positions of the applied known bits, so they
appear in the node list as frozen positions and take no decoding index. The
information bits of the job are the remaining ones, so ``info`` holds 56 minus
the number of known bits and the rest of it stays 0. A known bit whose
transmitted value is 1 would need a frozen bit of value 1, which the node
decoders do not have. We remove it from the channel instead. The constructor
gives the flip pattern ``s = u_known G_N``, where ``u_known`` holds the
transmitted known values at their u positions and ``G_N`` is the polar
transform above, so ``s`` is the codeword part of the known bits. The core
negates ``y[x]`` wherever ``s[x]`` is 1, after the -128 rule, and then decodes
with every known position frozen at 0. Because ``x = u G_N`` is linear, the
flipped LLRs describe the codeword with the known part taken out. Since ``f``
and ``g`` only change sign with their inputs and the penalties do not change,
the metrics equal those of a decoder that froze the known bits at their
values, and so do the decisions, except where an LLR of exactly 0 is decided.

For example, a known bit at u position 5 (binary 101) with transmitted value 1
sets ``s`` at the x positions whose binary digits lie within 101, namely 0, 1,
4 and 5, because row i of ``G_N`` has its ones at the positions whose bits are
a subset of the bits of i. For a PDCCH job the pattern is all zero.

The known bits' share of the CRC is handled the same way. The constructor
adds the CRC columns of the known bits of transmitted value 1 into
``crc_init``, so the syndrome starts from their share. PBCH has no leading ones
and no RNTI, so the token carries ``rnti_mask`` = 8'h01 and the tracker
compares rows 8 to 23 with 0 instead of an RNTI register. Hypothesis 0 leaves
the mask at the first mismatch, so a path dies as soon as any of its 24 CRC
rows is 1, and a path is alive at the end only when all 24 rows passed. The
report of such a path has ``rnti_mask`` 1.

Uplink control jobs
-------------------

A UCI job decodes the uplink polar code of 3GPP TS 38.212, clauses 5.3.1 and
6.3.1. It runs through the same node list, sorter and tracker as a DCI, with
three differences: the CRC is shorter and has no RNTI, the code can carry
parity-check (PC) bits, and the record reports an absolute metric. The code
constructor gives the tables (see Code construction, Uplink control jobs), and
N can be 32 or 64, which no DCI reaches.

**CRC.** A payload of A bits gets CRC6 for A of 12 to 19 and CRC11 for A of 20
and more, so K = A + 6 or A + 11. There are no leading ones, no RNTI and no
CRC interleaving. The syndrome starts at 0 (``crc_init`` = 0), information bit
k carries c(k), and the CRC bits p(0) to p(L-1) are the last L information
bits in decoding order, where L is 6 or 11. Row j of the syndrome belongs to
p(j), so for information bit k of a CRC bit the tracker checks row k - A. The
token carries ``rnti_mask`` = 8'h01 and rows 8 to 10 of CRC11 are compared with
0, as for PBCH, so one hypothesis remains and a path dies at its first CRC row
that is 1. Early termination works as before, and because the CRC bits come
last, a UCI job can only end early once it reaches them.

**PC leaves.** When 18 <= K <= 25 (A of 12 to 19) the code carries n_PC = 3 PC
bits, and one of them (n_PC^wm = 1) sits at a position of minimum row weight
when E - K + 3 > 192. Each PC position is a node of its own, of kind ``PC`` and
size 1, and takes no decoding index. A PC bit is a frozen bit whose value
depends on the path. The encoder's cyclic register of clause 5.3.1.2 makes it
the XOR of the information bits at lower u positions that are congruent to the
PC position modulo 5 (PC bits excluded), so for slot q the core computes

    v(q) = XOR of info(q)[k] over the bits k of the leaf's class mask,

where ``info(q)`` are the slot's decided information bits and the class mask
is the constructor's (PC class masks). Every bit of the mask lies below the
leaf, so it is already decided. The leaf then

1. computes ``alpha`` of its position by the f and g rules,
2. adds the penalty of deciding v(q) on ``alpha`` (``|alpha|`` when ``hd(alpha)``
   differs from v(q), else 0) to the stored metric of every occupied slot,
   saturating at 4,095,
3. writes v(q) into the slot's partial sums.

There is no candidate, no sort and no split. Slots keep their places, the
offset does not change and the tracker sees no information bit, so alive and
mask are unchanged. The stored metrics after a PC leaf no longer have a 0 in
slot 0, and the next sort normalizes them as usual. The offset bound of
Metrics and offset still holds, because a PC leaf adds at most 127 to the
metric of slot 0.

For example, at L = 2 a leaf whose class mask is 0x1 (information bit 0) meets
slot 0 with bit 0 = 1, metric 0 and ``alpha`` = -9, and slot 1 with bit 0 = 0,
metric 5 and ``alpha`` = -4. Slot 0 gets v = 1, which agrees with
``hd(-9) = 1``, so it keeps metric 0 and writes 1 into its partial sums. Slot 1
gets v = 0 against ``hd(-4) = 1``, so its metric becomes 9 and it writes 0.

**Absolute metric.** Every sort subtracts its best candidate metric ``B``, so
the best path of a noise-only decode ends at stored metric 0, as a clean one
does, and the stored metrics cannot tell them apart. The job offset of Metrics
and offset is exactly the sum of the ``B`` values of the job. The UCI record
therefore carries the absolute metric of the chosen path,

    metric = min(offset + stored metric of the path, 65,535).

Because every ``B`` is at least 0, a 16-bit accumulator that saturates at
65,535 in place of the 24-bit offset gives the same record, and either may be
built. The chosen path is the one the result unit picks for a DCI (the live
path of smallest stored metric, the lower slot on a tie). A job with no live
path at the end reports no payload and metric 0, with early termination on or
off, so every UCI record field except CYCLES is the same in both modes.

For example, if the sorts of a job subtracted 0, 12, 3 and 30 and the chosen
path stores 7, the record metric is 52.

Early termination and abort
---------------------------

With ``job.et_en = 0`` the whole node list always runs. With ``job.et_en = 1``
the core ends the job as soon as the tracker shows no occupied slot alive,
which can be a few nodes after the node that killed the last path. The report
of such a job does not depend on when it stopped: ``early_term`` is 1 and
occupied, alive, mask, metric, info, offset and metric_base are all zero. A job with
``et_en = 1`` in which the last path dies only in the last node ends normally
and is reported the same way. With ``et_en = 0`` a job whose paths all died is
reported in full with ``early_term = 0``. Because dead paths stay dead and the
list evolves the same way in both modes, the result unit reaches NO_DCI in both
cases and every record field except the decode cycle count is identical.

When ``i_ctx_aborted[job.ctx]`` is seen during a job, the core ends it within a
few cycles and reports ``aborted = 1``, ``early_term = 0`` and zero in occupied,
alive, mask, metric, info, offset and metric_base.

A pulse on ``i_cancel`` during a job, up to the cycle before ``o_res_valid``,
ends the job through the same flush, so ``o_res_valid`` rises at most 12 cycles
after the pulse. The report has ``cancelled = 1``, ``aborted`` as the abort rule
gives it, ``early_term = 0`` and zero in occupied, alive, mask, metric, info,
offset and metric_base. A pulse while the core is idle, in the cycle of
``i_start`` or while the result is valid changes nothing.

Report
------

The core presents one ``core_res_t`` per job:

================  ==========================================================
field             value
================  ==========================================================
``job``           the job token taken at ``i_start``
``aborted``       1 when the job was aborted
``cancelled``     1 when the job was cancelled
``early_term``    1 when ``et_en = 1`` and no occupied slot was alive at the end
``cycles``        clock cycles from the ``i_start`` cycle to the first cycle of
                  ``o_res_valid``, saturating at 65,535
``offset``        job metric offset
``occupied``      per slot, 1 when occupied after the last node
``alive``         per slot, tracker alive flag (0 for unoccupied slots)
``rnti_mask``     per slot, tracker hypothesis mask (0 for unoccupied slots)
``metric``        per slot, stored metric (0 for unoccupied slots)
``info``          per slot, information bit k in bit k for k below the
                  number of information bits of the node list, the rest 0
                  (all 0 for unoccupied slots)
``metric_base``   for a UCI job min(offset, 65,535), 0 for PDCCH and PBCH
                  jobs and wherever offset is reported as 0
================  ==========================================================

A UCI job with early termination on that stops early reports metric_base 0,
while the same job with it off reports its offset. Neither report has a live
path, so the UCI records agree (no payload, metric 0).

SC pre-screen
-------------

The screen decodes a DCI job with one path over the job's node list, from the
same channel LLRs and with the same f, g and partial sums as the core. Every
node is decided as the core would decide it at L = 1 and adds its penalty to
the 16-bit screen metric P, which starts at 0 and saturates at 65,535 after
each addition:

* rate-0: ``beta = 0``, penalty the sum of ``|alpha[i]|`` over
  ``alpha[i] < 0``,
* repetition: the penalties ``p0`` of all zeros (as rate-0) and ``p1`` of all
  ones (the sum of ``alpha[i]`` over ``alpha[i] > 0``). ``beta`` is all ones
  with penalty ``p1`` when ``p1 < p0``, and all zeros with penalty ``p0``
  otherwise,
* rate-1: ``beta = hd(alpha)``, penalty 0,
* single parity check: ``beta = hd(alpha)`` and ``gamma`` the XOR of
  ``beta``. When ``gamma = 1``, ``beta[p_0]`` is inverted and the penalty is
  ``m_0``, where ``p_0`` is the position of the smallest ``|alpha[i]|``, the
  lowest such position on a tie, and ``m_0`` its magnitude. Otherwise the
  penalty is 0.

A node of one position is rate-0 or rate-1, as in the core. The screen has no
CRC check and no information bits. The confidence sum M is the sum of
``|y[x]|`` over the positions that are not shortened, and the job is rejected
exactly when ``256 P > T M`` with the job's threshold T (see the interface
specification).

For example, a rate-0 leaf on ``alpha = -9`` adds 9, and a parity node of four
positions on ``alpha = (5, -3, 7, 2)`` has ``gamma = 1`` and ``m_0 = 2``, so
it inverts its last bit and adds 2.

The thresholds after reset are 32, 52, 72, 76 and 77 for AL 1, 2, 4, 8 and
16, as the following rule gives them. For each aggregation level the default is
the smallest T under which at most 0.02% of valid A = 40 codewords that the
bit-exact L = 8 model decodes, at the SNR where the floating-point L = 8
baseline has a block error rate near 1e-2 at that level, are rejected,
measured on at least 50,000 training codewords per level on seeds that share
nothing with the error-rate realizations or the noise sets of the targets.

Worked examples
---------------

Rate-1 node of four positions, L = 4, one occupied slot with stored metric 0,
``alpha = [5, -3, 0, -3]``. The hard decisions are ``[0, 1, 0, 1]`` and the
magnitudes ``[5, 3, 0, 3]``, so the order is ``p = [2, 1, 3, 0]`` (positions 1
and 3 tie and go in position order). The node runs ``min(3, 4) = 3`` rounds:

1. Round 0 flips position 2 at penalty 0. Both candidates have metric 0, and
   ``c = 0`` (keep) ranks first, so slot 0 keeps ``[0, 1, 0, 1]`` and slot 1
   takes ``[0, 1, 1, 1]``, both at metric 0.
2. Round 1 flips position 1 at penalty 3. The candidates are ``c = 0, 2``
   (metric 0) and ``c = 1, 3`` (metric 3). Slots 0 to 3 take ``c = 0, 2, 1, 3``:
   ``[0, 1, 0, 1]``, ``[0, 1, 1, 1]``, ``[0, 0, 0, 1]``, ``[0, 0, 1, 1]`` with
   metrics 0, 0, 3, 3.
3. Round 2 flips position 3 at penalty 3. The eight candidates have metrics
   0, 3, 0, 3, 3, 6, 3, 6 for ``c = 0`` to 7, so the survivors are
   ``c = 0, 2, 1, 3``, ending with ``[0, 1, 0, 1]``, ``[0, 1, 1, 1]``,
   ``[0, 1, 0, 0]`` and ``[0, 1, 1, 0]`` at metrics 0, 0, 3, 3.

The information bits of slot 0 are ``u = beta F^{(x)2}``: with
``beta = [0, 1, 0, 1]``, ``u = [0 ^ 1 ^ 0 ^ 1, 1 ^ 1, 0 ^ 1, 1] = [0, 0, 1, 1]``
(``u[0] = b0^b1^b2^b3``, ``u[1] = b1^b3``, ``u[2] = b2^b3``, ``u[3] = b3``).

Parity node of four positions, L = 2, one slot at metric 10,
``alpha = [-4, 7, 2, -9]``. The hard decisions are ``[1, 0, 0, 1]``,
``gamma = 0``, and the order is ``p = [2, 0, 1, 3]``. The node runs
``min(2, 4) - 1 = 1`` round. Choice 0 keeps ``[1, 0, 0, 1]`` at penalty 0, and
choice 1 inverts positions 0 and 2 at penalty ``4 + 2 = 6``. The sort gives slot
0 ``[1, 0, 0, 1]`` at 0 and slot 1 ``[0, 0, 1, 1]`` at 6, and ``B = 10`` goes
into the offset.
