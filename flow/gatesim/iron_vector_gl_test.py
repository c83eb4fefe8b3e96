"""Gate-level top-level test of iron_vector on the routed netlist (Icarus),
through the Wishbone port only, expected values from the reference model: a
dot product and an add on two channels, a gather, then a single-bit upset of
a pool word planted through the SRAM macro model's backdoor and read
corrected. It reads no internal net, so it also runs on the RTL."""
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import sram_upset
from model import hsiao
from model import iv_model as ivm

CLOCK_PS = 13334           # 75 MHz
RESPONSE_LIMIT = 64        # cycles any access may wait for its ACK or ERR
RETIRE_LIMIT = 20_000      # cycles a command may take to retire
NREG = 512                 # the netlist's default parameters
CHANNELS = 8


class Bus:
    """Wishbone B4 pipelined master, one request at a time."""

    def __init__(self, dut):
        self.dut = dut

    async def access(self, we, adr, dat=0, sel=0xFF):
        """Present the request after an edge; it is taken at the first edge
        with STALL low in the cycle before it; the response comes after."""
        dut = self.dut
        what = f"{'write' if we else 'read'} @0x{adr:04x}"
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        dut.wb_cyc_i.value = 1
        dut.wb_stb_i.value = 1
        dut.wb_we_i.value = int(we)
        dut.wb_adr_i.value = adr
        dut.wb_dat_i.value = dat
        dut.wb_sel_i.value = sel
        for _ in range(RESPONSE_LIMIT):
            await ReadOnly()
            stalled = int(dut.wb_stall_o.value)
            await RisingEdge(dut.clk_i)
            if not stalled:
                break
        else:
            raise AssertionError(f"{what} stalled {RESPONSE_LIMIT} cycles")
        await Timer(1, unit="ps")
        dut.wb_stb_i.value = 0
        for _ in range(RESPONSE_LIMIT):
            await ReadOnly()
            ack, err = int(dut.wb_ack_o.value), int(dut.wb_err_o.value)
            if ack or err:
                data = int(dut.wb_dat_o.value)
                await Timer(1, unit="ps")
                dut.wb_cyc_i.value = 0
                return ("ack" if ack else "err"), data
            await RisingEdge(dut.clk_i)
        raise AssertionError(f"no response to {what}")

    async def read(self, adr):
        kind, data = await self.access(False, adr)
        assert kind == "ack", f"read @0x{adr:04x}: {kind.upper()}"
        return data

    async def write(self, adr, dat):
        kind, _ = await self.access(True, adr, dat)
        assert kind == "ack", f"write @0x{adr:04x} 0x{dat:x}: {kind.upper()}"


def pool_wrap(dut):
    """The pool's two macros: under dut.u_pool.u_sram in the RTL, top-level
    instances with flattened names in the netlist."""
    try:
        return dut.u_pool.u_sram
    except AttributeError:
        pass
    found = {}
    for child in dut:
        name = child._name
        for part in ("u_data_macro", "u_check_macro"):
            if "u_pool" in name and name.endswith(part):
                found[part] = child
    assert len(found) == 2, f"pool macros not found in the netlist: {sorted(found)}"

    class Wrap:
        _path = "pool macros"
        u_data_macro = found["u_data_macro"]
        u_check_macro = found["u_check_macro"]
    return Wrap


def command(op, vd, vs1, vs2, count, ew16=0, sf=0, scalar=0, tag=0):
    return ivm.encode(opcode=op, vd_head=vd, vs1_head=vs1, vs2_head=vs2, count=count, ew16=ew16,
                      sf=sf, scalar=scalar & 0xFFFF_FFFF, tag=tag)


