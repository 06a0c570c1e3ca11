# Flit edits at the PHY: injected, removed and malformed messages, credit changes

from . import flit as fl

# Header opcode that no link message has
UNKNOWN_OPCODE = 7


def starts(slots, data_left):
    """(position, header) of every header slot that starts in a flit, and the first free header position."""
    found = []
    index = min(data_left, fl.SLOTS)
    while index < fl.SLOTS:
        slot = slots[index]
        if slot == 0:
            return found, index
        found.append((index, fl.Header.decode(slot)))
        if (slot & 0x1F) not in fl.VALID_OPCODES:
            return found, None
        index += 1 + (fl.DATA_SLOTS if fl.has_data(slot & 0x1F) else 0)
    return found, None


def data_left_after(slots, data_left):
    unpacker = fl.SlotUnpacker()
    unpacker.data_left = data_left
    unpacker.pending = fl.Message(fl.DAT, fl.OP_COMP_DATA) if data_left else None
    unpacker.feed(slots)
    return unpacker.data_left


class FlitEditor:
    """Edits new sequenced flits of one link direction as they enter the PHY model.

    Each edit waits for the first new sequenced flit it fits, rewrites it with a
    good CRC and tells the reference receiver of the LinkWatch what changed, so
    that its order and credit checks stay exact. A 2S link direction is named
    by its sender alone, and a 4S one needs the receiver as well.
    """

    def __init__(self, bench, sender, receiver=None):
        self.bench = bench
        self.sender = sender
        self.watch = bench.watches[sender] if receiver is None else bench.watch[(sender, receiver)]
        self.channel = self.watch.channel
        self.log = []

    def _edit(self, fits, what, after=0):
        """Queue an edit; fits(flit, data_left) returns the new flit (a Flit) or None."""
        result = {}

        def rule(decoded, index, cycle):
            watch = self.watch
            if cycle < after or decoded.kind != fl.KIND_SEQ or not watch.last_was_new or watch.last_seq != decoded.seq:
                return False
            edited = fits(decoded, watch.last_data_left)
            if edited is None:
                return False
            result["flit"] = edited.encode()
            self.log.append((cycle, decoded.seq, what))
            self.bench.info(f"PHY {watch.name}: {what} in flit seq {decoded.seq} at edge {cycle}")
            return True

        self.channel.add_rule(rule, lambda value: result.pop("flit"))
        return rule

    def pending(self):
        return len(self.channel.rules)

    def waiting(self, rule):
        """True while the edit that returned rule has not been applied."""
        return any(item[0] is rule for item in self.channel.rules)

    def cancel(self, rule):
        """Drop the edit that returned rule if it has not been applied."""
        self.channel.rules = [item for item in self.channel.rules if item[0] is not rule]

    # Injection
    def inject(self, header, after=0, carrying=None):
        """Add one single-slot message to the first flit with a free header position and no start of its class.

        carrying, if given, is called with the headers of every new sequenced
        flit and must return true for the flit that takes the message.
        """
        message_class = fl.opcode_class(header & 0x1F)

        def fits(decoded, data_left):
            found, free = starts(decoded.slots, data_left)
            if carrying is not None and not carrying([item for _, item in found]):
                return None
            if free is None or any(item.cls == message_class for _, item in found):
                return None
            decoded.slots[free] = header
            self.watch.injected.append((message_class, header))
            return decoded

        return self._edit(fits, f"inject {fl.CLASS_NAMES[message_class]} header {header:#x}", after)

    # Removal
    def remove(self, predicate, after=0):
        """Remove the first single-slot message whose header satisfies predicate, if the rest of the flit can shift."""

        def fits(decoded, data_left):
            found, _ = starts(decoded.slots, data_left)
            for position, header in found:
                if fl.has_data(header.opcode) or not predicate(header):
                    continue
                slots = decoded.slots[:position] + decoded.slots[position + 1:] + [0]
                if data_left_after(slots, data_left) != data_left_after(decoded.slots, data_left):
                    return None
                value = decoded.slots[position]
                decoded.slots = slots
                queue = self.watch.sent[header.cls]
                for index in range(len(queue) - 1, -1, -1):
                    if queue[index][1].hdr == value:
                        del queue[index]
                        break
                self.watch.removed.append(header)
                return decoded
            return None

        return self._edit(fits, "remove a message", after)

    # Credits
    def credit(self, message_class, delta, after=0):
        """Change the credit return of one class by delta in the first flit where the field stays within 0 to 7."""

        def fits(decoded, data_left):
            counts = list(decoded.credits)
            if not 0 <= counts[message_class] + delta <= fl.CREDIT_MAX:
                return None
            counts[message_class] += delta
            decoded.credits = tuple(counts)
            return decoded

        return self._edit(fits, f"{fl.CLASS_NAMES[message_class]} credit return {delta:+d}", after)

    # Malformed flits
    def malform(self, variant, after=0, carrying=None, copy_class=fl.RSP):
        """Make the first fitting flit malformed with a good CRC.

        variant "unknown" turns the last header of the flit, a single-slot one,
        into an opcode of the same class that no message has. Variant "second"
        adds a copy of a single-slot header of copy_class that already starts in
        the flit, so the receiver drops one message more than the sender paid
        for. The caller takes one credit of that class off a return of the
        opposite direction first (see credit). carrying, if given, must hold
        for the headers already in the flit.
        """

        def fits(decoded, data_left):
            found, free = starts(decoded.slots, data_left)
            if not found or (carrying is not None and not carrying([header for _, header in found])):
                return None
            # Lines are matched when their last data slot arrives
            originals = [(header.cls, decoded.slots[position]) for position, header in found if not fl.has_data(header.opcode)]
            position, last = found[-1]
            if variant == "unknown":
                if fl.has_data(last.opcode) or any(decoded.slots[position + 1:]):
                    return None
                unknown = [op for op in range(last.cls << 3, (last.cls << 3) + 8)
                           if op not in fl.VALID_OPCODES and op != fl.OP_NOP]
                decoded.slots[position] = (decoded.slots[position] & ~0x1F) | unknown[-1]
            else:
                single = [where for where, header in found if header.cls == copy_class and not fl.has_data(header.opcode)]
                if free is None or not single:
                    return None
                decoded.slots[free] = decoded.slots[single[0]]
            self.watch.malformed[decoded.seq] = originals
            return decoded

        return self._edit(fits, f"malformed flit ({variant})", after)
