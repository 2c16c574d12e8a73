# Sv48 page tables and translation

from dataclasses import dataclass

PAGE_4K = 0
PAGE_2M = 1
PAGE_1G = 2
PAGE_BYTES = {PAGE_4K: 1 << 12, PAGE_2M: 1 << 21, PAGE_1G: 1 << 30}
LEAF_LEVEL = {PAGE_4K: 0, PAGE_2M: 1, PAGE_1G: 2}

PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7

PRIV_U = 0
PRIV_S = 1
PRIV_M = 3

CAUSE_LOAD_ACCESS = 5
CAUSE_STORE_ACCESS = 7
CAUSE_LOAD_PAGE = 13
CAUSE_STORE_PAGE = 15

PA_BITS = 56
TABLE_BASE_PPN = 0x7F_0000_000  # page-table pages sit far above test data


@dataclass
class Leaf:
    """Walk result as the walker port reports it."""

    ppn: int = 0
    page_size: int = PAGE_4K
    flags: int = 0
    page_fault: bool = False
    access_fault: bool = False

    def flag(self, bit):
        return bool(self.flags & bit)


@dataclass
class Xlate:
    """Translation control as driven on xlate_i."""

    sv48: bool = False
    asid: int = 0
    priv: int = PRIV_M
    sum: bool = False
    mxr: bool = False


def vpn_of(va):
    return (va >> 12) & ((1 << 36) - 1)


def vpn_index(vpn, level):
    return (vpn >> (9 * level)) & 0x1FF


class PageTables:
    """Real Sv48 radix tables, one root per ASID, walked as hardware would."""

    def __init__(self):
        self.ptes = {}
        self.roots = {}
        self.next_ppn = TABLE_BASE_PPN
        self.bad_tables = set()
        self.globals = []

    def _new_table(self):
        ppn = self.next_ppn
        self.next_ppn += 1
        return ppn

    def root(self, asid):
        if asid not in self.roots:
            self.roots[asid] = self._new_table()
            for args in self.globals:
                self._install(asid, *args)
        return self.roots[asid]

    def _install(self, asid, va, pa, page_size, flags):
        vpn = vpn_of(va)
        table = self.root(asid)
        for level in (3, 2, 1, 0):
            address = (table << 12) + 8 * vpn_index(vpn, level)
            if level == LEAF_LEVEL[page_size]:
                self.ptes[address] = ((pa >> 12) << 10) | flags | PTE_V
                return
            pte = self.ptes.get(address, 0)
            if not pte & PTE_V:
                child = self._new_table()
                self.ptes[address] = (child << 10) | PTE_V
                table = child
            else:
                assert not pte & (PTE_R | PTE_W | PTE_X), "mapping under a leaf"
                table = pte >> 10

    def map(self, asid, va, pa, page_size=PAGE_4K, flags=PTE_R | PTE_W | PTE_A | PTE_D):
        """Map one page, va and pa aligned to the page size."""
        size = PAGE_BYTES[page_size]
        assert va % size == 0 and pa % size == 0
        if flags & PTE_G:
            self.globals.append((va, pa, page_size, flags))
            for each in list(self.roots):
                self._install(each, va, pa, page_size, flags)
            return
        self._install(asid, va, pa, page_size, flags)

    def set_raw(self, asid, va, level, pte):
        """Overwrite the PTE that a walk of va reads at level (for fault injection)."""
        vpn = vpn_of(va)
        table = self.root(asid)
        for current in (3, 2, 1, 0):
            address = (table << 12) + 8 * vpn_index(vpn, current)
            if current == level:
                self.ptes[address] = pte
                return
            table = self.ptes[address] >> 10

    def poison(self, asid, va, level):
        """Make the walk of va take an access fault when it reads level."""
        vpn = vpn_of(va)
        table = self.root(asid)
        for current in (3, 2, 1, 0):
            address = (table << 12) + 8 * vpn_index(vpn, current)
            if current == level:
                self.bad_tables.add(address)
                return
            table = self.ptes[address] >> 10

    def walk(self, vpn, asid):
        """Walk the tables for vpn, returning the leaf or the fault."""
        table = self.root(asid)
        for level in (3, 2, 1, 0):
            address = (table << 12) + 8 * vpn_index(vpn, level)
            if address in self.bad_tables:
                return Leaf(access_fault=True)
            pte = self.ptes.get(address, 0)
            if not pte & PTE_V or (pte & PTE_W and not pte & PTE_R):
                return Leaf(page_fault=True)
            ppn = pte >> 10
            if pte & (PTE_R | PTE_X):
                if level == 3:
                    return Leaf(page_fault=True)
                if ppn & ((1 << (9 * level)) - 1):
                    return Leaf(page_fault=True)
                page_size = {0: PAGE_4K, 1: PAGE_2M, 2: PAGE_1G}[level]
                return Leaf(ppn=ppn & ((1 << 44) - 1), page_size=page_size, flags=pte & 0xFF)
            table = ppn
        return Leaf(page_fault=True)


def translate(tables, xlate, va, is_store):
    """Translate one byte address; return (pa, None) or (None, cause)."""
    access_cause = CAUSE_STORE_ACCESS if is_store else CAUSE_LOAD_ACCESS
    page_cause = CAUSE_STORE_PAGE if is_store else CAUSE_LOAD_PAGE
    va &= (1 << 64) - 1
    if not xlate.sv48 or xlate.priv == PRIV_M:
        if va >> PA_BITS:
            return None, access_cause
        return va, None

    top = va >> 47
    if top not in (0, (1 << 17) - 1):
        return None, page_cause

    leaf = tables.walk(vpn_of(va), xlate.asid)
    if leaf.access_fault:
        return None, access_cause
    if leaf.page_fault:
        return None, page_cause

    if is_store:
        allowed = leaf.flag(PTE_W)
    else:
        allowed = leaf.flag(PTE_R) or (xlate.mxr and leaf.flag(PTE_X))
    if xlate.priv == PRIV_U and not leaf.flag(PTE_U):
        allowed = False
    if xlate.priv == PRIV_S and leaf.flag(PTE_U) and not xlate.sum:
        allowed = False
    if not leaf.flag(PTE_A) or (is_store and not leaf.flag(PTE_D)):
        allowed = False
    if not allowed:
        return None, page_cause

    size = PAGE_BYTES[leaf.page_size]
    pa = (leaf.ppn << 12) & ~(size - 1) | (va & (size - 1))
    return pa & ((1 << PA_BITS) - 1), None
