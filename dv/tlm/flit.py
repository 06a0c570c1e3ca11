# Link flit and slot coding

import zlib
from dataclasses import dataclass, field

FLIT_W = 576
BODY_BYTES = 68
CTRL_W = 32
SLOT_W = 128
SLOTS = 4
SLOT_MASK = (1 << SLOT_W) - 1
CRC_LSB = 544
DATA_SLOTS = 4
LINE_MASK = (1 << 512) - 1

# Control field
SEQ_MASK = 0xFF
CREDIT_MAX = 7

KIND_IDLE = 0
KIND_SEQ = 1
KIND_INIT = 2
KIND_NAMES = {KIND_IDLE: "idle", KIND_SEQ: "seq", KIND_INIT: "init"}

# Classes
REQ = 0
SNP = 1
RSP = 2
DAT = 3
CLASSES = (REQ, SNP, RSP, DAT)
CLASS_NAMES = ("REQ", "SNP", "RSP", "DAT")

# Link opcodes
OP_NOP = 0
OP_READ_SHARED = 1
OP_READ_UNIQUE = 2
OP_CLEAN_UNIQUE = 3
OP_WRITE_BACK = 4
OP_EVICT = 5
OP_SNP_SHARED = 8
OP_SNP_UNIQUE = 9
OP_SNP_BACK_INV = 10
OP_COMP = 16
OP_SNP_RESP = 17
OP_COMP_ACK = 18
OP_COMP_DATA = 24
OP_SNP_RESP_DATA = 25

CLASS_OPCODES = {
    REQ: (OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_EVICT),
    SNP: (OP_SNP_SHARED, OP_SNP_UNIQUE, OP_SNP_BACK_INV),
    RSP: (OP_COMP, OP_SNP_RESP, OP_COMP_ACK),
    DAT: (OP_COMP_DATA, OP_SNP_RESP_DATA),
}
VALID_OPCODES = {op for ops in CLASS_OPCODES.values() for op in ops}
DATA_OPCODES = {OP_WRITE_BACK, OP_COMP_DATA, OP_SNP_RESP_DATA}

# Header slot fields as (lsb, width)
HEADER_FIELDS = {
    "opcode": (0, 5),
    "err": (5, 1),
    "state": (6, 2),
    "dirty": (8, 1),
    "fwd": (9, 1),
    "src": (10, 2),
    "fwd_socket": (12, 2),
    "txnid": (14, 10),
    "dbid": (24, 10),
    "addr": (40, 48),
}
HEADER_USED = 0
for _lsb, _width in HEADER_FIELDS.values():
    HEADER_USED |= ((1 << _width) - 1) << _lsb


def opcode_class(opcode):
    return (opcode >> 3) & 3


def has_data(opcode):
    return opcode in DATA_OPCODES


def crc32(body):
    return zlib.crc32((body & ((1 << (8 * BODY_BYTES)) - 1)).to_bytes(BODY_BYTES, "little"))


def crc_ok(flit):
    return (flit >> CRC_LSB) == crc32(flit)


def flip_bits(flit, positions):
    for position in positions:
        flit ^= 1 << position
    return flit


@dataclass
class Header:
    opcode: int = 0
    err: int = 0
    state: int = 0
    dirty: int = 0
    fwd: int = 0
    src: int = 0
    fwd_socket: int = 0
    txnid: int = 0
    dbid: int = 0
    addr: int = 0

    def encode(self):
        value = 0
        for name, (lsb, width) in HEADER_FIELDS.items():
            field_value = getattr(self, name)
            if field_value >> width:
                raise ValueError(f"header field {name}={field_value:#x} exceeds {width} bits")
            value |= field_value << lsb
        return value

    @classmethod
    def decode(cls, slot):
        return cls(**{name: (slot >> lsb) & ((1 << width) - 1) for name, (lsb, width) in HEADER_FIELDS.items()})

    @property
    def cls(self):
        return opcode_class(self.opcode)


def random_header(rng, message_class, src=0):
    """Build a header slot value for a random message of one class."""
    opcode = rng.choice(CLASS_OPCODES[message_class])
    header = Header(opcode=opcode, txnid=rng.getrandbits(10), src=src)
    if message_class == REQ:
        header.addr = rng.getrandbits(42) << 6
    elif message_class == SNP:
        header.addr = rng.getrandbits(42) << 6
        if rng.random() < 0.3:
            header.fwd = 1
            header.fwd_socket = rng.getrandbits(2)
            header.dbid = rng.getrandbits(10)
    elif message_class == RSP:
        if opcode == OP_COMP:
            header.dbid = rng.getrandbits(10)
            header.state = rng.getrandbits(2)
            header.err = int(rng.random() < 0.1)
        elif opcode == OP_SNP_RESP:
            header.state = rng.choice((0, 1))
            header.dirty = rng.getrandbits(1)
            header.fwd = rng.getrandbits(1)
    else:
        if opcode == OP_COMP_DATA:
            header.dbid = rng.getrandbits(10)
            header.state = rng.getrandbits(2)
            header.fwd = rng.getrandbits(1)
            header.err = int(rng.random() < 0.1)
        else:
            header.state = rng.choice((0, 1))
            header.dirty = rng.getrandbits(1)
    return header.encode()


