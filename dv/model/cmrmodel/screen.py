"""SC pre-screen of a DCI job: confidence sum M, SC path metric P and the verdict.

The functions follow the decoding specification (section SC pre-screen) and
the interface specification (section SC pre-screen) bit for bit. Their names,
arguments and results are used by the screen's unit testbench and stay as
they are:

    conf_sum(llr, shortened, n=None)           -> M
    screen_metric(llr, nodes)                  -> P
    verdict(p, m, t)                           -> True on reject
    screen_job(llr, nodes, shortened, t)       -> (P, M, reject)

llr is the channel LLR buffer of the job in natural codeword order, as
rate_recovery.recover() gives it (512 entries, N used, -127 to 127), nodes is
the job's node list as construct.construct() gives it (code["nodes"], tuples
of kind, size_log, start, k0) and shortened the codeword positions x that
rate matching shortened (shortened_positions() or code_shortened()).
"""

import numpy as np

from . import construct
from .decoder import f_minsum, g_node, hard, transform
from .tables import subblock_indices

LLR_MAX = 127
P_MAX = (1 << 16) - 1
M_MAX = (1 << 16) - 1
T_MAX = (1 << 8) - 1
VERDICT_SHIFT = 8


def shortened_positions(k, e, n):
    """Codeword positions (natural order) that rate matching shortened, sorted.
    Empty unless the job is rate-matched by shortening."""
    if construct.mode(k, e, n) != construct.SHORTENING:
        return np.zeros(0, dtype=int)
    return np.sort(subblock_indices(n)[e:])


def code_shortened(code):
    """Shortened positions of a job from its construct.construct() tables."""
    return shortened_positions(code["k"], code["e"], code["n"])


def _channel(llr, n):
    values = np.asarray(llr, dtype=np.int64)[:n]
    if len(values) < n:
        raise ValueError(f"the LLR buffer holds fewer than N = {n} entries")
    return np.where(values < -LLR_MAX, -LLR_MAX, values)


def conf_sum(llr, shortened, n=None):
    """Confidence sum M: the sum of |y[x]| over positions x below N that are
    not in shortened. n defaults to len(llr) (entries past N of a model buffer
    are 0 and add nothing). A value of -128 counts as 127. M needs no
    saturation, because 512 x 127 = 65,024 fits 16 bits; a result above
    65,535 (possible only with more than 516 entries) raises ValueError."""
    n = len(llr) if n is None else n
    magnitude = np.abs(_channel(llr, n))
    keep = np.ones(n, dtype=bool)
    drop = np.asarray(shortened, dtype=int)
    keep[drop[drop < n]] = False
    total = int(magnitude[keep].sum())
    if total > M_MAX:
        raise ValueError("confidence sum exceeds 16 bits")
    return total


def node_decision(kind, alpha):
    """Single-path decision of one node at L = 1: (beta, penalty)."""
    alpha = np.asarray(alpha, dtype=np.int64)
    magnitude = np.abs(alpha)
    size = len(alpha)
    zeros_cost = int(magnitude[alpha < 0].sum())
    if kind == construct.NODE_R0:
        return np.zeros(size, dtype=np.int64), zeros_cost
    if kind == construct.NODE_REP:
        ones_cost = int(alpha[alpha > 0].sum())
        if ones_cost < zeros_cost:
            return np.ones(size, dtype=np.int64), ones_cost
        return np.zeros(size, dtype=np.int64), zeros_cost
    if kind == construct.NODE_R1:
        return hard(alpha), 0
    if kind == construct.NODE_SPC:
        beta = hard(alpha)
        if int(beta.sum()) % 2 == 0:
            return beta, 0

        # argmin returns the lowest position of the smallest magnitude
        parity = int(np.argmin(magnitude))
        beta[parity] ^= 1
        return beta, int(magnitude[parity])
    raise ValueError(f"node kind {kind} is not screened (DCI node lists only)")


def screen_decode(llr, nodes):
    """Single-path SC decode over a node list.

    Returns a dict: p (16-bit saturating screen metric), total (the same sum
    without saturation), penalties (per node, in node order) and u (the
    path's N u bits)."""
    n = sum(1 << size_log for _, size_log, _, _ in nodes)
    n_log = n.bit_length() - 1
    if n != 1 << n_log:
        raise ValueError("the node list does not cover a power of two")
    channel = _channel(llr, n)
    u = np.zeros(n, dtype=np.int64)
    p, total, penalties = 0, 0, []
    for kind, size_log, start, _ in nodes:
        alpha = channel
        for stage in range(n_log - 1, size_log - 1, -1):
            half = 1 << stage
            left, right = alpha[:half], alpha[half:]
            if start & half:
                parent = start & ~(2 * half - 1)
                beta_left = transform(u[None, parent:parent + half])[0]
                alpha = g_node(left, right, beta_left)
            else:
                alpha = f_minsum(left, right)
        beta, penalty = node_decision(kind, alpha)
        u[start:start + (1 << size_log)] = transform(beta[None, :])[0]
        penalties.append(penalty)
        total += penalty
        p = min(p + penalty, P_MAX)
    return {"p": p, "total": total, "penalties": penalties, "u": u}


def screen_metric(llr, nodes):
    """SC path metric P of the job, 0 to 65,535."""
    return screen_decode(llr, nodes)["p"]


def verdict(p, m, t):
    """True when the job is rejected: 256 P > T M."""
    for name, value, high in (("p", p, P_MAX), ("m", m, M_MAX), ("t", t, T_MAX)):
        if not 0 <= int(value) <= high:
            raise ValueError(f"{name} = {value} is out of range")
    return (int(p) << VERDICT_SHIFT) > int(t) * int(m)


def screen_job(llr, nodes, shortened, t):
    """(P, M, reject) of one job for threshold t (0 to 255)."""
    p = screen_metric(llr, nodes)
    m = conf_sum(llr, shortened, sum(1 << size_log for _, size_log, _, _ in nodes))
    return p, m, verdict(p, m, t)


def screen_code(llr, code, t):
    """(P, M, reject) of a job from its construct.construct() tables."""
    return screen_job(llr, code["nodes"], code_shortened(code), t)
