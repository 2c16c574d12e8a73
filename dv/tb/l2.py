# Private L2 model

from collections import deque
from dataclasses import dataclass

from .env import Component
from .structs import (
    L2_AMO,
    L2_AMO_RESP,
    L2_FILL,
    L2_PROBE,
    L2_READ,
    L2_REQ,
    L2_RSP,
    L2_WRITE,
    L2_WRITE_ACK,
    LINE_BYTES,
    bytes_to_int,
    int_to_bytes,
)

OP_NAMES = {L2_FILL: "FILL", L2_WRITE_ACK: "WRITE_ACK", L2_AMO_RESP: "AMO_RESP", L2_PROBE: "PROBE"}


@dataclass
class L2Config:
    latency: int = 20
    fill_jitter: int = 0
    request_ready: float = 0.9
    stall_start: float = 0.0
    stall_length: tuple = (20, 80)
    fill_error_rate: float = 0.0
    ack_error_rate: float = 0.0
    link_delay: tuple = (2, 8)
    link_notice_delay: int = 0
    alias_probe_waits_for_ack: bool = False
    # Let a remote write's PROBE of the recorded alias also stand for the PROBE
    # that a FILL under another alias needs, when no FILL of the line is due
    # before it. A READ is then answered with that PROBE, its FILL and the PROBE
    # after the FILL.
    remote_probe_takes_alias: bool = False


@dataclass
class Response:
    op: int
    line: int
    alias: int = 0
    mshr_id: int = 0
    data: bytes = bytes(LINE_BYTES)
    error: bool = False
    ready_cycle: int = 0
    order: int = 0
    blocked: bool = False
    probe_after: bool = False
    on_sent: object = None
    on_ack: object = None

    def word(self):
        return L2_RSP.pack(
            op=self.op,
            mshr_id=self.mshr_id,
            line=self.line,
            alias_bits=self.alias,
            data=bytes_to_int(self.data),
            error=int(self.error),
        )


@dataclass
class RemoteStep:
    kind: str
    pa: int
    size: int
    value: int = 0
    name: str = ""


class RemoteThread:
    """Another hart's program of reads and writes, performed in order at the L2.

    A write is performed when its probe is acknowledged and a read when the
    L2 takes it, so each thread sees sequential consistency. Steps start
    after a random gap from the end of the previous one.
    """

    def __init__(self, steps, start, gap=(0, 8), on_done=None):
        self.steps = list(steps)
        self.start = start
        self.gap = gap
        self.on_done = on_done
        self.position = 0
        self.ready_cycle = start
        self.waiting = False
        self.values = {}
        self.performed = []

    @property
    def done(self):
        return self.position == len(self.steps)


@dataclass
class RemoteWrite:
    line: int
    values: dict
    on_done: object = None
    started: int | None = None
    acks_owed: int = 0


