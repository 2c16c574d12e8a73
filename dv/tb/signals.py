# Signal access for the testbench components


class SignalBus:
    """Named ports as plain integers, backed by a dictionary."""

    def __init__(self, widths):
        self.widths = dict(widths)
        self.values = {name: 0 for name in widths}

    def get(self, name):
        return self.values[name]

    def unknown(self, name):
        return False

    def set(self, name, value):
        self.values[name] = value


class CocotbBus:
    """Named ports of a cocotb design handle."""

    def __init__(self, dut, widths):
        self.handles = {}
        self.widths = dict(widths)
        for name, width in widths.items():
            handle = getattr(dut, name)
            length = len(handle) if hasattr(handle, "__len__") else 1
            if length != width:
                raise AssertionError(f"port {name} is {length} bits, the testbench expects {width}")
            self.handles[name] = handle

    def get(self, name):
        """Read a port; unknown bits read as zero (see unknown())."""
        value = self.handles[name].value
        try:
            return int(value)
        except ValueError:
            text = str(value).lower()
            return int("".join("1" if bit == "1" else "0" for bit in text), 2)

    def unknown(self, name):
        value = self.handles[name].value
        text = str(value).lower()
        return any(bit not in "01" for bit in text)

    def set(self, name, value):
        self.handles[name].value = value
