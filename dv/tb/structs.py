# Port structs of csl_lsu

from types import SimpleNamespace

# Widths from csl_pkg
XLEN = 64
PA_W = 56
LINE_W = 50
LINE_BYTES = 64
LQ_ID_W = 9
SQ_ID_W = 8
AMO_ID_W = 4
ROB_ID_W = 9
MSHR_ID_W = 4
WALK_ID_W = 2
VPN_W = 36
PPN_W = 44
ASID_W = 16
ALIAS_W = 2
CAUSE_W = 5
SLICES = 4
DISPATCH_WIDTH = 4
REG_ADDR_W = 12
REG_DATA_W = 32

# Enumerations
MEM_LOAD, MEM_STORE, MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_FENCE_TSO = range(7)
SIZE_CODE = {1: 0, 2: 1, 4: 2, 8: 3}
L2_READ, L2_WRITE, L2_AMO = range(3)
L2_FILL, L2_WRITE_ACK, L2_AMO_RESP, L2_PROBE = range(4)
PRIV_U, PRIV_S, PRIV_M = 0, 1, 3


class Struct:
    """A packed struct, first field in the most significant bits."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)
        self.layout = []
        low = self.width
        for field, width in fields:
            low -= width
            self.layout.append((field, low, (1 << width) - 1))

    def pack(self, **values):
        word = 0
        for field, low, mask in self.layout:
            value = values.get(field, 0)
            if not 0 <= value <= mask:
                raise ValueError(f"{self.name}.{field} = {value:#x} does not fit")
            word |= value << low
        return word

    def unpack(self, word):
        return SimpleNamespace(**{field: (word >> low) & mask for field, low, mask in self.layout})


def pack_array(words, width):
    """Pack elements with element 0 in the least significant bits."""
    result = 0
    for index, word in enumerate(words):
        result |= word << (index * width)
    return result


def unpack_array(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


def bytes_to_int(data):
    return int.from_bytes(bytes(data), "little")


def int_to_bytes(word, count=LINE_BYTES):
    return word.to_bytes(count, "little")


DISPATCH_SLOT = Struct(
    "csl_dispatch_slot_t",
    [
        ("valid", 1),
        ("op", 3),
        ("size", 2),
        ("is_unsigned", 1),
        ("aq", 1),
        ("rl", 1),
        ("amo_op", 4),
        ("fence_pred", 4),
        ("fence_succ", 4),
        ("rob_id", ROB_ID_W),
        ("pc", XLEN),
    ],
)
DISPATCH_IDS = Struct("csl_dispatch_ids_t", [("lq_id", LQ_ID_W), ("sq_id", SQ_ID_W), ("amo_id", AMO_ID_W)])
PREDICT_SLOT = Struct(
    "csl_predict_slot_t",
    [("valid", 1), ("bank", 2), ("nfs", 1), ("wait_valid", 1), ("wait_sq_id", SQ_ID_W)],
)
ISSUE = Struct(
    "csl_issue_t",
    [
        ("is_store", 1),
        ("size", 2),
        ("is_unsigned", 1),
        ("lq_id", LQ_ID_W),
        ("sq_id", SQ_ID_W),
        ("base", XLEN),
        ("offset", 12),
        ("store_data", XLEN),
        ("pred_bank", 2),
        ("skip_stb1", 1),
        ("pair_issue", 1),
        ("nfs", 1),
    ],
)
LOAD_DATA = Struct("csl_load_data_t", [("cancel", 1), ("lq_id", LQ_ID_W), ("data", XLEN)])
COMPLETE_SLOT = Struct(
    "csl_complete_slot_t",
    [
        ("valid", 1),
        ("rob_id", ROB_ID_W),
        ("exception", 1),
        ("cause", CAUSE_W),
        ("tval", XLEN),
        ("value", XLEN),
    ],
)
COMMIT = Struct("csl_commit_t", [("loads", 3), ("stores", 2), ("go", 1), ("go_rob_id", ROB_ID_W)])
REDISPATCH = Struct(
    "csl_redispatch_t",
    [("rob_id", ROB_ID_W), ("lq_id", LQ_ID_W), ("sq_id", SQ_ID_W), ("skip_stb1", 1)],
)
FLUSH = Struct("csl_flush_t", [("lq_id", LQ_ID_W), ("sq_id", SQ_ID_W), ("amo_id", AMO_ID_W)])
SFENCE = Struct("csl_sfence_t", [("by_va", 1), ("by_asid", 1), ("va", XLEN), ("asid", ASID_W)])
XLATE = Struct("csl_xlate_t", [("sv48", 1), ("asid", ASID_W), ("priv", 2), ("sum", 1), ("mxr", 1)])
PTW_REQ = Struct("csl_ptw_req_t", [("id", WALK_ID_W), ("vpn", VPN_W), ("asid", ASID_W)])
PTW_RSP = Struct(
    "csl_ptw_rsp_t",
    [
        ("id", WALK_ID_W),
        ("ppn", PPN_W),
        ("page_size", 2),
        ("d", 1),
        ("a", 1),
        ("g", 1),
        ("u", 1),
        ("x", 1),
        ("w", 1),
        ("r", 1),
        ("page_fault", 1),
        ("access_fault", 1),
    ],
)
L2_REQ = Struct(
    "csl_l2_req_t",
    [
        ("op", 2),
        ("line", LINE_W),
        ("alias_bits", ALIAS_W),
        ("mshr_id", MSHR_ID_W),
        ("data", 8 * LINE_BYTES),
        ("mask", LINE_BYTES),
        ("amo_op", 4),
        ("amo_size", 2),
        ("amo_offset", 6),
        ("amo_operand", XLEN),
        ("aq", 1),
        ("rl", 1),
    ],
)
L2_RSP = Struct(
    "csl_l2_rsp_t",
    [
        ("op", 2),
        ("mshr_id", MSHR_ID_W),
        ("line", LINE_W),
        ("alias_bits", ALIAS_W),
        ("data", 8 * LINE_BYTES),
        ("error", 1),
    ],
)
REG_REQ = Struct("csl_reg_req_t", [("addr", REG_ADDR_W), ("write", 1), ("wdata", REG_DATA_W)])
REG_RSP = Struct("csl_reg_rsp_t", [("rdata", REG_DATA_W), ("error", 1)])

COMPLETE_WIDTH = 2 * SLICES * COMPLETE_SLOT.width

# Expected width of every port, checked against the design at start-up
PORT_WIDTHS = {
    "clk_i": 1,
    "rst_ni": 1,
    "dispatch_valid_i": 1,
    "dispatch_ready_o": 1,
    "dispatch_i": DISPATCH_WIDTH * DISPATCH_SLOT.width,
    "dispatch_rsp_o": DISPATCH_WIDTH * DISPATCH_IDS.width,
    "predict_o": DISPATCH_WIDTH * PREDICT_SLOT.width,
    "issue_valid_i": SLICES,
    "issue_ready_o": SLICES,
    "issue_i": SLICES * ISSUE.width,
    "load_data_valid_o": SLICES,
    "load_data_o": SLICES * LOAD_DATA.width,
    "complete_o": COMPLETE_WIDTH,
    "commit_i": COMMIT.width,
    "redispatch_valid_o": 1,
    "redispatch_ready_i": 1,
    "redispatch_o": REDISPATCH.width,
    "flush_valid_i": 1,
    "flush_i": FLUSH.width,
    "sfence_valid_i": 1,
    "sfence_ready_o": 1,
    "sfence_i": SFENCE.width,
    "xlate_i": XLATE.width,
    "ptw_req_valid_o": 1,
    "ptw_req_ready_i": 1,
    "ptw_req_o": PTW_REQ.width,
    "ptw_rsp_valid_i": 1,
    "ptw_rsp_i": PTW_RSP.width,
    "l2_req_valid_o": 1,
    "l2_req_ready_i": 1,
    "l2_req_o": L2_REQ.width,
    "l2_rsp_valid_i": 1,
    "l2_rsp_ready_o": 1,
    "l2_rsp_i": L2_RSP.width,
    "probe_ack_o": 1,
    "link_active_o": 1,
    "link_ready_i": 1,
    "reg_req_valid_i": 1,
    "reg_req_ready_o": 1,
    "reg_req_i": REG_REQ.width,
    "reg_rsp_valid_o": 1,
    "reg_rsp_o": REG_RSP.width,
}

INPUTS = [name for name in PORT_WIDTHS if name.endswith("_i") and name != "clk_i"]
OUTPUTS = [name for name in PORT_WIDTHS if name.endswith("_o")]


def unpack_complete(word):
    """Split complete_o into its load and other slots."""
    width = COMPLETE_SLOT.width
    other = [COMPLETE_SLOT.unpack(w) for w in unpack_array(word, width, SLICES)]
    load = [COMPLETE_SLOT.unpack(w) for w in unpack_array(word >> (SLICES * width), width, SLICES)]
    return load, other


def lq_inc(lq_id, depth):
    index = lq_id & ((1 << (LQ_ID_W - 1)) - 1)
    wrap = lq_id >> (LQ_ID_W - 1)
    if index == depth - 1:
        return (wrap ^ 1) << (LQ_ID_W - 1)
    return lq_id + 1


def sq_inc(sq_id, depth):
    index = sq_id & ((1 << (SQ_ID_W - 1)) - 1)
    wrap = sq_id >> (SQ_ID_W - 1)
    if index == depth - 1:
        return (wrap ^ 1) << (SQ_ID_W - 1)
    return sq_id + 1


def amo_inc(amo_id):
    """The next atomics record id; the eight records fill the index, so the wrap bit is its carry."""
    return (amo_id + 1) % (1 << AMO_ID_W)
