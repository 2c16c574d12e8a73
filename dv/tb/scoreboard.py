# Store write-through checks

from .structs import LINE_BYTES


class StoreScoreboard:
    """Checks that every L2 write carries committed bytes, each once and in order.

    For every byte the committed stores form a list in program order. A write
    may carry a byte only as the value of a store later than the one the
    previous write of that byte came from, which catches reordering and
    duplication within a line. Coalescing may skip intermediate values.

    A store that crosses an aligned 8-byte granule inside one line must reach
    the L2 in one WRITE. Such a store fails when, after a write of its line,
    one of its bytes has certainly been written and another certainly not.
    """

    def __init__(self, env):
        self.env = env
        self.values = {}
        self.position = {}
        self.committed_bytes = 0
        self.splits = {}

    def clear(self):
        self.values = {}
        self.position = {}
        self.splits = {}

    def store_committed(self, uop, outcome):
        for index, pa in enumerate(outcome.pas):
            self.values.setdefault(pa, []).append((uop.op.data >> (8 * index)) & 0xFF)
            self.committed_bytes += 1

        # Note each split store inside one line by the history index of each of its bytes
        pas = outcome.pas
        if pas and pas[0] // 8 != pas[-1] // 8 and pas[0] // LINE_BYTES == pas[-1] // LINE_BYTES:
            indices = {pa: len(self.values[pa]) - 1 for pa in pas}
            self.splits.setdefault(pas[0] // LINE_BYTES, []).append(indices)

    def check_write(self, line, data, mask):
        for offset in range(LINE_BYTES):
            if not (mask >> offset) & 1:
                continue
            pa = line * LINE_BYTES + offset
            history = self.values.get(pa, [])
            # Values repeat, so keep every count of stores the writes so far may have consumed
            starts = self.position.get(pa, {0})
            reached = {index + 1 for start in starts for index in range(start, len(history)) if history[index] == data[offset]}
            if not reached:
                self.env.error(
                    f"L2 WRITE of line {line:#x} byte {offset} carries {data[offset]:#04x}, which no committed "
                    f"store not yet written holds (committed values {[hex(v) for v in history]}, "
                    f"{min(starts)} already written)"
                )
                continue
            self.position[pa] = reached

        # Check that no split store of the line has been written in part
        pending = []
        for indices in self.splits.get(line, []):
            written = [min(self.position.get(pa, {0})) > index for pa, index in indices.items()]
            unwritten = [max(self.position.get(pa, {0})) <= index for pa, index in indices.items()]
            if any(written) and any(unwritten):
                self.env.error(
                    f"L2 WRITE of line {line:#x} carries part of the split store at {min(indices):#x} and leaves "
                    f"the rest of it to another WRITE"
                )
            if not all(written):
                pending.append(indices)
        self.splits[line] = pending

    def unwritten(self):
        """Bytes whose last committed value has not reached the L2."""
        return [pa for pa, history in self.values.items() if len(history) not in self.position.get(pa, {0})]
