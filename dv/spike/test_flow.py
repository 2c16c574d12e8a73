# Commit-log conversion on the project's programs

import pytest

from ..model.memory import Memory
from ..model.refmodel import ReferenceModel
from . import flow, generate
from .decode import DecodeError, decode

PROGRAMS = flow.program_names()


@pytest.fixture(scope="module")
def converted():
    """Build, run and convert every program once, shared by parallel workers."""
    streams = {}
    for name in PROGRAMS:
        print(f"converting {name}")
        streams[name] = flow.load_stream(name)
    return streams


def model_of(stream):
    """The reference model loaded with the program's initial image."""
    memory = Memory()
    for address, value in stream.image_bytes():
        memory.write_byte(address, value)
    model = ReferenceModel(memory)
    return model, model.run(stream.ops)


def overlaps(first, second):
    return first.va < second.va + second.size and second.va < first.va + first.size


def test_program_count():
    assert 6 <= len(PROGRAMS) <= 10, PROGRAMS


@pytest.mark.parametrize("name", PROGRAMS)
def test_model_matches_spike(converted, name):
    stream = converted[name]
    print(f"{name}: {stream.loads} loads, {stream.stores} stores, {stream.instructions} instructions")
    assert stream.loads > 50 and stream.stores > 20

    # Loads return Spike's values and memory ends as Spike left it
    model, outcomes = model_of(stream)
    for index, (op, outcome) in enumerate(zip(stream.ops, outcomes)):
        assert not outcome.faults, f"{name} op {index} faults in the model"
        if stream.values[index] is not None:
            assert outcome.value == stream.values[index], (
                f"{name} op {index} ({stream.names[index]} at {op.va:#x}): model {outcome.value:#x}, "
                f"Spike {stream.values[index]:#x}"
            )
    mismatches = [
        (address, value) for address, value in stream.final_bytes() if model.memory.read_byte(address) != value
    ]
    assert not mismatches, f"{name}: final memory differs at {len(mismatches)} bytes, first {mismatches[:4]}"

    # Every accessed byte lies in the image pages
    for op in stream.ops:
        if op.is_fence:
            continue
        for offset in range(op.size):
            assert (op.va + offset) & ~(flow.PAGE - 1) in stream.image


def test_all_widths_and_signs(converted):
    names = set()
    for stream in converted.values():
        names.update(stream.names)
    for required in ("lb", "lbu", "lh", "lhu", "lw", "lwu", "ld", "sb", "sh", "sw", "sd"):
        assert required in names, f"no {required} in any program"
    assert any(name.startswith("c.") for name in names), "no compressed memory instruction"


def test_crossing_accesses(converted):
    stream = converted["misaligned"]
    for kind in (False, True):
        ops = [op for op in stream.ops if op.is_store == kind]
        counts = generate.crossings(ops)
        label = "stores" if kind else "loads"
        print(f"misaligned {label}: {counts}")
        assert all(count > 0 for count in counts.values()), f"{label}: {counts}"
    assert any(op.va % op.size for op in stream.ops), "no misaligned access"


def test_forwarding_distances(converted):
    stream = converted["forward"]
    distances = set(d for d in generate.reuse_distances(stream.ops) if d is not None)
    print(f"forward: reuse distances in operations {sorted(distances)[:30]}")
    assert set(range(1, 25)) <= distances

    # Loads built from two stores and memory bytes
    built = 0
    for index, op in enumerate(stream.ops):
        if op.is_store or op.size != 8:
            continue
        window = [older for older in stream.ops[max(0, index - 32) : index] if older.is_store and overlaps(older, op)]
        covered = sum(min(s.va + s.size, op.va + 8) - max(s.va, op.va) for s in window)
        if len(window) >= 2 and covered < 8:
            built += 1
    assert built >= 24, built


def test_converter_rejects_bad_logs(converted, tmp_path):
    stream_dir = flow.BUILD / "sizes"
    elf = stream_dir / "sizes.elf"
    lines = (stream_dir / "commits.log").read_text().splitlines()
    load_index = next(
        i for i, line in enumerate(lines) if line.split()[3].startswith("0x0000000080") and line.count("0x") == 4
    )

    cases = {
        "unparsed": lines[:5] + ["warning: something else"] + lines[5:],
        "truncated": lines[: load_index + 1],
        "wrong value": lines[:load_index] + [flip_value(lines[load_index])] + lines[load_index + 1 :],
        "AMO with one access": lines[:load_index] + [amo_line(lines[load_index])] + lines[load_index + 1 :],
    }
    for label, text in cases.items():
        path = tmp_path / f"{label.replace(' ', '_')}.log"
        path.write_text("\n".join(text) + "\n")
        with pytest.raises(flow.FlowError):
            flow.convert("sizes", path, elf)
        print(f"rejected the {label} log")


