# Build, run in Spike and convert to a dispatch stream

import argparse
import fcntl
import json
import pathlib
import re
import shutil
import subprocess
import sys
from dataclasses import dataclass, field

from ..model.refmodel import AMO, FENCE, FENCE_TSO, LOAD, LR, SC, STORE, MemOp, amo_result, extend
from .decode import DecodeError, decode
from .elf import Elf

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
HERE = pathlib.Path(__file__).resolve().parent
BUILD = ROOT / "build" / "spike"

PAGE = 4096
CC = "riscv64-unknown-elf-gcc"
SPIKE = "spike"

# Spike traps on misaligned accesses unless Zicclsm is in the ISA string
ISA = "rv64gc_zicclsm"
SPIKE_TIMEOUT = 60
CFLAGS = [
    "-march=rv64gc",
    "-mabi=lp64d",
    "-mcmodel=medany",
    "-O2",
    "-static",
    "-nostdlib",
    "-nostartfiles",
    "-ffreestanding",
    "-fno-builtin",
    "-fno-tree-loop-distribute-patterns",
    "-fno-pic",
    "-Wall",
    "-Werror",
]

COMMIT_LINE = re.compile(r"^core\s+(\d+): (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")


class FlowError(RuntimeError):
    pass


@dataclass
class SpikeStream:
    """Loads and stores of one program run, in program order, with Spike's results."""

    name: str
    ops: list
    values: list
    pcs: list
    image: dict
    final: dict
    exit_code: int = 0
    instructions: int = 0
    names: list = field(default_factory=list)
    steps: list = field(default_factory=list)

    @property
    def loads(self):
        return sum(1 for op in self.ops if op.kind == LOAD)

    @property
    def stores(self):
        return sum(1 for op in self.ops if op.kind == STORE)

    def image_bytes(self):
        """Every byte of the initial memory as (address, value)."""
        for page, data in sorted(self.image.items()):
            for offset, value in enumerate(data):
                yield page + offset, value

    def final_bytes(self):
        for page, data in sorted(self.final.items()):
            for offset, value in enumerate(data):
                yield page + offset, value

    def to_json(self):
        return {
            "name": self.name,
            "ops": [[op.kind, op.va, op.size, op.data, int(op.is_unsigned), extra_of(op)] for op in self.ops],
            "values": self.values,
            "pcs": self.pcs,
            "names": self.names,
            "steps": self.steps,
            "image": {f"{page:#x}": bytes(data).hex() for page, data in self.image.items()},
            "final": {f"{page:#x}": bytes(data).hex() for page, data in self.final.items()},
            "exit_code": self.exit_code,
            "instructions": self.instructions,
        }

    @classmethod
    def from_json(cls, record):
        ops = [MemOp(kind, va, size, data, bool(unsigned), **extra) for kind, va, size, data, unsigned, extra in record["ops"]]
        image = {int(page, 16): bytearray.fromhex(text) for page, text in record["image"].items()}
        final = {int(page, 16): bytearray.fromhex(text) for page, text in record["final"].items()}
        return cls(
            record["name"],
            ops,
            record["values"],
            record["pcs"],
            image,
            final,
            record["exit_code"],
            record["instructions"],
            record["names"],
            record["steps"],
        )


def extra_of(op):
    """Fields of an atomic or a fence beyond those of a load or store."""
    if op.kind == AMO:
        return {"amo_op": op.amo_op, "aq": op.aq, "rl": op.rl}
    if op.kind in (LR, SC):
        return {"aq": op.aq, "rl": op.rl}
    if op.kind in (FENCE, FENCE_TSO):
        return {"pred": op.pred, "succ": op.succ}
    return {}


def program_names():
    """Every program in the cases folder, by stem."""
    names = sorted(p.stem for p in CASES.iterdir() if p.suffix in (".S", ".c"))
    if not names:
        raise FlowError(f"no programs in {CASES}")
    return names


def source_of(name):
    for suffix in (".S", ".c"):
        path = CASES / f"{name}{suffix}"
        if path.exists():
            return path
    raise FlowError(f"no program {name} in {CASES}")


