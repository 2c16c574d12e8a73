# Store write-through checks

from .structs import LINE_BYTES


class StoreScoreboard:
    """Checks that every L2 write carries committed bytes, each once and in order.

    For every byte the committed stores form a list in program order. A write
    may carry a byte only as the value of a store later than the one the
    previous write of that byte came from, which catches reordering and
    duplication within a line. Coalescing may skip intermediate values.
    """

    def __init__(self, env):
        self.env = env
        self.values = {}
        self.position = {}
        self.committed_bytes = 0

    def clear(self):
        self.values = {}
        self.position = {}

    def store_committed(self, uop, outcome):
        for index, pa in enumerate(outcome.pas):
            self.values.setdefault(pa, []).append((uop.op.data >> (8 * index)) & 0xFF)
            self.committed_bytes += 1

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

    def unwritten(self):
        """Bytes whose last committed value has not reached the L2."""
        return [pa for pa, history in self.values.items() if len(history) not in self.position.get(pa, {0})]