async def reset(dut):
    for name in ("wb_cyc_i", "wb_stb_i", "wb_we_i", "wb_adr_i", "wb_dat_i", "wb_sel_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await Timer(CLOCK_PS // 3, unit="ps")
    dut.rst_ni.value = 1


async def run(bus, pool, chans_cmds):
    """Push one command per channel, wait for all to retire, check each
    channel's status and every destination word against the model."""
    expected = {}
    for chan, cmd in chans_cmds:
        before = await bus.read(ivm.chan_addr(chan, ivm.RETIRED))
        writes, flags = ivm.execute(cmd, pool)
        expected[chan] = (before + 1, writes, flags)
        await bus.write(ivm.chan_addr(chan, ivm.CMD_LO), cmd & ivm.WORD_MASK)
        await bus.write(ivm.chan_addr(chan, ivm.CMD_HI), cmd >> 64)
    for chan, (retired, writes, flags) in expected.items():
        for _ in range(RETIRE_LIMIT // 16):
            if await bus.read(ivm.chan_addr(chan, ivm.RETIRED)) == retired:
                break
            await Timer(16 * CLOCK_PS, unit="ps")
        else:
            raise AssertionError(f"channel {chan}: command not retired")
        status = await bus.read(ivm.chan_addr(chan, ivm.STATUS))
        assert status & 0x7 == 0 and status >> 4 & 0xF == 0, \
            f"channel {chan}: STATUS 0x{status:x} (expected idle, no error)"
        assert status >> 8 & 0x3 == flags, f"channel {chan}: FLAGS {status >> 8 & 3}, model {flags}"
        for reg, word in writes:
            pool[reg] = word
            got = await bus.read(ivm.pool_addr(reg))
            assert got == word, f"channel {chan}: pool {reg} 0x{got:016x}, model 0x{word:016x}"


@cocotb.test()
async def test_gate_level_top(dut):
    bus = Bus(dut)
    await reset(dut)
    for _ in range(2 * NREG // 16 + 40):
        if await bus.read(ivm.global_addr(ivm.G_INIT_STATUS)) & 1:
            break
        await Timer(16 * CLOCK_PS, unit="ps")
    else:
        raise AssertionError("INIT_STATUS.DONE never read 1 after reset")
    model = ivm.Engine(channels=CHANNELS, nreg=NREG)
    assert await bus.read(ivm.global_addr(ivm.G_ID)) == ivm.ID_VALUE
    assert await bus.read(ivm.global_addr(ivm.G_PARAMS)) == model.params_word()

    # Operands through the pool window: int8 vectors, gather sources and indices.
    pool = [0] * NREG
    for reg in range(40):
        pool[reg] = (reg * 0x0807_0605_0403_0201 + 0x1F2E_3D4C_5B6A_7988) & ivm.WORD_MASK
    pool[48:50] = ivm.pack_elements([5, 0, 9, 63, 64, 2, 17, 1, 30, 8, 3, 12], 16)[:2]
    for reg in range(50):
        await bus.write(ivm.pool_addr(reg), pool[reg])

    await run(bus, pool, [(0, command(ivm.OP_DOT, vd=100, vs1=0, vs2=16, count=8 * 16, tag=1)),
                          (1, command(ivm.OP_ADD, vd=120, vs1=0, vs2=8, count=8 * 8, tag=2))])
    # int16 gather of 8 indices from a 64-element source (index 64 is out of range).
    await run(bus, pool, [(2, command(ivm.OP_GATHER, vd=140, vs1=20, vs2=48, count=8, ew16=1,
                                      scalar=64, tag=3))])

    # One upset in a stored operand: the read returns the written word, the
    # correction is counted and written back.
    wrap = pool_wrap(dut)
    sram_upset.flip_bit(wrap, 5, 37)
    assert await bus.read(ivm.pool_addr(5)) == pool[5], "upset word not corrected"
    assert await bus.read(ivm.global_addr(ivm.G_ECC_CORR)) >= 1, "correction not counted"
    assert await bus.read(ivm.global_addr(ivm.G_ECC_UNCORR)) == 0
    await Timer(64 * CLOCK_PS, unit="ps")
    word = sram_upset.read_word(wrap, 5)
    assert word is not None and hsiao.syndrome(word) == 0, "corrected word not written back"