def require_tool(tool):
    if shutil.which(tool) is None:
        raise FlowError(f"{tool} is not on PATH")


def build(name, out=None, source=None):
    """Compile one program with the start-up code and linker script."""
    require_tool(CC)
    out = out or BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    elf = out / f"{name}.elf"
    source = source or source_of(name)
    command = [CC, *CFLAGS, "-T", str(HERE / "link.ld"), str(HERE / "crt0.S"), str(source), "-lgcc", "-o", str(elf)]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0:
        raise FlowError(f"{name}: compile failed\n{run.stderr}")
    return elf


def run_spike(elf, log_path, timeout=SPIKE_TIMEOUT):
    """Run Spike with a commit log; return its exit code."""
    require_tool(SPIKE)
    require_tool("dtc")
    with open(log_path, "w") as log:
        try:
            run = subprocess.run(
                [SPIKE, "--log-commits", f"--isa={ISA}", str(elf)],
                stdout=subprocess.PIPE,
                stderr=log,
                text=True,
                timeout=timeout,
            )
        except subprocess.TimeoutExpired:
            raise FlowError(f"{elf.name}: Spike did not finish within {timeout} s") from None
    if run.stdout.strip():
        print(run.stdout.strip())
    return run.returncode


def parse_fields(text):
    """Split the tail of a commit line into register writes and the memory access."""
    tokens = text.split()
    writes = []
    accesses = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "mem":
            if index + 1 >= len(tokens):
                raise FlowError(f"memory access without an address: {text!r}")
            address = int(tokens[index + 1], 16)
            value = None
            if index + 2 < len(tokens) and tokens[index + 2].startswith("0x"):
                value = int(tokens[index + 2], 16)
                index += 1
            accesses.append((address, value))
            index += 2
            continue
        if index + 1 >= len(tokens) or not tokens[index + 1].startswith("0x"):
            raise FlowError(f"unparsed commit fields: {text!r}")
        writes.append((token, int(tokens[index + 1], 16)))
        index += 2
    return writes, accesses


class PageMemory:
    """Zero-filled pages, as Spike's memory starts."""

    def __init__(self):
        self.pages = {}

    def page(self, address):
        base = address & ~(PAGE - 1)
        if base not in self.pages:
            self.pages[base] = bytearray(PAGE)
        return self.pages[base]

    def read(self, address, size):
        return sum(self.page(address + i)[(address + i) % PAGE] << (8 * i) for i in range(size))

    def write(self, address, size, value):
        for i in range(size):
            self.page(address + i)[(address + i) % PAGE] = (value >> (8 * i)) & 0xFF

    def copy(self):
        other = PageMemory()
        other.pages = {base: bytearray(data) for base, data in self.pages.items()}
        return other


