#!/usr/bin/env python3
"""Write the soft-bit buffer's framing scenarios, with expectations from the reference model."""

import argparse
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

try:
    from cmrmodel import slots as model
except ImportError as error:
    sys.exit(f"gen_cases: the reference model cmrmodel.slots cannot be imported ({error})")

for name in ("Instance", "Beat", "pack_beats"):
    if not hasattr(model, name):
        sys.exit(f"gen_cases: cmrmodel.slots has no {name}")

MAX_BEATS = 1296
MAX_SB = 10368
SB_PER_CCE = 108
SB_PER_BEAT = 8
STROBE_SPACING = 1000


class Scenario:
    """Events in stream order, run through the model as they are added."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.model = model.Instance(decode=None)
        self.lines = []
        self.cycle = 0
        self.pending_follow = []
        self.pending_jobs = []
        self.held = None

    def random_beat(self):
        return self.rng.getrandbits(64)

    def tag(self, offset=0):
        return (self.model.seq + offset) % 16

    def _count_discards(self):
        open_count = 0
        drop_count = 0
        for slot in self.model.slots.values():
            open_count += slot.beats
            if slot.overrun:
                drop_count += slot.overrun["beats"]
        return open_count, drop_count

    def strobe(self, accept=True, beat=None):
        """A strobe, optionally with a beat taken in the same cycle (the beat goes first).

        An early first beat in the strobe cycle is taken into the hold, judged
        against the slot before the strobe.
        """
        closing = self.model.last_open
        ctx = self.model.next_ctx
        kind = "beatstrobe"
        if beat is not None:
            if self.held is not None:
                raise ValueError("a held beat blocks the stream until a strobe takes it")
            if not self.model.beat(beat):
                if self.model.seq < 0:
                    raise ValueError("a beat before the first strobe is never taken")
                self.held = beat
                kind = "holdstrobe"
        self.cycle += STROBE_SPACING
        self.model.strobe(self.cycle, busy=not accept)
        if beat is None:
            self.lines.append(f"strobe {int(accept)} {ctx}")
        else:
            self.lines.append(f"{kind} {beat.data:016x} {beat.tuser} {int(beat.last)} "
                              f"{int(accept)} {ctx}")
        if closing is not None:
            self.check(closing)
        self.replay_held()

    def replay_held(self):
        if self.held is not None:
            held = self.held
            self.held = None
            self.beat(held.data, held.first, held.tag, held.last)

    def strobe_pair(self):
        """Two strobes in consecutive cycles, the first making the held beat current.

        The held beat is handled in the cycle of the second strobe, so it opens
        the packet of the first strobe's slot. The second strobe comes during
        expansion and drops its slot.
        """
        if self.held is None:
            raise ValueError("a strobe pair needs a held beat")
        closing = self.model.last_open
        ctx = self.model.next_ctx
        self.cycle += STROBE_SPACING
        self.model.strobe(self.cycle, busy=False)
        if not self.model.beat(self.held):
            raise ValueError("the first strobe of a pair must make the held beat current")
        self.held = None
        middle = self.model.last_open
        second_ctx = self.model.next_ctx
        self.cycle += 1
        opened, _ = self.model.strobe(self.cycle, busy=False)
        self.lines.append(f"strobepair 1 {ctx} {int(opened)} {second_ctx}")
        for slot in (closing, middle):
            if slot is not None:
                self.check(slot)

    def check(self, slot):
        open_count, drop_count = self._count_discards()
        length = len(slot.soft)
        self.lines.append(f"check {slot.ctx} {int(slot.frozen)} {int(slot.short)} {length} "
                          f"{open_count} {drop_count}")
        self.lines.extend(f"{word:016x}" for word in model.pack_beats(slot.soft))

    def beat(self, data=None, first=False, tag=0, last=False, gap=0):
        if self.held is not None:
            raise ValueError("a held beat blocks the stream until a strobe takes it")
        data = self.random_beat() if data is None else data
        item = model.Beat(data, first, tag, last)
        if not self.model.beat(item):
            # Before the first strobe the port stays closed, later an early beat is held
            kind = "wait" if self.model.seq < 0 else "hold"
            self.lines.append(f"{kind} {data:016x} {item.tuser} {int(last)}")
            self.held = item
            return False
        self.lines.append(f"beat {data:016x} {item.tuser} {int(last)} {gap}")
        return True

    def packet(self, beats, tag=None, last=True, gap=0, first=True):
        tag = self.tag() if tag is None else tag
        for index in range(beats):
            self.beat(first=first and index == 0, tag=tag, last=last and index == beats - 1,
                      gap=self.rng.randint(0, gap) if gap else 0)

    def follow(self, start, count, cancel=0):
        """Read of the current slot's bank from start, issued before its beats."""
        self.lines.append(None)
        self.pending_follow.append((len(self.lines) - 1, self.model.last_open, start, count, cancel))

    def job(self, cce, al_code):
        """Read of a job's soft bits (CCE, AL = 2^al_code units, a PBCH block is
        al_code 3) from the current slot, issued before its beats. The testbench
        checks the INCOMPLETE rule against the exported written length when the
        read ends."""
        self.lines.append(None)
        self.pending_jobs.append((len(self.lines) - 1, self.model.last_open, cce, al_code))

    def strobe_until_taken(self):
        while self.held is not None:
            self.strobe()

    def reset(self):
        self.model.reset()
        self.held = None
        self.lines.append("reset")

    def finish(self):
        for index, slot, start, count, cancel in self.pending_follow:
            soft = list(slot.soft[start:start + count])
            soft += [0] * (count - len(soft))
            text = [f"follow {slot.ctx} {start} {count} {cancel}"]
            text += [f"{word:016x}" for word in model.pack_beats(soft)]
            self.lines[index] = "\n".join(text)
        for index, slot, cce, al_code in self.pending_jobs:
            start = SB_PER_CCE * cce
            count = SB_PER_CCE << al_code
            soft = list(slot.soft[start:start + count])
            soft += [0] * (count - len(soft))
            # The rule: complete when the beat of the last soft bit is within the written length
            last_beat = (start + count - 1) // SB_PER_BEAT
            written = len(slot.soft) // SB_PER_BEAT
            text = [f"job {slot.ctx} {start} {count} {int(last_beat >= written)} {last_beat}"]
            text += [f"{word:016x}" for word in model.pack_beats(soft)]
            self.lines[index] = "\n".join(text)
        open_count, drop_count = self._count_discards()
        self.lines.append(f"counts {open_count} {drop_count}")
        self.lines.append("end")
        return "\n".join(self.lines) + "\n"


