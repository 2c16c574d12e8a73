# Memory instructions of RV64GC

from dataclasses import dataclass


class DecodeError(ValueError):
    pass


@dataclass(frozen=True)
class Access:
    """What one memory instruction does: its width, signedness and register file."""

    name: str
    is_store: bool
    size: int
    is_unsigned: bool = False
    float_register: bool = False
    kind: str = ""
    amo_op: int = 0
    aq: bool = False
    rl: bool = False
    pred: int = 0
    succ: int = 0

    @property
    def op_kind(self):
        return self.kind or ("store" if self.is_store else "load")


# Major opcodes of 32-bit instructions
OP_LOAD = 0x03
OP_LOAD_FP = 0x07
OP_MISC_MEM = 0x0F
OP_STORE = 0x23
OP_STORE_FP = 0x27
OP_AMO = 0x2F

LOADS = {
    0: Access("lb", False, 1),
    1: Access("lh", False, 2),
    2: Access("lw", False, 4),
    3: Access("ld", False, 8),
    4: Access("lbu", False, 1, True),
    5: Access("lhu", False, 2, True),
    6: Access("lwu", False, 4, True),
}
STORES = {
    0: Access("sb", True, 1),
    1: Access("sh", True, 2),
    2: Access("sw", True, 4),
    3: Access("sd", True, 8),
}
FP_LOADS = {2: Access("flw", False, 4, True, True), 3: Access("fld", False, 8, True, True)}
FP_STORES = {2: Access("fsw", True, 4, True, True), 3: Access("fsd", True, 8, True, True)}

# AMO funct5 values and their amo_op_e numbers
AMO_FUNCT5 = {
    0b00001: ("amoswap", 0),
    0b00000: ("amoadd", 1),
    0b00100: ("amoxor", 2),
    0b01100: ("amoand", 3),
    0b01000: ("amoor", 4),
    0b10000: ("amomin", 5),
    0b10100: ("amomax", 6),
    0b11000: ("amominu", 7),
    0b11100: ("amomaxu", 8),
}
LR_FUNCT5 = 0b00010
SC_FUNCT5 = 0b00011
FENCE_TSO_FM = 0b1000

# Compressed forms by (quadrant, funct3), RV64 meanings
COMPRESSED = {
    (0, 1): Access("c.fld", False, 8, True, True),
    (0, 2): Access("c.lw", False, 4),
    (0, 3): Access("c.ld", False, 8),
    (0, 5): Access("c.fsd", True, 8, True, True),
    (0, 6): Access("c.sw", True, 4),
    (0, 7): Access("c.sd", True, 8),
    (2, 1): Access("c.fldsp", False, 8, True, True),
    (2, 2): Access("c.lwsp", False, 4),
    (2, 3): Access("c.ldsp", False, 8),
    (2, 5): Access("c.fsdsp", True, 8, True, True),
    (2, 6): Access("c.swsp", True, 4),
    (2, 7): Access("c.sdsp", True, 8),
}


def decode(word):
    """Return the Access of a memory instruction, or None for any other instruction."""
    if word & 3 != 3:
        if word >> 16:
            raise DecodeError(f"compressed instruction {word:#x} has upper bits set")
        quadrant = word & 3
        funct3 = (word >> 13) & 7
        if quadrant == 0 and funct3 == 0 and word == 0:
            raise DecodeError("illegal all-zero instruction")
        return COMPRESSED.get((quadrant, funct3))

    opcode = word & 0x7F
    funct3 = (word >> 12) & 7
    if opcode == OP_LOAD:
        if funct3 not in LOADS:
            raise DecodeError(f"reserved load {word:#010x}")
        return LOADS[funct3]
    if opcode == OP_STORE:
        if funct3 not in STORES:
            raise DecodeError(f"reserved store {word:#010x}")
        return STORES[funct3]
    if opcode == OP_LOAD_FP:
        if funct3 not in FP_LOADS:
            raise DecodeError(f"vector or reserved load {word:#010x}")
        return FP_LOADS[funct3]
    if opcode == OP_STORE_FP:
        if funct3 not in FP_STORES:
            raise DecodeError(f"vector or reserved store {word:#010x}")
        return FP_STORES[funct3]
    if opcode == OP_AMO:
        return decode_atomic(word, funct3)
    if opcode == OP_MISC_MEM:
        if funct3 != 0:
            raise DecodeError(f"FENCE.I or reserved {word:#010x} is not supported in the stream")
        pred = (word >> 24) & 0xF
        succ = (word >> 20) & 0xF
        if word >> 28 == FENCE_TSO_FM:
            return Access("fence.tso", False, 8, kind="fence.tso", pred=pred, succ=succ)
        return Access("fence", False, 8, kind="fence", pred=pred, succ=succ)
    return None


def decode_atomic(word, funct3):
    """LR, SC or an AMO of the A extension, with its ordering bits."""
    sizes = {2: (4, "w"), 3: (8, "d")}
    if funct3 not in sizes:
        raise DecodeError(f"reserved atomic width {word:#010x}")
    size, suffix = sizes[funct3]
    funct5 = word >> 27
    aq = bool((word >> 26) & 1)
    rl = bool((word >> 25) & 1)
    if funct5 == LR_FUNCT5:
        return Access(f"lr.{suffix}", False, size, kind="lr", aq=aq, rl=rl)
    if funct5 == SC_FUNCT5:
        return Access(f"sc.{suffix}", True, size, kind="sc", aq=aq, rl=rl)
    if funct5 not in AMO_FUNCT5:
        raise DecodeError(f"reserved atomic {word:#010x}")
    name, amo_op = AMO_FUNCT5[funct5]
    return Access(f"{name}.{suffix}", True, size, kind="amo", amo_op=amo_op, aq=aq, rl=rl)
