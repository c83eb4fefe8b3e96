"""Upsets in the state of iron_vector: TMR register copies, the command
FIFO's head register and command store rows, written through cocotb's public
access between two clock edges, as a particle strike would."""

from cocotb.handle import HierarchyArrayObject, HierarchyObject, Immediate

import sram_upset
from model import hsiao

COPIES = ("copy_a_q", "copy_b_q", "copy_c_q")
# Subtrees without TMR state that hold large arrays (the SRAM macro models):
# walking them only costs time.
SKIP_SCOPES = ("u_pool",)


def _is_tmr(scope):
    try:
        scope.copy_a_q
        scope.copy_b_q
        scope.copy_c_q
        scope.mismatch_o
    except AttributeError:
        return False
    return True


def find_tmr_registers(dut):
    """Every iv_tmr_reg instance below `dut`, found by walking the hierarchy once."""
    found = []

    def walk(scope):
        for child in scope:
            if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                continue
            if child._name in SKIP_SCOPES:
                continue
            if isinstance(child, HierarchyObject) and _is_tmr(child):
                found.append(TmrRegister(child))
                continue
            walk(child)

    walk(dut)
    return found


class TmrRegister:
    """One triplicated register: its three copies, vote and mismatch flag."""

    def __init__(self, handle):
        self.handle = handle
        self.path = handle._path
        self.width = len(handle.copy_a_q)
        self.flips = 0

    @property
    def unit(self):
        """Instance name of the design unit holding the register."""
        parts = self.path.split(".")
        return parts[1].split("[")[0] if len(parts) > 2 else parts[-1]

    def copy(self, index):
        return getattr(self.handle, COPIES[index]).value.to_unsigned()

    def copies(self):
        return tuple(self.copy(index) for index in range(3))

    def voted(self):
        return self.handle.q_o.value.to_unsigned()

    def mismatch(self):
        return int(self.handle.mismatch_o.value)

    def flip(self, copies, bit):
        """Invert `bit` in each copy index of `copies`; returns the copies' new values."""
        if not 0 <= bit < self.width:
            raise ValueError(f"{self.path}: bit {bit} outside its {self.width} bits")
        values = []
        for index in copies:
            signal = getattr(self.handle, COPIES[index])
            value = signal.value.to_unsigned() ^ (1 << bit)
            signal.value = Immediate(value)
            values.append(value)
        self.flips += 1
        return values


class FifoPayload:
    """The stored 72-bit codewords of one channel's command FIFO: the head
    entry is {head_hi_q, head_lo_q} (the head register, named HEAD here); an
    entry behind it is in the shared command store, two rows of its store
    slot (low half first), the slot that many places past the head's; every
    entry is a Hsiao codeword of one 64-bit command half. The head's store
    slot is not read again once the head register holds it."""

    HEAD = "head"

    def __init__(self, dut, chan, depth):
        self.fifo = dut.gen_chan[chan].u_fifo
        self.store = dut.u_cmd_store.u_wrap
        self.chan = chan
        self.depth = depth

    def read_pointer(self):
        """Ring position of the head entry, which is its store slot."""
        return self.fifo.u_rd_ptr_tmr.q_o.value.to_unsigned()

    def level(self):
        return self.fifo.u_level_tmr.q_o.value.to_unsigned()

    def slot_of(self, position):
        """Storage of the entry `position` places behind the head: the head
        register for the head, else its store slot."""
        if position == 0:
            return self.HEAD
        return (self.read_pointer() + position) % self.depth

    def row(self, slot, half):
        """Command store row of one half of a channel's store slot."""
        return (self.chan * self.depth + slot) * 2 + (1 if half == "hi" else 0)

    def _head_signal(self, half):
        return self.fifo.head_hi_q if half == "hi" else self.fifo.head_lo_q

    def codeword(self, slot, half):
        """The stored codeword, or None for a store row never written."""
        if slot == self.HEAD:
            return self._head_signal(half).value.to_unsigned()
        return sram_upset.store_read_word(self.store, self.row(slot, half))

    def flip(self, slot, half, bits):
        """Invert codeword `bits` of one half of `slot` (0..63 data, 64..71 check)."""
        for bit in bits:
            if not 0 <= bit < hsiao.CODE_BITS:
                raise ValueError(f"codeword bit {bit} is outside the 72-bit word")
        if slot == self.HEAD:
            codeword = self.codeword(slot, half)
            for bit in bits:
                codeword ^= 1 << bit
            self._head_signal(half).value = Immediate(codeword)
            return codeword
        codeword = None
        for bit in bits:
            codeword = sram_upset.store_flip_bit(self.store, self.row(slot, half), bit)
        return codeword