def convert(name, log_path, elf_path, exit_code=0):
    """Turn a commit log into the stream of loads and stores of the program."""
    elf = Elf(elf_path)
    host_page = elf.symbol("tohost") & ~(PAGE - 1)
    if elf.symbol("fromhost") & ~(PAGE - 1) != host_page:
        raise FlowError(f"{name}: tohost and fromhost are not on one page")

    # Load the ELF image into zeroed pages
    initial = PageMemory()
    for segment in elf.segments:
        for offset in range(0, segment.memory_size, PAGE):
            initial.page(segment.address + offset)
        initial.page(segment.address + segment.memory_size - 1)
        for offset, value in enumerate(segment.data):
            initial.write(segment.address + offset, 1, value)
    memory = initial.copy()
    spans = [(s.address, s.address + s.memory_size) for s in elf.segments]

    def in_program(pc):
        return any(low <= pc < high for low, high in spans)

    ops, values, pcs, names, steps = [], [], [], [], []
    registers = [0] * 32
    touched = set()
    instructions = 0
    finished = False
    with open(log_path) as log:
        for number, line in enumerate(log, 1):
            line = line.rstrip("\n")
            if not line.strip():
                continue
            match = COMMIT_LINE.match(line)
            if match is None:
                raise FlowError(f"{name}: log line {number} is not a commit: {line!r}")
            pc = int(match.group(3), 16)
            word = int(match.group(4), 16)
            writes, accesses = parse_fields(match.group(5))
            sources = list(registers)
            for register, logged in writes:
                if re.fullmatch(r"x\d+", register):
                    registers[int(register[1:])] = logged
            try:
                kind = decode(word)
            except DecodeError as error:
                if in_program(pc):
                    raise FlowError(f"{name}: log line {number}: {error}") from None
                kind = None

            # Skip the boot ROM, which only jumps to the entry point
            if not in_program(pc):
                if any(stored is not None for _, stored in accesses):
                    raise FlowError(f"{name}: log line {number}: store from outside the program")
                continue
            instructions += 1
            if kind is None:
                if accesses:
                    raise FlowError(f"{name}: log line {number}: memory access by a non-memory instruction")
                continue
            if kind.op_kind in (FENCE, FENCE_TSO):
                if accesses:
                    raise FlowError(f"{name}: log line {number}: {kind.name} with a memory access")
                ops.append(MemOp(kind.op_kind, 0, 8, pred=kind.pred, succ=kind.succ))
                values.append(0)
                pcs.append(pc)
                names.append(kind.name)
                steps.append(instructions - 1)
                continue
            if kind.op_kind in (LR, SC, AMO):
                op, value, stored = atomic_op(name, number, kind, word, accesses, writes, sources, memory)
                address = op.va
                for offset in range(kind.size):
                    touched.add((address + offset) & ~(PAGE - 1))
                if stored is not None:
                    memory.write(address, kind.size, stored)
                ops.append(op)
                values.append(value)
                pcs.append(pc)
                names.append(kind.name)
                steps.append(instructions - 1)
                continue
            if len(accesses) != 1:
                raise FlowError(f"{name}: log line {number}: {kind.name} with {len(accesses)} memory accesses")
            address, stored = accesses[0]
            if kind.is_store != (stored is not None):
                raise FlowError(f"{name}: log line {number}: {kind.name} logged as the wrong kind of access")

            # Stop at the exit write
            if address & ~(PAGE - 1) == host_page:
                if not kind.is_store:
                    raise FlowError(f"{name}: log line {number}: load from the host page")
                finished = True
                break

            for offset in range(kind.size):
                touched.add((address + offset) & ~(PAGE - 1))
            mask = (1 << (8 * kind.size)) - 1
            if kind.is_store:
                op = MemOp(STORE, address, kind.size, stored & mask)
                values.append(None)
            else:
                op = MemOp(LOAD, address, kind.size, is_unsigned=kind.is_unsigned)
                raw = memory.read(address, kind.size)
                value = extend(raw, kind.size, kind.is_unsigned)
                if writes:
                    register, logged = writes[0]
                    seen = logged & mask if kind.float_register else logged
                    if seen != value:
                        raise FlowError(
                            f"{name}: log line {number}: {kind.name} at {address:#x} wrote {register}={logged:#x}, "
                            f"the tracked memory gives {value:#x}"
                        )
                values.append(value)
            if kind.is_store:
                memory.write(address, kind.size, stored)
            ops.append(op)
            pcs.append(pc)
            names.append(kind.name)
            steps.append(instructions - 1)
    if not finished:
        raise FlowError(f"{name}: the log ends before the program wrote tohost")

    # Initial image: the ELF pages and every page the program touched
    for page in touched:
        initial.page(page)
        memory.page(page)
    initial.pages.pop(host_page, None)
    memory.pages.pop(host_page, None)
    return SpikeStream(name, ops, values, pcs, initial.pages, memory.pages, exit_code, instructions, names, steps)


