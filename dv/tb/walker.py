# Page-table walker model

from dataclasses import dataclass

from .env import Component
from .structs import PTW_REQ, PTW_RSP
from ..model.sv48 import PTE_A, PTE_D, PTE_G, PTE_R, PTE_U, PTE_W, PTE_X


@dataclass
class WalkerConfig:
    delay: tuple = (10, 30)
    request_ready: float = 0.8


class WalkerModel(Component):
    """Answers walk requests from the Sv48 tables after a settable delay."""

    def __init__(self, env, tables, config=None):
        super().__init__(env)
        self.tables = tables
        self.config = config or WalkerConfig()
        self.pending = []
        self.ready = False
        self.walks = []
        self.listeners = []

    def busy(self):
        return bool(self.pending)

    def reset(self):
        self.pending = []

    def drive(self):
        bus = self.bus
        self.ready = not self.env.in_reset and self.rng.random() < self.config.request_ready
        bus.set("ptw_req_ready_i", int(self.ready))
        due = [entry for entry in self.pending if entry[0] <= self.env.cycle]
        if due and not self.env.in_reset:
            entry = min(due, key=lambda item: item[0])
            self.pending.remove(entry)
            bus.set("ptw_rsp_valid_i", 1)
            bus.set("ptw_rsp_i", entry[1])
        else:
            bus.set("ptw_rsp_valid_i", 0)
            bus.set("ptw_rsp_i", 0)

    def sample(self):
        bus = self.bus
        if self.env.in_reset:
            return
        if not (bus.get("ptw_req_valid_o") and self.ready):
            return
        request = PTW_REQ.unpack(bus.get("ptw_req_o"))
        if any(entry[2] == request.id for entry in self.pending):
            self.env.error(f"walk id {request.id} reused while its walk is outstanding")
        leaf = self.tables.walk(request.vpn, request.asid)
        word = PTW_RSP.pack(
            id=request.id,
            ppn=leaf.ppn,
            page_size=leaf.page_size,
            d=int(leaf.flag(PTE_D)),
            a=int(leaf.flag(PTE_A)),
            g=int(leaf.flag(PTE_G)),
            u=int(leaf.flag(PTE_U)),
            x=int(leaf.flag(PTE_X)),
            w=int(leaf.flag(PTE_W)),
            r=int(leaf.flag(PTE_R)),
            page_fault=int(leaf.page_fault),
            access_fault=int(leaf.access_fault),
        )
        due = self.env.cycle + self.rng.randint(*self.config.delay)
        self.pending.append((due, word, request.id))
        self.walks.append((self.env.cycle, request.vpn, request.asid, leaf))
        self.env.progress()
        for listener in self.listeners:
            listener("walk", request, leaf)
