# Register bus driver and reset checker

from collections import deque

from .env import Component
from .structs import REG_REQ, REG_RSP

ID_ADDRESS = 0x000
ID_VALUE = 0x43534C55
COUNTER_BASE = 0x100


class RegisterAccess:
    def __init__(self, address, write=False, wdata=0):
        self.address = address
        self.write = write
        self.wdata = wdata
        self.rdata = None
        self.error = None
        self.done = False
        self.issued = None
        self.answered = None


class RegisterDriver(Component):
    """Sends queued register accesses and matches responses in order."""

    def __init__(self, env):
        super().__init__(env)
        self.queue = deque()
        self.outstanding = deque()
        self.current = None

    def busy(self):
        return bool(self.queue or self.outstanding or self.current)

    def reset(self):
        for access in list(self.outstanding) + ([self.current] if self.current else []):
            access.done = True
            access.error = "reset"
        self.outstanding.clear()
        self.current = None

    def read(self, address):
        access = RegisterAccess(address)
        self.queue.append(access)
        return access

    def write(self, address, value):
        access = RegisterAccess(address, True, value)
        self.queue.append(access)
        return access

    def drive(self):
        bus = self.bus
        if self.env.in_reset:
            bus.set("reg_req_valid_i", int(self.rng.random() < 0.5))
            bus.set("reg_req_i", REG_REQ.pack(addr=0, write=0))
            return
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
        if self.current is None:
            bus.set("reg_req_valid_i", 0)
            bus.set("reg_req_i", 0)
            return
        access = self.current
        bus.set("reg_req_valid_i", 1)
        bus.set("reg_req_i", REG_REQ.pack(addr=access.address, write=int(access.write), wdata=access.wdata))

    def sample(self):
        bus = self.bus
        if self.env.in_reset:
            return
        if bus.get("reg_rsp_valid_o"):
            if not self.outstanding:
                self.env.error("register response with no request outstanding")
            access = self.outstanding.popleft()
            response = REG_RSP.unpack(bus.get("reg_rsp_o"))
            access.rdata = response.rdata
            access.error = bool(response.error)
            access.done = True
            access.answered = self.env.cycle
            if access.answered != access.issued + 1:
                self.env.soft_error(f"register response {access.answered - access.issued} cycles after the request")
            self.env.progress()
        if self.current is not None and bus.get("reg_req_valid_i") and bus.get("reg_req_ready_o"):
            self.current.issued = self.env.cycle
            self.outstanding.append(self.current)
            self.current = None


class ResetChecker(Component):
    """No port may offer or accept a transfer while the block is in reset."""

    READY_OUTPUTS = ("dispatch_ready_o", "issue_ready_o", "l2_rsp_ready_o", "reg_req_ready_o", "sfence_ready_o")
    VALID_OUTPUTS = (
        "load_data_valid_o",
        "redispatch_valid_o",
        "ptw_req_valid_o",
        "l2_req_valid_o",
        "probe_ack_o",
        "link_active_o",
        "reg_rsp_valid_o",
    )

    def __init__(self, env):
        super().__init__(env)
        self.cycles_checked = 0
        self.first_cycle_after = None
        self.was_in_reset = True

    def sample(self):
        bus = self.bus
        if self.env.in_reset:
            self.was_in_reset = True
            self.cycles_checked += 1
            for name in self.READY_OUTPUTS + self.VALID_OUTPUTS:
                if bus.unknown(name) or bus.get(name):
                    self.env.error(f"{name} is {bus.get(name):#x} in reset")
            from .structs import unpack_complete

            loads, others = unpack_complete(bus.get("complete_o"))
            if any(slot.valid for slot in loads + others):
                self.env.error("complete_o valid in reset")
            return
        if self.was_in_reset:
            self.was_in_reset = False
            self.first_cycle_after = self.env.cycle
        # Every ready must have been asserted at least once by the fourth cycle
        if self.env.cycle <= self.first_cycle_after + 3:
            if self.env.cycle == self.first_cycle_after:
                self.ready_seen = {"dispatch_ready_o": 0, "issue_ready_o": 0, "sfence_ready_o": 0}
            for name in self.ready_seen:
                self.ready_seen[name] |= bus.get(name)
            if self.env.cycle == self.first_cycle_after + 3:
                for name, want in (("dispatch_ready_o", 1), ("issue_ready_o", 0xF), ("sfence_ready_o", 1)):
                    if self.ready_seen[name] != want:
                        self.env.soft_error(
                            f"{name} was only {self.ready_seen[name]:#x} by the fourth cycle after reset"
                        )
        for name in self.READY_OUTPUTS + self.VALID_OUTPUTS:
            if bus.unknown(name):
                self.env.error(f"{name} is unknown")