def flip_value(line):
    head, tail = line.rsplit(" mem ", 1)
    name, value = head.rsplit(None, 1)
    return f"{name} {int(value, 16) ^ 1:#018x} mem {tail}"


def amo_line(line):
    start = line.index("(0x")
    return line[:start] + "(0x0062b2af)" + line[start + 12 :]


def test_spike_timeout_and_exit_code(tmp_path):
    source = tmp_path / "spin.S"
    source.write_text("  .text\n  .globl main\nmain:\n1:\n  j 1b\n")
    with pytest.raises(flow.FlowError, match="did not finish"):
        flow.make_stream("spin", tmp_path / "spin", source, timeout=5)
    source = tmp_path / "fails.S"
    source.write_text("  .text\n  .globl main\nmain:\n  li a0, 3\n  ret\n")
    with pytest.raises(flow.FlowError, match="code 3"):
        flow.make_stream("fails", tmp_path / "fails", source)


def test_decoder():
    assert decode(0x0002B383).name == "ld"
    assert decode(0x00128383).name == "lb"
    assert decode(0x0032AE03).name == "lw"
    assert decode(0x0062B023).name == "sd"
    assert decode(0x006293A3).name == "sh"
    assert decode(0x4305) is None
    assert decode(0x6398).name == "c.ld"
    assert decode(0xE398).name == "c.sd"
    assert decode(0x00000013) is None
    assert decode(0x0062B2AF).name == "amoadd.d"
    assert decode(0x0FF0000F).op_kind == "fence" and decode(0x0FF0000F).pred == 0xF
    assert decode(0x8330000F).op_kind == "fence.tso"
    lr = decode(0x140022AF)
    assert lr.name == "lr.w" and lr.aq and not lr.rl
    swap = decode(0x0E62B2AF)
    assert swap.name == "amoswap.d" and swap.amo_op == 0 and swap.aq and swap.rl
    assert decode(0xE062A2AF).name == "amomaxu.w" and decode(0xE062A2AF).amo_op == 8
    for word in (0x0000100F, 0x000002AF, 0x2800A2AF):
        with pytest.raises(DecodeError):
            decode(word)


@pytest.mark.parametrize("seed", generate.SEEDS)
def test_generated_streams(seed):
    ops = generate.reuse_stream(seed)
    assert ops == generate.reuse_stream(seed)
    loads = [op for op in ops if not op.is_store]
    distances = generate.reuse_distances(ops)
    near = sum(1 for d in distances if d is not None and d <= generate.REUSE_LIMIT)
    counts = generate.crossings(ops)
    lines = {op.va // generate.LINE for op in ops}
    print(f"seed {seed}: {len(loads)} loads, {near} reuse a store within 24, crossings {counts}, {len(lines)} lines")
    assert near >= 0.5 * len(loads)
    assert counts["granule"] > 50 and counts["line"] > 10 and counts["page"] > 2
    assert len(lines) <= 2 * generate.GeneratorConfig().lines


LOAD_NAMES = {(1, False): "lb", (1, True): "lbu", (2, False): "lh", (2, True): "lhu", (4, False): "lw", (4, True): "lwu"}
STORE_NAMES = {1: "sb", 2: "sh", 4: "sw", 8: "sd"}


def assembly_of(ops):
    """A program that performs the generated operations in order."""
    lines = ["  .text", "  .globl main", "main:"]
    for op in ops:
        lines.append(f"  li t0, {op.va:#x}")
        if op.is_store:
            lines.append(f"  li t1, {op.data:#x}")
            lines.append(f"  {STORE_NAMES[op.size]} t1, 0(t0)")
        else:
            name = "ld" if op.size == 8 else LOAD_NAMES[(op.size, op.is_unsigned)]
            lines.append(f"  {name} t1, 0(t0)")
    lines += ["  li a0, 0", "  ret", ""]
    return "\n".join(lines)


def test_generated_stream_in_spike(tmp_path):
    """Spike agrees with the reference model on a generated stream."""
    seed = generate.SEEDS[0]
    ops = generate.reuse_stream(seed)
    source = tmp_path / "generated.S"
    source.write_text(assembly_of(ops))
    stream = flow.make_stream("generated", tmp_path / "generated", source)
    assert [(op.kind, op.va, op.size, op.data) for op in stream.ops] == [(op.kind, op.va, op.size, op.data) for op in ops]
    model, outcomes = model_of(stream)
    for index, op in enumerate(ops):
        if not op.is_store:
            assert outcomes[index].value == stream.values[index], f"op {index}"
    print(f"seed {seed}: {stream.loads} loads agree between Spike and the reference model")