def atomic_op(name, number, kind, word, accesses, writes, registers, memory):
    """Build an LR, SC or AMO from its log line; return (op, value in rd, stored value or None).

    The operand of an SC or AMO is the value of rs2 tracked from the register
    writes of the log, and the logged store must agree with it.
    """
    where = f"{name}: log line {number}: {kind.name}"
    mask = (1 << (8 * kind.size)) - 1
    operand = registers[(word >> 20) & 31] & mask
    rd = (word >> 7) & 31
    logged = writes[0][1] if writes else None
    reads = [address for address, stored in accesses if stored is None]
    stores = [(address, stored) for address, stored in accesses if stored is not None]
    if kind.op_kind == LR:
        if len(reads) != 1 or stores:
            raise FlowError(f"{where} logged with {len(reads)} reads and {len(stores)} writes")
        address = reads[0]
        value = extend(memory.read(address, kind.size), kind.size, False)
        if rd and logged != value:
            raise FlowError(f"{where} at {address:#x} wrote {logged:#x}, the tracked memory gives {value:#x}")
        return MemOp(LR, address, kind.size, aq=kind.aq, rl=kind.rl), value, None
    if kind.op_kind == SC:
        value = logged if rd else (0 if stores else 1)
        if reads or len(stores) > 1 or (value == 0) != bool(stores):
            raise FlowError(f"{where} returned {value} with {len(stores)} writes")
        if not stores:
            address = registers[(word >> 15) & 31]
            return MemOp(SC, address, kind.size, operand, aq=kind.aq, rl=kind.rl), 1, None
        address, stored = stores[0]
        if stored & mask != operand:
            raise FlowError(f"{where} stored {stored:#x}, rs2 holds {operand:#x}")
        return MemOp(SC, address, kind.size, operand, aq=kind.aq, rl=kind.rl), 0, stored & mask
    if len(reads) != 1 or len(stores) != 1 or reads[0] != stores[0][0]:
        raise FlowError(f"{where} logged without one read and one write of the same word")
    address, stored = stores[0]
    old = memory.read(address, kind.size)
    value = extend(old, kind.size, False)
    if rd and logged != value:
        raise FlowError(f"{where} at {address:#x} wrote {logged:#x}, the tracked memory gives {value:#x}")
    if amo_result(kind.amo_op, old, operand, kind.size) != stored & mask:
        raise FlowError(f"{where} stored {stored:#x}, which rs2 {operand:#x} and the old value {old:#x} do not give")
    return MemOp(AMO, address, kind.size, operand, amo_op=kind.amo_op, aq=kind.aq, rl=kind.rl), value, stored & mask


def make_stream(name, out=None, source=None, timeout=SPIKE_TIMEOUT):
    """Build, run and convert one program; Spike must exit with code 0."""
    out = out or BUILD / name
    elf = build(name, out, source)
    log_path = out / "commits.log"
    code = run_spike(elf, log_path, timeout)
    if code != 0:
        raise FlowError(f"{name}: Spike exited with code {code}, which the program returned or its trap handler set")
    stream = convert(name, log_path, elf, code)
    # Replace the stream in one step, because parallel tests may be reading it
    partial = out / "stream.json.partial"
    with open(partial, "w") as handle:
        json.dump(stream.to_json(), handle)
    partial.replace(out / "stream.json")
    return stream


def load_stream(name, out=None):
    """Read a converted stream, making it first when it is missing or older than its inputs.

    Parallel tests ask for the same programs, so one caller at a time makes a
    stream and the others then read it.
    """
    out = out or BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    path = out / "stream.json"
    inputs = [source_of(name), HERE / "link.ld", HERE / "crt0.S", pathlib.Path(__file__)]
    with open(out / "stream.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not path.exists() or any(p.stat().st_mtime > path.stat().st_mtime for p in inputs):
            return make_stream(name, out)
        with open(path) as handle:
            return SpikeStream.from_json(json.load(handle))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Build the test programs and convert their Spike commit logs")
    parser.add_argument("names", nargs="*", help="programs to convert (default: all)")
    args = parser.parse_args(argv)
    names = args.names or program_names()
    failed = 0
    for name in names:
        try:
            stream = make_stream(name)
        except FlowError as error:
            print(f"spike: {name}: FAILED: {error}")
            failed += 1
            continue
        print(
            f"spike: {name}: {stream.instructions} instructions, {stream.loads} loads, {stream.stores} stores, "
            f"{len(stream.ops) - stream.loads - stream.stores} atomics and fences, {len(stream.image)} pages"
        )
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