def straddle(s):
    s.strobe()
    s.packet(20, last=False)
    s.strobe()
    s.packet(7, first=False)
    s.packet(6)
    s.packet(12)
    s.strobe()
    s.packet(30, last=False)
    s.strobe(accept=False)
    s.packet(5, first=False)
    s.strobe()


def spurious_tlast(s):
    s.strobe()
    s.packet(5)
    s.packet(7, first=False)
    s.packet(9)
    s.strobe()
    s.packet(9)
    s.strobe()


def missing_tuser(s):
    s.strobe()
    s.packet(8, first=False)
    s.packet(10)
    s.strobe()
    s.packet(3, first=False, last=False)
    s.packet(4)
    s.strobe()


def late_tag(s):
    s.strobe()
    s.packet(6, tag=s.tag(-1))
    s.packet(6, tag=s.tag(-8))
    s.packet(11)
    s.strobe()
    s.packet(7)
    s.strobe()


def early_tag(s):
    s.strobe()
    s.packet(9)
    s.beat(first=True, tag=s.tag(1), last=False)
    s.strobe()
    s.packet(8, first=False)
    s.strobe()
    s.beat(first=True, tag=s.tag(7), last=True)
    s.strobe_until_taken()
    s.packet(4)
    s.strobe()


def duplicate(s):
    s.strobe()
    s.packet(14)
    s.packet(14)
    s.packet(3)
    s.strobe()
    s.packet(5)
    s.strobe()


def overlong(s):
    s.strobe()
    s.follow(0, 2000)
    s.packet(MAX_BEATS + 9)
    s.strobe()
    s.packet(MAX_BEATS)
    s.strobe()


def start_in_packet(s):
    s.strobe()
    s.packet(10, last=False)
    s.packet(4)
    s.strobe()
    s.packet(3, tag=s.tag(-2), last=False)
    s.packet(7)
    s.strobe()


def dropped_slot(s):
    s.strobe()
    s.packet(12)
    s.strobe(accept=False)
    s.packet(8)
    s.packet(5, first=False)
    s.strobe()
    s.packet(6, last=False)
    s.strobe(accept=False)
    s.packet(4, first=False)
    s.strobe(accept=False)
    s.packet(3)
    s.strobe()
    s.packet(10)
    s.strobe()


def reset_mid_packet(s):
    s.strobe()
    s.packet(40, last=False)
    s.reset()
    s.beat(first=True, tag=0, last=False)
    s.strobe()
    s.packet(30, first=False)
    s.strobe()
    s.packet(3)
    s.strobe()


def strobe_with_beat(s):
    s.strobe()
    s.packet(4, last=False)
    s.strobe(beat=model.Beat(s.random_beat(), False, 0, False))
    s.packet(2, first=False)
    s.packet(6, last=False)
    s.strobe(beat=model.Beat(s.random_beat(), False, 0, True))
    s.strobe()
    s.strobe(beat=model.Beat(s.random_beat(), True, s.tag(), True))
    s.strobe()
    # Discards in a strobe cycle count against the strobe before it
    s.strobe(accept=False, beat=model.Beat(s.random_beat(), False, 0, False))
    s.strobe(beat=model.Beat(s.random_beat(), False, 0, False))
    s.strobe(beat=model.Beat(s.random_beat(), False, 0, True))
    s.packet(3)
    s.strobe()


