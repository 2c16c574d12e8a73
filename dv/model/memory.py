# Byte-addressed memory

MASK64 = (1 << 64) - 1


def background_byte(address, seed=0):
    """Return the reset content of one byte, a fixed hash of its address."""
    value = (address >> 3) ^ (seed * 0x9E3779B97F4A7C15)
    value = (value + 0x9E3779B97F4A7C15) & MASK64
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    value ^= value >> 31
    return (value >> (8 * (address & 7))) & 0xFF


class Memory:
    """Sparse physical memory whose untouched bytes read as background_byte."""

    def __init__(self, seed=0):
        self.seed = seed
        self.bytes = {}

    def copy(self):
        other = Memory(self.seed)
        other.bytes = dict(self.bytes)
        return other

    def read_byte(self, address):
        byte = self.bytes.get(address)
        if byte is None:
            return background_byte(address, self.seed)
        return byte

    def write_byte(self, address, value):
        self.bytes[address] = value & 0xFF

    def read(self, address, size):
        """Little-endian read of size bytes."""
        value = 0
        for index in range(size):
            value |= self.read_byte(address + index) << (8 * index)
        return value

    def write(self, address, size, value):
        for index in range(size):
            self.write_byte(address + index, value >> (8 * index))

    def read_line(self, line, line_bytes=64):
        return bytes(self.read_byte(line * line_bytes + i) for i in range(line_bytes))

    def write_masked(self, line, data, mask, line_bytes=64):
        """Write the bytes of a line whose mask bit is set."""
        for index in range(line_bytes):
            if (mask >> index) & 1:
                self.write_byte(line * line_bytes + index, data[index])

    def touched(self):
        return set(self.bytes)