@dataclass
class Message:
    cls: int
    hdr: int
    data: int = None

    @property
    def opcode(self):
        return self.hdr & 0x1F

    def same_as(self, other):
        if self.cls != other.cls or self.hdr != other.hdr:
            return False
        if has_data(self.opcode):
            return self.data == other.data
        return True

    def describe(self):
        header = Header.decode(self.hdr)
        text = f"{CLASS_NAMES[self.cls]} op={header.opcode} txnid={header.txnid} addr={header.addr:#x} dbid={header.dbid}"
        if has_data(self.opcode):
            text += f" data={self.data & 0xFFFFFFFF:#010x}.."
        return text


@dataclass
class Flit:
    kind: int = KIND_IDLE
    seq: int = 0
    ack: int = 0
    credits: tuple = (0, 0, 0, 0)
    flag: int = 0
    epoch: int = 0
    slots: list = field(default_factory=lambda: [0] * SLOTS)
    crc: int = None

    def control(self):
        value = (self.seq & 0xFF) | ((self.ack & 0xFF) << 8)
        for index, count in enumerate(self.credits):
            value |= (count & 7) << (16 + 3 * index)
        value |= (self.kind & 3) << 28
        value |= (self.flag & 1) << 30
        value |= (self.epoch & 1) << 31
        return value

    def body(self):
        value = self.control()
        for index, slot in enumerate(self.slots):
            value |= (slot & SLOT_MASK) << (CTRL_W + SLOT_W * index)
        return value

    def encode(self):
        body = self.body()
        return body | (crc32(body) << CRC_LSB)

    @classmethod
    def decode(cls, value):
        control = value & 0xFFFFFFFF
        return cls(
            kind=(control >> 28) & 3,
            seq=control & 0xFF,
            ack=(control >> 8) & 0xFF,
            credits=tuple((control >> (16 + 3 * index)) & 7 for index in range(4)),
            flag=(control >> 30) & 1,
            epoch=(control >> 31) & 1,
            slots=[(value >> (CTRL_W + SLOT_W * index)) & SLOT_MASK for index in range(SLOTS)],
            crc=value >> CRC_LSB,
        )

    @property
    def payload(self):
        """Parts a replayed copy must repeat."""
        return (self.seq, self.credits, tuple(self.slots))


def idle_flit(ack, flag=0, epoch=0):
    return Flit(kind=KIND_IDLE, ack=ack, flag=flag, epoch=epoch).encode()


def init_flit(init_seen):
    return Flit(kind=KIND_INIT, flag=init_seen).encode()


class SlotUnpacker:
    """Receiver-side slot stream state, fed with in-order sequenced flits."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.pending = None
        self.data_left = 0
        self.data = 0

    @property
    def line_open(self):
        return self.data_left > 0

    def feed(self, slots):
        """Return (completed messages, classes started, problems) for one flit."""
        messages = []
        started = []
        problems = []
        index = 0
        while index < SLOTS:
            slot = slots[index]
            if self.data_left:
                self.data |= slot << (SLOT_W * (DATA_SLOTS - self.data_left))
                self.data_left -= 1
                if not self.data_left:
                    messages.append(Message(self.pending.cls, self.pending.hdr, self.data))
                    self.pending = None
                index += 1
                continue
            if slot == 0:
                if any(slots[index + 1:]):
                    problems.append(f"slots after a NOP header in slot {index} are not empty")
                break
            opcode = slot & 0x1F
            if opcode not in VALID_OPCODES:
                problems.append(f"slot {index} holds unknown opcode {opcode}")
                break
            if slot & ~HEADER_USED:
                problems.append(f"slot {index} header has bits set outside its fields: {slot:#x}")
            message_class = opcode_class(opcode)
            if message_class in started:
                problems.append(f"second {CLASS_NAMES[message_class]} message starts in one flit")
            started.append(message_class)
            if has_data(opcode):
                self.pending = Message(message_class, slot)
                self.data_left = DATA_SLOTS
                self.data = 0
            else:
                messages.append(Message(message_class, slot))
            index += 1
        return messages, started, problems


class SlotPacker:
    """Transmit-side reference packing: messages in order, at most one start per class and flit."""

    def __init__(self):
        self.slots = []

    def pack(self, messages):
        """Return slot lists of the sequenced flits that carry messages, in order."""
        flits = []
        current = []
        started = set()
        for message in messages:
            if len(current) == SLOTS or message.cls in started:
                flits.append(current + [0] * (SLOTS - len(current)))
                current = []
                started = set()
            started.add(message.cls)
            current.append(message.hdr)
            if has_data(message.opcode):
                for part in range(DATA_SLOTS):
                    if len(current) == SLOTS:
                        flits.append(current)
                        current = []
                        started = set()
                    current.append((message.data >> (SLOT_W * part)) & SLOT_MASK)
        if current:
            flits.append(current + [0] * (SLOTS - len(current)))
        return flits


def seq_distance(newer, older, width=8):
    return (newer - older) & ((1 << width) - 1)
