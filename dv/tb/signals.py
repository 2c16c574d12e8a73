# Signal access for the testbench components

# Weak levels resolve as a strong level does, and any other non-0/1 bit reads as 0
RESOLVE_WEAK = str.maketrans({"L": "0", "H": "1"})
UNKNOWN_AS_ZERO = str.maketrans({bit: "0" for bit in "xXzZuUwWlLhH-"})
DROP_KNOWN = str.maketrans("", "", "01")


class SignalBus:
    """Named ports as plain integers, backed by a dictionary."""

    def __init__(self, widths):
        self.widths = dict(widths)
        self.values = {name: 0 for name in widths}

    def get(self, name):
        return self.values[name]

    def hold(self):
        pass

    def release(self):
        pass

    def unknown(self, name):
        return False

    def set(self, name, value):
        self.values[name] = value


def text_reader(handle):
    """A function that returns the bits of a handle as text, most significant first."""
    raw = getattr(handle, "_handle", None)
    reader = getattr(raw, "get_signal_val_binstr", None)
    if reader is not None:
        return reader
    return lambda: str(handle.value)


class CocotbBus:
    """Named ports of a cocotb design handle.

    Only the testbench drives the inputs, through set(), so a write of the
    value last written is skipped. The clock is driven by a cocotb Clock as
    well and is always written.
    """

    def __init__(self, dut, widths, clock="clk_i"):
        self.handles = {}
        self.readers = {}
        self.written = {}
        self.held = None
        self.clock = clock
        self.widths = dict(widths)
        for name, width in widths.items():
            handle = getattr(dut, name)
            length = len(handle) if hasattr(handle, "__len__") else 1
            if length != width:
                raise AssertionError(f"port {name} is {length} bits, the testbench expects {width}")
            self.handles[name] = handle
            self.readers[name] = text_reader(handle)

    def hold(self):
        """Keep each value read until release().

        Only for one callback of the simulator, in which no port changes
        because writes take effect after the callback returns.
        """
        self.held = {}

    def release(self):
        self.held = None

    def get(self, name):
        """Read a port; unknown bits read as zero (see unknown())."""
        held = self.held
        if held is not None:
            value = held.get(name)
            if value is not None:
                return value
        text = self.readers[name]()
        try:
            value = int(text, 2)
        except ValueError:
            try:
                value = int(text.translate(RESOLVE_WEAK), 2)
            except ValueError:
                value = int(text.translate(UNKNOWN_AS_ZERO), 2)
        if held is not None:
            held[name] = value
        return value

    def unknown(self, name):
        return bool(self.readers[name]().translate(DROP_KNOWN))

    def set(self, name, value):
        if name != self.clock and self.written.get(name) == value:
            return
        self.handles[name].value = value
        self.written[name] = value
