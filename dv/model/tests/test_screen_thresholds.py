"""Threshold arithmetic and seed ranges of screen_thresholds.py."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import screen_thresholds as thr  # noqa: E402
from cmrmodel import screen  # noqa: E402


def test_smallest_passing_matches_verdict():
    generator = np.random.default_rng(41)
    p = np.concatenate([generator.integers(0, 65536, 3000), [0, 0, 1, 1, 65535, 255, 256]])
    m = np.concatenate([generator.integers(0, 65025, 3000), [0, 5, 0, 256, 1, 255, 256]])
    t_min = thr.smallest_passing(p, m)
    for p_job, m_job, t_job in zip(p, m, t_min):
        for t in (t_job - 1, t_job):
            if 0 <= t <= thr.THR_MAX:
                assert screen.verdict(p_job, m_job, t) == (t < t_job), (p_job, m_job, t)
        if t_job > thr.THR_MAX:
            assert screen.verdict(p_job, m_job, thr.THR_MAX)


def test_smallest_passing_examples():
    # 256 x 100 = 25,600 = 64 x 400, so T 64 passes and T 63 rejects
    assert list(thr.smallest_passing([100, 101, 0, 3, 1000], [400, 400, 0, 0, 1000])) == \
        [64, 65, 0, thr.THR_MAX + 1, thr.THR_MAX + 1]


def test_rejected_counts():
    rejected = thr.rejected_counts(np.array([0, 3, 3, 10, 256]))
    assert rejected[0] == 4 and rejected[2] == 4 and rejected[3] == 2
    assert rejected[9] == 2 and rejected[10] == 1 and rejected[255] == 1


def test_default_threshold_rule():
    # 50,000 decoded codewords allow 10 rejections
    t_min = np.zeros(50000, dtype=np.int64)
    t_min[:11] = 90
    t_min[0] = 120
    assert thr.default_threshold(t_min) == 90
    t_min[1] = 120
    assert thr.default_threshold(t_min) == 90
    # 49,999 allow 9
    assert thr.default_threshold(t_min[1:]) == 90
    assert thr.default_threshold(t_min[:49999]) == 90
    t_min[:11] = 120
    assert thr.default_threshold(t_min) == 120
    t_min[:11] = thr.THR_MAX + 1
    assert thr.default_threshold(t_min) is None


def test_seed_ranges():
    assert thr.seeds_disjoint()
    seeds = {thr.search_seed(al) for al in thr.LEVELS}
    for al in thr.LEVELS:
        seeds |= {thr.train_seed(al, chunk) for chunk in range(256)}
        seeds |= {thr.noise_seed(al, chunk) for chunk in range(256)}
    assert len(seeds) == len(thr.LEVELS) * 513
    assert all(thr.SEED_LOW <= seed < thr.SEED_HIGH for seed in seeds)