def follow(s):
    for _ in range(4):
        s.strobe()
        length = s.rng.randint(200, MAX_BEATS)
        start = 4 * s.rng.randint(0, (8 * length - 1800) // 4)
        s.follow(start, s.rng.randint(1, 1728))
        s.packet(length, gap=3)
    s.strobe()
    s.follow(0, 1728, cancel=30)
    s.packet(300, gap=1)
    s.strobe()
    length = 100
    s.strobe()
    s.follow(4, 1728)
    s.packet(length, last=False)
    s.strobe()
    s.strobe()


def early_hold(s):
    s.strobe()
    s.packet(5)
    # Held across two strobes, the second of them dropping its slot
    s.beat(first=True, tag=s.tag(2), last=False)
    s.strobe()
    s.strobe(accept=False)
    s.packet(6, first=False)
    s.strobe()
    # Early beat in a strobe cycle, current after that strobe
    s.packet(4)
    s.strobe(beat=model.Beat(s.random_beat(), True, s.tag(1), False))
    s.packet(9, first=False)
    s.strobe()
    # Early beat in a strobe cycle that stays early for one more strobe
    s.strobe(beat=model.Beat(s.random_beat(), True, s.tag(2), True))
    s.strobe()
    s.packet(3)
    s.strobe()
    # Held beat replayed in the cycle of the next strobe
    s.packet(7)
    s.beat(first=True, tag=s.tag(1), last=False)
    s.strobe_pair()
    s.packet(5, first=False)
    s.strobe()
    s.packet(4)
    s.strobe()
    # Reset while a beat is held: the beat is lost
    s.packet(8)
    s.beat(first=True, tag=s.tag(3), last=False)
    s.reset()
    s.strobe()
    s.packet(6)
    s.strobe()


def random_mix(s, count):
    s.strobe()
    for _ in range(count):
        choice = s.rng.random()
        if choice < 0.2:
            s.strobe(accept=s.rng.random() < 0.8)
        elif choice < 0.6:
            s.packet(s.rng.randint(1, 200), last=s.rng.random() < 0.85, gap=2)
        elif choice < 0.7:
            s.packet(s.rng.randint(1, 20), tag=s.tag(s.rng.randint(8, 15)))
        elif choice < 0.8:
            s.packet(s.rng.randint(1, 10), first=False, last=s.rng.random() < 0.5)
        elif choice < 0.85:
            if s.rng.random() < 0.5:
                s.strobe(accept=s.rng.random() < 0.7,
                         beat=model.Beat(s.random_beat(), False, 0, s.rng.random() < 0.5))
        else:
            s.beat(first=True, tag=s.tag(s.rng.randint(1, 3)), last=False)
            s.strobe_until_taken()
            s.packet(s.rng.randint(1, 30), first=False)
        if s.model.seq >= 0 and s.rng.random() < 0.02:
            s.reset()
            s.strobe()
    s.strobe()


def incomplete(s):
    # PBCH block at CCE 40 (beats 540 to 647) and an AL 2 candidate at CCE 36
    # (last beat 512): complete, packet ended before the block, inside it, with
    # the block's last beat, and one beat before it
    block_first, block_last = 540, 647
    for length in (MAX_BEATS, block_first, 300, 600, block_last + 1, block_last):
        s.strobe()
        s.job(40, 3)
        s.job(36, 1)
        s.packet(length, gap=1)
    # The example of the specification: TLAST with beat 499
    s.strobe()
    s.job(32, 2)
    s.job(36, 0)
    s.job(36, 1)
    s.packet(500)
    # A slot without a packet, and a packet cut short by the strobe
    s.strobe()
    s.job(40, 3)
    s.job(0, 0)
    s.strobe()
    s.job(40, 3)
    s.job(88, 3)
    s.packet(600, last=False)
    s.strobe()
    s.strobe()


SCENARIOS = {
    "straddle": straddle,
    "spurious_tlast": spurious_tlast,
    "missing_tuser": missing_tuser,
    "late_tag": late_tag,
    "early_tag": early_tag,
    "duplicate": duplicate,
    "overlong": overlong,
    "start_in_packet": start_in_packet,
    "dropped_slot": dropped_slot,
    "reset_mid_packet": reset_mid_packet,
    "strobe_with_beat": strobe_with_beat,
    "follow": follow,
    "early_hold": early_hold,
    "incomplete": incomplete,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    for seed, (name, build) in enumerate(SCENARIOS.items(), 1):
        scenario = Scenario(seed)
        build(scenario)
        with open(os.path.join(args.build, f"softbit_{name}.txt"), "w") as handle:
            handle.write(scenario.finish())
    for index in range(3):
        scenario = Scenario(100 + index)
        random_mix(scenario, 120)
        with open(os.path.join(args.build, f"softbit_random{index}.txt"), "w") as handle:
            handle.write(scenario.finish())


if __name__ == "__main__":
    main()
