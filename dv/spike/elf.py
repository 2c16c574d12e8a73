# ELF64 reader for the commit-log flow

import struct
from dataclasses import dataclass

PT_LOAD = 1
SHT_SYMTAB = 2


@dataclass
class Segment:
    address: int
    data: bytes
    memory_size: int


class ElfError(ValueError):
    pass


class Elf:
    """Loadable segments and symbols of a little-endian RV64 executable."""

    def __init__(self, path):
        self.path = path
        with open(path, "rb") as handle:
            self.raw = handle.read()
        raw = self.raw
        if raw[:4] != b"\x7fELF" or raw[4] != 2 or raw[5] != 1:
            raise ElfError(f"{path}: not a little-endian ELF64 file")
        (machine,) = struct.unpack_from("<H", raw, 18)
        if machine != 243:
            raise ElfError(f"{path}: machine {machine} is not RISC-V")
        self.entry, phoff, shoff = struct.unpack_from("<QQQ", raw, 24)
        phentsize, phnum, shentsize, shnum, shstrndx = struct.unpack_from("<HHHHH", raw, 54)
        self.segments = self._segments(phoff, phentsize, phnum)
        self.symbols = self._symbols(shoff, shentsize, shnum)

    def _segments(self, offset, size, count):
        segments = []
        for index in range(count):
            kind, _, file_offset, vaddr, paddr, file_size, memory_size, _ = struct.unpack_from(
                "<IIQQQQQQ", self.raw, offset + index * size
            )
            if kind == PT_LOAD and memory_size:
                data = self.raw[file_offset : file_offset + file_size]
                segments.append(Segment(paddr, data, memory_size))
        return segments

    def _sections(self, offset, size, count):
        sections = []
        for index in range(count):
            fields = struct.unpack_from("<IIQQQQIIQQ", self.raw, offset + index * size)
            sections.append(fields)
        return sections

    def _symbols(self, offset, size, count):
        sections = self._sections(offset, size, count)
        symbols = {}
        for _, kind, _, _, sym_offset, sym_size, link, _, _, entry_size in sections:
            if kind != SHT_SYMTAB:
                continue
            strings = sections[link]
            string_offset = strings[4]
            for position in range(sym_offset, sym_offset + sym_size, entry_size):
                name_offset, info, other, shndx, value, symbol_size = struct.unpack_from("<IBBHQQ", self.raw, position)
                end = self.raw.index(b"\0", string_offset + name_offset)
                name = self.raw[string_offset + name_offset : end].decode()
                if name:
                    symbols[name] = value
        return symbols

    def symbol(self, name):
        if name not in self.symbols:
            raise ElfError(f"{self.path}: no symbol {name}")
        return self.symbols[name]
