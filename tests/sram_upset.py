"""Backdoor access to the stored codewords of the pool and of the command
store through the SRAM macro models.

Each 72-bit pool word lives in two macros of one iv_sram_wrap instance: bits
63:0 in ``u_data_macro`` and bits 71:64 in ``u_check_macro`` (found directly
under the wrapper or in its macro-size generate block). The project's
macro models keep the array as ``u_core.memory`` (one unpacked element per
word) and a per-bit ``u_core.written`` flag; a bit never written reads as
unknown. Verilator (built with public signals) lets cocotb read and write
single elements of both arrays, so no extra port or packed copy is needed.

Backdoor writes are immediate deposits: they can be read back at once (so
two flips of one word in the same time step accumulate) and the macro's next
clock edge sees them.
"""

from cocotb.handle import Immediate

DATA_BITS = 64
CHECK_BITS = 8
CODE_BITS = DATA_BITS + CHECK_BITS
DATA_MASK = (1 << DATA_BITS) - 1
CHECK_MASK = (1 << CHECK_BITS) - 1


def _macro(wrap, name):
    """The macro instance `name` of the wrapper, directly below it or inside
    one of its generate blocks (the wrapper picks the macro size there)."""
    try:
        return getattr(wrap, name)
    except AttributeError:
        pass
    for child in wrap:
        try:
            return getattr(child, name)
        except (AttributeError, TypeError):
            continue
    raise AttributeError(f"{wrap._path} has no macro instance {name}")


_CORES = {}


def _cores(wrap):
    key = wrap._path
    if key not in _CORES:
        _CORES[key] = (_macro(wrap, "u_data_macro").u_core, _macro(wrap, "u_check_macro").u_core)
    return _CORES[key]


def _element(value):
    """Integer of a handle value, or None when it holds X or Z."""
    if not value.is_resolvable:
        return None
    return value.to_unsigned()


def depth(wrap):
    """Number of words in the pool behind `wrap`."""
    data_core, _ = _cores(wrap)
    return len(data_core.memory)


def is_written(wrap, addr):
    """True when all 72 bits of the word have been written since power-up."""
    data_core, check_core = _cores(wrap)
    data_known = _element(data_core.written[addr].value)
    check_known = _element(check_core.written[addr].value)
    return data_known == DATA_MASK and check_known == CHECK_MASK


def read_word(wrap, addr):
    """Stored 72-bit codeword {check, data} at `addr`, or None if any bit is
    unknown (never written, or X in a four-state simulator)."""
    if not is_written(wrap, addr):
        return None
    data_core, check_core = _cores(wrap)
    data = _element(data_core.memory[addr].value)
    check = _element(check_core.memory[addr].value)
    if data is None or check is None:
        return None
    return (check << DATA_BITS) | data


def write_word(wrap, addr, codeword):
    """Store a 72-bit codeword at `addr`, bypassing the port and the encoder."""
    data_core, check_core = _cores(wrap)
    data_core.memory[addr].value = Immediate(codeword & DATA_MASK)
    check_core.memory[addr].value = Immediate((codeword >> DATA_BITS) & CHECK_MASK)
    data_core.written[addr].value = Immediate(DATA_MASK)
    check_core.written[addr].value = Immediate(CHECK_MASK)


def flip_bit(wrap, addr, bit):
    """Invert stored codeword bit `bit` (0..63 data macro, 64..71 check macro
    bits 0..7) at `addr`, as a single-event upset would. Returns the new word."""
    if not 0 <= bit < CODE_BITS:
        raise ValueError(f"codeword bit {bit} is outside 0..{CODE_BITS - 1}")
    word = read_word(wrap, addr)
    if word is None:
        raise ValueError(f"pool word {addr} holds unknown bits; write it before flipping")
    word ^= 1 << bit
    data_core, check_core = _cores(wrap)
    if bit < DATA_BITS:
        data_core.memory[addr].value = Immediate(word & DATA_MASK)
    else:
        check_core.memory[addr].value = Immediate((word >> DATA_BITS) & CHECK_MASK)
    return word


# ---------------------------------------------------------------------------
# Command store (iv_store_sram_wrap): data bits 63:0 of each row in the
# ``u_data_macro`` model (inside the wrapper's macro-size block), check bits
# 71:64 in the wrapper's own flop array ``check_mem_q`` (no written flags:
# its bits start random, like flops).
# ---------------------------------------------------------------------------
def _store_parts(wrap):
    return _macro(wrap, "u_data_macro").u_core, wrap.check_mem_q


def store_depth(wrap):
    """Number of rows of the command store behind `wrap`."""
    return len(wrap.check_mem_q)


def store_read_word(wrap, row):
    """Stored 72-bit codeword {check, data} of a command store row, or None if
    a data bit was never written or holds X."""
    data_core, check_array = _store_parts(wrap)
    if _element(data_core.written[row].value) != DATA_MASK:
        return None
    data = _element(data_core.memory[row].value)
    check = _element(check_array[row].value)
    if data is None or check is None:
        return None
    return (check << DATA_BITS) | data


def store_flip_bit(wrap, row, bit):
    """Invert codeword bit `bit` (0..63 in the data macro, 64..71 in the check
    flops) of a command store row, as a single-event upset would. Returns the
    new word."""
    if not 0 <= bit < CODE_BITS:
        raise ValueError(f"codeword bit {bit} is outside 0..{CODE_BITS - 1}")
    word = store_read_word(wrap, row)
    if word is None:
        raise ValueError(f"store row {row} holds unknown bits; write it before flipping")
    word ^= 1 << bit
    data_core, check_array = _store_parts(wrap)
    if bit < DATA_BITS:
        data_core.memory[row].value = Immediate(word & DATA_MASK)
    else:
        check_array[row].value = Immediate((word >> DATA_BITS) & CHECK_MASK)
    return word