class L2Model(Component):
    """Performs requests at acceptance, answers after the latency, and probes.

    Requests to one line are performed in acceptance order and the LSU's
    writes are acknowledged in that order. Another agent's write is preceded
    by a probe and performed at its ack. A fill that carries data from
    before such a write is followed by a probe, and a fill under a new alias
    waits until the old alias has been probed.
    """

    def __init__(self, env, memory, config=None, scoreboard=None):
        super().__init__(env)
        self.memory = memory
        self.config = config or L2Config()
        self.scoreboard = scoreboard
        self.l1 = {}
        self.responses = []
        self.presenting = None
        self.probes_out = deque()
        self.unsent_fills = {}
        self.remote_active = {}
        self.remote_queue = {}
        self.order = 0
        self.link_ready = False
        self.link_timer = None
        self.link_seen_inactive = False
        self.stall_until = 0
        self.request_ready = False
        self.listeners = []
        self.fill_error_lines = set()
        self.amo_error_lines = set()
        self.amos_out = set()
        self.ack_error_next = 0
        self.write_log = []
        self.threads = []
        self.hold_requests = False
        self.hold_response = None
        self.link_low_cycles = 0
        self.stats = {
            "reads": 0,
            "writes": 0,
            "write_acks": 0,
            "amos": 0,
            "fills": 0,
            "fill_errors": 0,
            "ack_errors": 0,
            "probes": 0,
            "alias_probes": 0,
            "fill_then_probes": 0,
            "fills_in_probe_window": 0,
            "remote_writes": 0,
            "remote_reads": 0,
            "link_resets": 0,
            "request_stall_cycles": 0,
        }

    # State
    def busy(self):
        return bool(self.responses or self.presenting or self.probes_out or self.remote_active or self.threads)

    def idle(self):
        return not self.busy()

    def _emit(self, event, *args):
        for listener in self.listeners:
            listener(event, *args)

    def _queue(self, response, delay=0):
        response.ready_cycle = self.env.cycle + delay
        response.order = self.order
        self.order += 1
        if self.hold_response is not None and self.hold_response(response):
            response.blocked = True
        self.responses.append(response)
        return response

    def release_responses(self, predicate=lambda response: True):
        """Let held responses go, in their queue order."""
        for response in self.responses:
            if response.blocked and predicate(response):
                response.blocked = False

    # Remote agents
    def remote_write(self, pa_values, on_done=None):
        """Another agent writes bytes of one line ({pa: value})."""
        lines = {pa // LINE_BYTES for pa in pa_values}
        assert len(lines) == 1, "a remote write covers one line"
        line = lines.pop()
        write = RemoteWrite(line=line, values=dict(pa_values), on_done=on_done)
        if line in self.remote_active:
            self.remote_queue.setdefault(line, deque()).append(write)
        else:
            self._start_remote(write)
        return write

    def _start_remote(self, write):
        self.remote_active[write.line] = write
        write.started = self.env.cycle
        if not self.link_ready:
            self._perform_remote(write)
            return
        alias = self.l1.get(write.line, 0)
        fills = self.unsent_fills.get(write.line, [])
        if self.config.remote_probe_takes_alias and all(fill.ready_cycle > self.env.cycle for fill in fills):
            self.l1.pop(write.line, None)
        write.acks_owed = 1
        self._probe(write.line, alias, on_ack=lambda: self._remote_acked(write))

    def _remote_acked(self, write):
        write.acks_owed -= 1
        if write.acks_owed == 0:
            self._perform_remote(write)

    def _perform_remote(self, write):
        for pa, value in write.values.items():
            self.memory.write_byte(pa, value)
        self.l1.pop(write.line, None)
        for fill in self.unsent_fills.get(write.line, []):
            fill.probe_after = True
        self.stats["remote_writes"] += 1
        self._emit("remote_write", write.line)
        del self.remote_active[write.line]
        if write.on_done:
            write.on_done(write)
        queue = self.remote_queue.get(write.line)
        if queue:
            self._start_remote(queue.popleft())

    def remote_read(self, pa, size):
        """Another agent reads L2 memory, which holds every accepted WRITE."""
        self.stats["remote_reads"] += 1
        self._emit("remote_read", pa // LINE_BYTES)
        return self.memory.read(pa, size)

    def add_thread(self, thread):
        self.threads.append(thread)
        return thread

    def _step_threads(self):
        now = self.env.cycle
        for thread in list(self.threads):
            if thread.waiting or now < thread.ready_cycle:
                continue
            step = thread.steps[thread.position]
            if step.kind == "R":
                thread.values[step.name] = self.remote_read(step.pa, step.size)
                thread.performed.append((now, step))
                self._advance(thread)
            else:
                thread.waiting = True
                values = {step.pa + index: (step.value >> (8 * index)) & 0xFF for index in range(step.size)}

                def written(write, thread=thread, step=step):
                    thread.performed.append((self.env.cycle, step))
                    thread.waiting = False
                    self._advance(thread)

                self.remote_write(values, on_done=written)

    def _advance(self, thread):
        self.env.progress()
        thread.position += 1
        thread.ready_cycle = self.env.cycle + 1 + self.rng.randint(*thread.gap)
        if thread.done:
            self.threads.remove(thread)
            if thread.on_done:
                thread.on_done(thread)

    def _probe(self, line, alias, on_ack=None):
        self.stats["probes"] += 1
        return self._queue(Response(op=L2_PROBE, line=line, alias=alias, on_ack=on_ack))

    # Reset
    def reset(self):
        pass

    def _link_down(self):
        """Drop owed work, take pending probes as acknowledged and L1 as empty."""
        self.stats["link_resets"] += 1
        self._emit("link_down")
        pending = list(self.probes_out) + [r for r in self.responses if r.op == L2_PROBE]
        if self.presenting is not None and self.presenting.op == L2_PROBE:
            pending.append(self.presenting)
        self.responses = []
        self.presenting = None
        self.probes_out.clear()
        self.unsent_fills = {}
        self.amos_out = set()
        self.l1 = {}
        for probe in pending:
            if probe.on_ack:
                probe.on_ack()

    # Drive
    def drive(self):
        bus = self.bus
        config = self.config

        # link
        if self.link_timer is not None and self.env.cycle >= self.link_timer:
            self.link_ready = True
            self.link_timer = None
        bus.set("link_ready_i", int(self.link_ready))

        # other harts
        if self.threads and self.link_ready:
            self._step_threads()

        # request channel
        ready = False
        if self.link_ready and not self.hold_requests:
            if self.env.cycle < self.stall_until:
                self.stats["request_stall_cycles"] += 1
            elif config.stall_start and self.rng.random() < config.stall_start:
                self.stall_until = self.env.cycle + self.rng.randint(*config.stall_length)
            else:
                ready = self.rng.random() < config.request_ready
        self.request_ready = ready
        bus.set("l2_req_ready_i", int(ready))

        # response channel
        if self.presenting is None and self.link_ready:
            self.presenting = self._next_response()
        if self.presenting is not None:
            bus.set("l2_rsp_valid_i", 1)
            bus.set("l2_rsp_i", self.presenting.word())
        else:
            bus.set("l2_rsp_valid_i", 0)
            bus.set("l2_rsp_i", 0)

    def _next_response(self):
        best = None
        now = self.env.cycle
        for response in self.responses:
            if response.blocked or response.ready_cycle > now:
                continue
            if best is None or (response.ready_cycle, response.order) < (best.ready_cycle, best.order):
                best = response
        if best is None:
            return None
        if best.op == L2_FILL:
            recorded = self.l1.get(best.line)
            if recorded is not None and recorded != best.alias:
                self.stats["alias_probes"] += 1
                self._emit("alias_probe", best.line, recorded, best.alias)
                self.l1.pop(best.line, None)
                if self.config.alias_probe_waits_for_ack:
                    best.blocked = True

                    def release(fill=best):
                        fill.blocked = False

                    probe = self._probe(best.line, recorded, on_ack=release)
                else:
                    probe = self._probe(best.line, recorded)
                    best.ready_cycle = now
                    best.order = -1
                self.responses.remove(probe)
                return probe
        self.responses.remove(best)
        return best

    # Sample
    def sample(self):
        bus = self.bus
        if not bus.get("link_active_o"):
            if self.presenting is not None and bus.get("l2_rsp_ready_o"):
                self.env.error(f"{OP_NAMES[self.presenting.op]} accepted while link_active_o is low")
            if bus.get("l2_req_valid_o"):
                self.env.error("l2 request while link_active_o is low")
            if bus.get("probe_ack_o"):
                self.env.error("probe ack while link_active_o is low")

            # Model an L2 that notices a reset only some cycles after it
            self.link_low_cycles += 1
            if self.link_low_cycles <= self.config.link_notice_delay:
                return
            if not self.link_seen_inactive:
                self.link_seen_inactive = True
                self._link_down()
            self.link_ready = False
            self.link_timer = None
            return
        self.link_low_cycles = 0
        if self.link_seen_inactive:
            self.link_seen_inactive = False
            if self.bus.get("link_ready_i"):
                self.env.error("link_active_o rose while link_ready_i was still high")
            self.link_timer = self.env.cycle + self.rng.randint(*self.config.link_delay)
            self._emit("link_active")

        if bus.get("l2_req_valid_o") and not self.link_ready:
            self.env.error("l2 request before link_ready_i")

        if bus.get("l2_req_valid_o") and self.request_ready:
            self._accept(L2_REQ.unpack(bus.get("l2_req_o")))

        if self.presenting is not None and bus.get("l2_rsp_ready_o"):
            self._sent(self.presenting)
            self.presenting = None

        if bus.get("probe_ack_o"):
            if not self.probes_out:
                self.env.error("probe ack with no probe outstanding")
            probe = self.probes_out.popleft()
            self._emit("probe_ack", probe.line, probe.alias)
            if probe.on_ack:
                probe.on_ack()

    def _accept(self, request):
        self.env.progress()
        if request.op == L2_READ:
            self.stats["reads"] += 1
            if request.line in self.amos_out:
                self.env.error(f"READ of line {request.line:#x} while its AMO waits for AMO_RESP")
            data = self.memory.read_line(request.line)
            error = request.line in self.fill_error_lines or self.rng.random() < self.config.fill_error_rate
            if error:
                self.stats["fill_errors"] += 1
            delay = self.config.latency + (self.rng.randint(0, self.config.fill_jitter) if self.config.fill_jitter else 0)
            fill = Response(
                op=L2_FILL, line=request.line, alias=request.alias_bits, mshr_id=request.mshr_id, data=data, error=error
            )
            self._queue(fill, delay)
            self.unsent_fills.setdefault(request.line, []).append(fill)
            self._emit("read", request.line, request.alias_bits, request.mshr_id)
        elif request.op == L2_WRITE:
            if self.amos_out:
                self.env.error(f"WRITE of line {request.line:#x} while an AMO waits for AMO_RESP")
            self.stats["writes"] += 1
            data = int_to_bytes(request.data)
            if self.scoreboard is not None:
                self.scoreboard.check_write(request.line, data, request.mask)
            self.memory.write_masked(request.line, data, request.mask)
            self.write_log.append((self.env.cycle, request.line, request.mask, data))
            error = False
            if self.ack_error_next > 0 or self.rng.random() < self.config.ack_error_rate:
                error = True
                self.ack_error_next = max(0, self.ack_error_next - 1)
                self.stats["ack_errors"] += 1
            self._queue(Response(op=L2_WRITE_ACK, line=request.line, error=error), self.config.latency)
            self._emit("write", request.line, request.mask)
        elif request.op == L2_AMO:
            self.stats["amos"] += 1
            if self.amos_out:
                self.env.error(f"AMO to line {request.line:#x} while another AMO waits for AMO_RESP")
            if self.unsent_fills.get(request.line):
                self.env.error(f"AMO to line {request.line:#x} while a READ of the line waits for its FILL")
            acked_now = self.presenting is not None and self.presenting.op == L2_WRITE_ACK and self.bus.get("l2_rsp_ready_o")
            if self.stats["write_acks"] + int(bool(acked_now)) < self.stats["writes"]:
                self.env.error(f"AMO to line {request.line:#x} while a WRITE waits for its WRITE_ACK")
            self.amos_out.add(request.line)
            error = request.line in self.amo_error_lines
            old = self._perform_amo(request, error)

            # Return the old value at the word's offset in the line, and drop the L1 record
            data = bytearray(LINE_BYTES)
            size = 1 << request.amo_size
            data[request.amo_offset : request.amo_offset + size] = old.to_bytes(size, "little")
            self.l1.pop(request.line, None)
            self._queue(Response(op=L2_AMO_RESP, line=request.line, data=bytes(data), error=error), self.config.latency)
            self._emit("amo", request.line, request.amo_offset, request.amo_op)
        else:
            self.env.error(f"l2 request with unknown op {request.op}")

    def _perform_amo(self, request, error=False):
        size = 1 << request.amo_size
        address = request.line * LINE_BYTES + request.amo_offset
        if request.amo_size not in (2, 3) or address % size:
            self.env.error(f"AMO with size code {request.amo_size} at offset {request.amo_offset} of line {request.line:#x}")
        old = self.memory.read(address, size)
        if error:
            return old
        bits = 8 * size
        mask = (1 << bits) - 1
        operand = request.amo_operand & mask

        def signed(value):
            return value - (1 << bits) if value >> (bits - 1) else value

        results = {
            0: operand,
            1: (old + operand) & mask,
            2: old ^ operand,
            3: old & operand,
            4: old | operand,
            5: old if signed(old) < signed(operand) else operand,
            6: old if signed(old) > signed(operand) else operand,
            7: min(old, operand),
            8: max(old, operand),
        }
        self.memory.write(address, size, results.get(request.amo_op, old))
        return old

    def _sent(self, response):
        self.env.progress()
        if response.op == L2_FILL:
            self.stats["fills"] += 1
            unsent = self.unsent_fills.get(response.line, [])
            if response in unsent:
                unsent.remove(response)
            if not response.error:
                self.l1[response.line] = response.alias
            pending = self.remote_active.get(response.line)
            if pending is not None and pending.acks_owed > 0:
                # The fill left before the remote write was performed, so its data is stale
                self.stats["fills_in_probe_window"] += 1
                self.stats["fill_then_probes"] += 1
                pending.acks_owed += 1
                self._probe(response.line, response.alias, on_ack=lambda write=pending: self._remote_acked(write))
            elif response.probe_after:
                self.stats["fill_then_probes"] += 1
                self._probe(response.line, response.alias)
            self._emit("fill", response.line, response.alias, response.error)
        elif response.op == L2_WRITE_ACK:
            self.stats["write_acks"] += 1
            self._emit("write_ack", response.line, response.error)
        elif response.op == L2_AMO_RESP:
            self.amos_out.discard(response.line)
        elif response.op == L2_PROBE:
            self.probes_out.append(response)
            self._emit("probe", response.line, response.alias)
        if response.on_sent:
            response.on_sent(response)
