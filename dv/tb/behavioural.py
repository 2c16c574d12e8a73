# Behavioural LSU for testbench self-tests

from collections import deque

from .structs import (
    COMMIT,
    COMPLETE_SLOT,
    DISPATCH_IDS,
    DISPATCH_SLOT,
    DISPATCH_WIDTH,
    FLUSH,
    ISSUE,
    L2_REQ,
    L2_WRITE,
    LINE_BYTES,
    LOAD_DATA,
    MEM_AMO,
    MEM_FENCE,
    MEM_FENCE_TSO,
    MEM_LR,
    MEM_SC,
    MEM_STORE,
    REDISPATCH,
    SLICES,
    amo_inc,
    bytes_to_int,
    lq_inc,
    pack_array,
    sq_inc,
    unpack_array,
)

MASK64 = (1 << 64) - 1
LQ_DEPTH = 160
SQ_DEPTH = 112


def age(identifier, width, head):
    """Distance of identifier from head in allocation order."""
    index_bits = width - 1
    depth = LQ_DEPTH if width == 9 else SQ_DEPTH

    def linear(value):
        return (value >> index_bits) * depth + (value & ((1 << index_bits) - 1))

    return (linear(identifier) - linear(head)) % (2 * depth)


class BehaviouralLsu:
    """Port-accurate but untimed LSU: every load reads the youngest older store or memory.

    It peeks into the L2 model's memory instead of caching lines, sends each
    committed store as its own WRITE, and asks for a redispatch when a store
    finds a younger performed load that overlaps it. It knows nothing of
    translation, so tests run in bare mode.
    """

    def __init__(self, bus, memory, rng, mispredict_reroute=3):
        self.bus = bus
        self.memory = memory
        self.rng = rng
        self.reroute_delay = mispredict_reroute
        self.reset()

    def reset(self):
        self.lq_head = 0
        self.lq_tail = 0
        self.sq_head = 0
        self.sq_tail = 0
        self.amo_tail = 0
        self.loads = {}
        self.stores = {}
        self.pipe = []
        self.redispatch = None
        self.drain = deque()
        self.write_pending = None
        self.issue_ready = (1 << SLICES) - 1
        self.cycles_out_of_reset = 0
        self.completions = []
        self.shown_completions = []
        self.deferred = []
        self.returns = []
        self.shown_returns = []
        self.in_reset = True

    def queue_of(self, op):
        """The queue that a dispatched op takes: "sq", "lq" or None for a fence."""
        if op in (MEM_STORE, MEM_SC):
            return "sq"
        if op in (MEM_FENCE, MEM_FENCE_TSO):
            return None
        return "lq"

    def takes_record(self, op):
        """Whether a dispatched op takes an atomics record id."""
        return op in (MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_FENCE_TSO)

    def dispatched(self, slot, identifiers, entry):
        pass

    def robs_without_entry(self):
        """ROB ids of live µops that hold no LQ or STB2 entry (fences of a subclass)."""
        return set()

    def execute(self, item, cycle):
        """Handle an issued µop in a subclass; return True when done with it."""
        return False

    def _older_store_bytes(self, load):
        """Youngest older executed store byte per load byte, or memory."""
        value = 0
        for index in range(load["size"]):
            pa = (load["va"] + index) & MASK64
            byte = None
            best = None
            candidates = [((0, position), store) for position, store in enumerate(self.drain)]
            candidates += [((1, age(key, 8, self.sq_head)), store) for key, store in self.stores.items()]
            for order, store in candidates:
                if not store["executed"] or not store["va"] <= pa < store["va"] + store["size"]:
                    continue
                if order[0] == 1 and order[1] >= age(load["sq_id"], 8, self.sq_head):
                    continue
                if best is None or order > best:
                    best = order
                    byte = (store["data"] >> (8 * (pa - store["va"]))) & 0xFF
            if byte is None:
                byte = self.memory.read_byte(pa)
            value |= byte << (8 * index)
        size = load["size"]
        if not load["unsigned"] and size < 8 and value >> (8 * size - 1):
            value |= MASK64 ^ ((1 << (8 * size)) - 1)
        return value

    def outputs(self):
        bus = self.bus
        if not bus.get("rst_ni"):
            self.reset()
            for name in ("dispatch_ready_o", "issue_ready_o", "load_data_valid_o", "redispatch_valid_o",
                         "l2_req_valid_o", "l2_rsp_ready_o", "probe_ack_o", "link_active_o", "reg_req_ready_o",
                         "reg_rsp_valid_o", "ptw_req_valid_o", "sfence_ready_o", "complete_o", "predict_o"):
                bus.set(name, 0)
            return
        if self.in_reset:
            self.in_reset = False
        lq_used = age(self.lq_tail, 9, self.lq_head)
        sq_used = age(self.sq_tail, 8, self.sq_head)
        bus.set("dispatch_ready_o", int(lq_used <= LQ_DEPTH - 4 and sq_used <= SQ_DEPTH - 4))
        tail_lq, tail_sq, tail_amo = self.lq_tail, self.sq_tail, self.amo_tail
        words = []
        slots = unpack_array(bus.get("dispatch_i"), DISPATCH_SLOT.width, DISPATCH_WIDTH)
        for word in slots:
            slot = DISPATCH_SLOT.unpack(word)
            words.append(DISPATCH_IDS.pack(lq_id=tail_lq, sq_id=tail_sq, amo_id=tail_amo))
            if slot.valid and self.takes_record(slot.op):
                tail_amo = amo_inc(tail_amo)
            if slot.valid:
                if self.queue_of(slot.op) == "sq":
                    tail_sq = sq_inc(tail_sq, SQ_DEPTH)
                elif self.queue_of(slot.op) == "lq":
                    tail_lq = lq_inc(tail_lq, LQ_DEPTH)
        bus.set("dispatch_rsp_o", pack_array(words, DISPATCH_IDS.width))
        bus.set("issue_ready_o", self.issue_ready)
        bus.set("sfence_ready_o", 1)
        bus.set("reg_req_ready_o", 0)
        bus.set("reg_rsp_valid_o", 0)
        bus.set("ptw_req_valid_o", 0)
        bus.set("predict_o", 0)
        bus.set("link_active_o", 1)
        bus.set("probe_ack_o", 0)
        bus.set("l2_rsp_ready_o", 1)

        valid = 0
        data_words = [0] * SLICES
        self.shown_returns = []
        for entry in list(self.returns):
            port = entry[0]
            if (valid >> port) & 1:
                free = [p for p in range(SLICES) if not (valid >> p) & 1]
                if not free:
                    break
                port = free[0]
            valid |= 1 << port
            data_words[port] = LOAD_DATA.pack(lq_id=entry[1], data=entry[2])
            self.shown_returns.append(entry)
        bus.set("load_data_valid_o", valid)
        bus.set("load_data_o", pack_array(data_words, LOAD_DATA.width))

        loads = [c for c in self.completions if c[0] == "load"][:SLICES]
        others = [c for c in self.completions if c[0] == "other"][:SLICES]
        self.shown_completions = loads + others
        load_slots = [COMPLETE_SLOT.pack(valid=1, rob_id=entry[1]) for entry in loads]
        other_slots = [COMPLETE_SLOT.pack(valid=1, rob_id=entry[1], **(entry[2] if len(entry) > 2 else {})) for entry in others]
        complete = pack_array(other_slots, COMPLETE_SLOT.width) | (
            pack_array(load_slots, COMPLETE_SLOT.width) << (SLICES * COMPLETE_SLOT.width)
        )
        bus.set("complete_o", complete)

        if self.redispatch is not None:
            load = self.redispatch
            bus.set("redispatch_valid_o", 1)
            bus.set("redispatch_o", REDISPATCH.pack(rob_id=load["rob"], lq_id=load["lq_id"], sq_id=load["sq_id"]))
        else:
            bus.set("redispatch_valid_o", 0)

        if self.write_pending is None and self.drain and bus.get("link_ready_i"):
            store = self.drain[0]
            line = store["va"] // LINE_BYTES
            data = bytearray(LINE_BYTES)
            mask = 0
            for index in range(store["size"]):
                offset = store["va"] - line * LINE_BYTES + index
                data[offset] = (store["data"] >> (8 * index)) & 0xFF
                mask |= 1 << offset
            self.write_pending = L2_REQ.pack(op=L2_WRITE, line=line, data=bytes_to_int(data), mask=mask)
        bus.set("l2_req_valid_o", int(self.write_pending is not None))
        bus.set("l2_req_o", self.write_pending or 0)

    def clock(self, cycle):
        bus = self.bus
        if not bus.get("rst_ni"):
            return
        for entry in self.shown_completions:
            self.completions.remove(entry)
        for entry in self.shown_returns:
            self.returns.remove(entry)
            self.completions.append(("load", entry[3]))

        # redispatch handshake; stores that found a victim complete only after it
        if self.redispatch is not None and bus.get("redispatch_ready_i"):
            self.redispatch = None
        if self.redispatch is None and self.deferred:
            self.completions.extend(self.deferred)
            self.deferred = []

        # dispatch
        if bus.get("dispatch_valid_i") and bus.get("dispatch_ready_o"):
            ids = unpack_array(bus.get("dispatch_rsp_o"), DISPATCH_IDS.width, DISPATCH_WIDTH)
            for word, id_word in zip(unpack_array(bus.get("dispatch_i"), DISPATCH_SLOT.width, DISPATCH_WIDTH), ids):
                slot = DISPATCH_SLOT.unpack(word)
                if not slot.valid:
                    continue
                identifiers = DISPATCH_IDS.unpack(id_word)
                entry = {"rob": slot.rob_id, "lq_id": identifiers.lq_id, "sq_id": identifiers.sq_id, "executed": False}
                if self.queue_of(slot.op) == "sq":
                    self.stores[identifiers.sq_id] = entry
                    self.sq_tail = sq_inc(self.sq_tail, SQ_DEPTH)
                elif self.queue_of(slot.op) == "lq":
                    self.loads[identifiers.lq_id] = entry
                    self.lq_tail = lq_inc(self.lq_tail, LQ_DEPTH)
                if self.takes_record(slot.op):
                    self.amo_tail = amo_inc(self.amo_tail)
                self.dispatched(slot, identifiers, entry)

        # issue into a four-cycle pipeline
        fired = bus.get("issue_valid_i") & self.issue_ready
        words = unpack_array(bus.get("issue_i"), ISSUE.width, SLICES)
        for port in range(SLICES):
            if (fired >> port) & 1:
                uop = ISSUE.unpack(words[port])
                offset = uop.offset - 4096 if uop.offset & 0x800 else uop.offset
                va = (uop.base + offset) & MASK64
                delay = 3 if (va >> 6) & 3 == port else 3 + self.reroute_delay
                self.pipe.append({"uop": uop, "va": va, "port": port, "due": cycle + delay})
        self.cycles_out_of_reset += 1
        if self.cycles_out_of_reset > 2:
            self.issue_ready = self.rng.getrandbits(SLICES)

        # execute
        remaining = []
        for item in self.pipe:
            if item["due"] > cycle:
                remaining.append(item)
                continue
            if self.execute(item, cycle):
                continue
            uop = item["uop"]
            size = 1 << uop.size
            if uop.is_store:
                store = self.stores.get(uop.sq_id)
                if store is None:
                    continue
                store.update(va=item["va"], size=size, data=uop.store_data, executed=True)
                victims = [
                    load for load in self.loads.values()
                    if load["executed"] and age(load["lq_id"], 9, self.lq_head) >= age(uop.lq_id, 9, self.lq_head)
                    and load["va"] < item["va"] + size and item["va"] < load["va"] + load["size"]
                ]
                if victims:
                    oldest = min(victims, key=lambda load: age(load["lq_id"], 9, self.lq_head))
                    if self.redispatch is None or age(oldest["lq_id"], 9, self.lq_head) < age(
                        self.redispatch["lq_id"], 9, self.lq_head
                    ):
                        self.redispatch = oldest
                if self.redispatch is not None:
                    self.deferred.append(("other", store["rob"]))
                else:
                    self.completions.append(("other", store["rob"]))
            else:
                load = self.loads.get(uop.lq_id)
                if load is None:
                    continue
                load.update(va=item["va"], size=size, unsigned=uop.is_unsigned, executed=True)
                value = self._older_store_bytes(load)
                self.returns.append((item["port"], uop.lq_id, value, load["rob"]))
        self.pipe = remaining

        # commit
        commit = COMMIT.unpack(bus.get("commit_i"))
        for _ in range(commit.loads):
            del self.loads[self.lq_head]
            self.lq_head = lq_inc(self.lq_head, LQ_DEPTH)
        for _ in range(commit.stores):
            store = self.stores.pop(self.sq_head)
            store["in_sq"] = False
            if store.get("no_write"):
                self.sq_head = sq_inc(self.sq_head, SQ_DEPTH)
                continue
            start = store["va"]
            end = start + store["size"]
            while start < end:
                stop = min(end, (start // LINE_BYTES + 1) * LINE_BYTES)
                shift = 8 * (start - store["va"])
                piece = {"va": start, "size": stop - start, "data": store["data"] >> shift, "executed": True}
                self.drain.append(piece)
                start = stop
            self.sq_head = sq_inc(self.sq_head, SQ_DEPTH)

        # flush
        if bus.get("flush_valid_i"):
            flush = FLUSH.unpack(bus.get("flush_i"))
            cut_lq = age(flush.lq_id, 9, self.lq_head)
            cut_sq = age(flush.sq_id, 8, self.sq_head)
            self.loads = {k: v for k, v in self.loads.items() if age(k, 9, self.lq_head) < cut_lq}
            self.stores = {k: v for k, v in self.stores.items() if age(k, 8, self.sq_head) < cut_sq}
            self.pipe = [
                item for item in self.pipe
                if (item["uop"].is_store and item["uop"].sq_id in self.stores)
                or (not item["uop"].is_store and item["uop"].lq_id in self.loads)
            ]
            self.lq_tail = flush.lq_id
            self.sq_tail = flush.sq_id
            self.amo_tail = flush.amo_id
            if self.redispatch is not None and self.redispatch["lq_id"] not in self.loads:
                self.redispatch = None
            live_robs = {entry["rob"] for entry in list(self.loads.values()) + list(self.stores.values())}
            live_robs |= self.robs_without_entry()
            self.deferred = [entry for entry in self.deferred if entry[1] in live_robs]
            self.completions = [entry for entry in self.completions if entry[1] in live_robs]
            self.returns = [entry for entry in self.returns if entry[1] in self.loads]

        # L2
        if self.write_pending is not None and bus.get("l2_req_ready_i"):
            self.write_pending = None
            self.drain.popleft()
