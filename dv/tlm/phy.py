# PHY channel model with delay, corruption and drop

import random
from collections import deque
from dataclasses import dataclass

from .flit import CREDIT_MAX, FLIT_W, KIND_SEQ, Flit, crc_ok, flip_bits


@dataclass
class PhyRecord:
    index: int
    cycle_in: int
    cycle_out: int
    flit: int
    delivered: int
    flipped: tuple = ()
    dropped: bool = False

    @property
    def corrupted(self):
        return bool(self.flipped)


class PhyChannel:
    """One direction of the PHY: a delay line of `delay` cycles (at least 1).

    Every valid flit gets an index in order of entry. It can be corrupted by
    probability (fixed seed), by index, or by a rule called with the decoded
    flit. A dropped flit leaves the far side with valid low in its cycle.
    """

    def __init__(self, name, delay, seed=1, probability=0.0, flip_count=1):
        self.name = name
        self.rng = random.Random(seed)
        self.probability = probability
        self.drop_probability = 0.0
        self.flip_count = flip_count
        self.corrupt_indices = set()
        self.drop_indices = set()
        self.rules = []
        self.log = []
        self.keep_log = True
        self.line = deque()
        self.count = 0
        self.held = set()
        self.bank = [0, 0, 0, 0]
        self.allowance = [0, 0, 0, 0]
        self.set_delay(delay)

    def set_delay(self, delay):
        if delay < 1:
            raise ValueError("PHY delay must be at least one cycle")
        self.delay = delay
        self.line.clear()

    def clear_faults(self):
        self.probability = 0.0
        self.drop_probability = 0.0
        self.corrupt_indices.clear()
        self.drop_indices.clear()
        self.rules.clear()

    def add_rule(self, rule, action="corrupt", count=1):
        """Apply `action` to the next `count` flits for which rule(flit, record_index, cycle) holds.

        The action is "corrupt" (random bit flips), "drop", or a function that
        returns the flit to deliver in place of the one sent.
        """
        self.rules.append([rule, action, count])

    def hold_credits(self, cls):
        """Take the credits of one class out of every sequenced flit and keep them in a bank."""
        self.held.add(cls)

    def release_credits(self, cls, count=None):
        """Let count banked credits of a class through, or all of them and stop holding."""
        if count is None:
            self.held.discard(cls)
        else:
            self.allowance[cls] += count

    def banked(self, cls):
        return self.bank[cls]

    def _move_credits(self, flit):
        # Rewrite the credit fields of a sequenced flit and its CRC
        if not (self.held or any(self.bank)):
            return flit
        decoded = Flit.decode(flit)
        if decoded.kind != KIND_SEQ:
            return flit
        credits = list(decoded.credits)
        for cls in range(4):
            total = credits[cls] + self.bank[cls]
            give = min(total, CREDIT_MAX)
            if cls in self.held:
                give = min(give, self.allowance[cls])
                self.allowance[cls] -= give
            credits[cls] = give
            self.bank[cls] = total - give
        if tuple(credits) == decoded.credits:
            return flit
        decoded.credits = tuple(credits)
        return decoded.encode()

    def _positions(self):
        return tuple(self.rng.sample(range(FLIT_W), self.flip_count))

    def push(self, cycle, valid, flit):
        """Take the flit the sender drives in `cycle`."""
        if not valid:
            self.line.append((cycle + self.delay, 0, 0))
            return None
        flit = self._move_credits(flit)
        index = self.count
        self.count += 1
        action = None
        if index in self.drop_indices:
            action = "drop"
        elif index in self.corrupt_indices:
            action = "corrupt"
        else:
            decoded = None
            for rule in self.rules:
                if rule[2] <= 0:
                    continue
                if decoded is None:
                    decoded = Flit.decode(flit)
                if rule[0](decoded, index, cycle):
                    action = rule[1]
                    rule[2] -= 1
                    break
            self.rules = [rule for rule in self.rules if rule[2] > 0]
            if action is None and self.probability and self.rng.random() < self.probability:
                action = "corrupt"
            if action is None and self.drop_probability and self.rng.random() < self.drop_probability:
                action = "drop"
        flipped = ()
        delivered = flit
        if action == "corrupt":
            flipped = self._positions()
            delivered = flip_bits(flit, flipped)
        elif callable(action):
            delivered = action(flit)
            difference = delivered ^ flit
            flipped = tuple(bit for bit in range(FLIT_W) if (difference >> bit) & 1)
        record = PhyRecord(
            index=index,
            cycle_in=cycle,
            cycle_out=cycle + self.delay,
            flit=flit,
            delivered=delivered,
            flipped=flipped,
            dropped=action == "drop",
        )
        if self.keep_log:
            self.log.append(record)
        self.line.append((cycle + self.delay, 0 if record.dropped else 1, delivered))
        return record

    def pop(self, cycle):
        """Return (valid, flit) for the far side in `cycle`."""
        while self.line and self.line[0][0] < cycle:
            self.line.popleft()
        if self.line and self.line[0][0] == cycle:
            _, valid, flit = self.line.popleft()
            return valid, flit
        return 0, 0

    def corrupted_records(self):
        return [record for record in self.log if record.corrupted or record.dropped]

    @staticmethod
    def good(flit):
        return crc_ok(flit)
