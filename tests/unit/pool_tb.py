"""cocotb tests of the pool.

pool_* tests drive iv_pool alone (grants from the testbench): read latency
t+3 and the decode-stage tag in t+2, write then read, correction of single
flips and detection of double flips made in the macro models, the stale
flag, reset with reads in flight.

subsys_* tests run on pool_subsys_bench (zeroize, fix queue, scrubber, port
arbiter, pool): zeroize writes every word with a valid codeword before
init_done and nothing else reaches the port until then, also after a reset
in operation; and the in-place race through the real pool and fix queue.
model_* tests drive one SRAM macro model alone against the datasheet's
operation table. Expected values come from tests/model/hsiao.py, the
scoreboard in pool_bench.py and the operation table, never from the design.
"""
import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import sram_upset
from model import hsiao
from pool_bench import CLOCK_NS, READ_LATENCY, PoolScoreboard, SubsysBench, cycle_watchdog
from pool_types import (CMD_TAG, POOL_GRANT, POOL_REQ, POOL_RSP, SRC_BUS, SRC_CMD, SRC_FIX,
                        SRC_INIT, SRC_SCRUB, SRC_WQ, check_width)

MAX_CYCLES = 40000
READ_SOURCES = (SRC_SCRUB, SRC_BUS, SRC_CMD)


def watchdog():
    return {"timeout_time": MAX_CYCLES * CLOCK_NS, "timeout_unit": "ns"}


class PoolAlone:
    """iv_pool with the testbench as the port arbiter."""

    def __init__(self, dut):
        self.dut = dut
        self.wrap = dut.u_sram
        self.nreg = int(dut.NREG.value)
        self.board = PoolScoreboard(dut._log, self.wrap)
        self.cycle = 0
        check_width(dut.arb_pool_grant_i, POOL_GRANT)
        check_width(dut.pool_rsp_o, POOL_RSP)
        check_width(dut.pool_dp_tag_dec_o, CMD_TAG)

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(cycle_watchdog(dut, MAX_CYCLES))
        dut.arb_pool_grant_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    async def step(self, grant=0):
        """One cycle with `grant` (packed pool_grant_t) on the port."""
        self.dut.arb_pool_grant_i.value = grant
        await ReadOnly()
        rsp = POOL_RSP.unpack(self.dut.pool_rsp_o.value.to_unsigned())
        self.board.check_decode(self.cycle, int(self.dut.pool_dp_valid_dec_o.value),
                                int(self.dut.pool_dp_src_dec_o.value),
                                int(self.dut.pool_dp_tag_dec_o.value))
        self.board.observe(self.cycle, POOL_GRANT.unpack(grant), rsp)
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        return rsp

    async def write(self, addr, word, src=SRC_WQ):
        return await self.step(POOL_GRANT.pack(valid=1, src=src, we=1, addr=addr, wdata=word))

    async def read(self, addr, src=SRC_CMD, tag=0):
        return await self.step(POOL_GRANT.pack(valid=1, src=src, we=0, addr=addr, tag=tag))

    async def flush(self):
        for _ in range(READ_LATENCY + 1):
            await self.step()
        assert self.board.idle()


@cocotb.test(**watchdog())
async def pool_write_read_latency(dut):
    """Every word written through the port lands in the macros; random reads
    and writes back to back and with gaps answer exactly in t+3 with the
    stored word, clean; writes get no response."""
    pool = PoolAlone(dut)
    await pool.start()
    rng = random.Random(31)
    for addr in range(pool.nreg):
        await pool.write(addr, hsiao.encode(rng.getrandbits(64)), src=rng.choice((SRC_WQ, SRC_BUS)))
    await pool.flush()
    pool.board.check_memory(range(pool.nreg))
    edge_addresses = [0, 1, pool.nreg - 2, pool.nreg - 1]
    for step in range(4000):
        roll = rng.random()
        addr = rng.choice(edge_addresses) if rng.random() < 0.1 else rng.randrange(pool.nreg)
        if roll < 0.45:
            await pool.read(addr, src=rng.choice(READ_SOURCES), tag=rng.getrandbits(CMD_TAG.width))
        elif roll < 0.75:
            await pool.write(addr, hsiao.encode(rng.getrandbits(64)),
                             src=rng.choice((SRC_WQ, SRC_BUS, SRC_FIX)))
        else:
            await pool.step()
    await pool.flush()
    pool.board.check_memory(range(pool.nreg))
    assert pool.board.responses > 1500
    assert pool.board.decodes == pool.board.responses
    dut._log.info("latency: %d responses checked, %d stale", pool.board.responses, pool.board.stale)


@cocotb.test(**watchdog())
async def pool_single_flips_corrected(dut):
    """A single flipped macro bit at each of the 72 positions is corrected in
    the response (data, codeword, syndrome); the pool leaves the stored word
    alone (write-back is the fix queue's job)."""
    pool = PoolAlone(dut)
    await pool.start()
    rng = random.Random(32)
    positions = list(range(hsiao.CODE_BITS))
    for round_index in range(6):
        base = rng.randrange(pool.nreg - hsiao.CODE_BITS)
        if round_index == 0:
            base = pool.nreg - hsiao.CODE_BITS  # up to the last word
        data = rng.getrandbits(64) if round_index > 1 else (0, (1 << 64) - 1)[round_index]
        for position in positions:
            pool.board.backdoor_write(base + position, hsiao.encode(data))
            pool.board.backdoor_flip(base + position, position)
        for position in positions:
            await pool.read(base + position, src=rng.choice(READ_SOURCES))
        await pool.flush()
        pool.board.check_memory(range(base, base + hsiao.CODE_BITS))
    assert pool.board.corrected == 6 * hsiao.CODE_BITS, pool.board.corrected


@cocotb.test(**watchdog())
async def pool_double_flips_detected(dut):
    """Two flipped bits in one word are reported uncorrectable, never
    corrected, with the model's syndrome."""
    pool = PoolAlone(dut)
    await pool.start()
    rng = random.Random(33)
    pairs = list(itertools.combinations(range(hsiao.CODE_BITS), 2))
    rng.shuffle(pairs)
    checked = 0
    for chunk_start in range(0, 800, 64):
        for offset, (first, second) in enumerate(pairs[chunk_start:chunk_start + 64]):
            addr = (chunk_start + offset * 7) % pool.nreg
            pool.board.backdoor_write(addr, hsiao.encode(rng.getrandbits(64)))
            pool.board.backdoor_flip(addr, first)
            pool.board.backdoor_flip(addr, second)
            await pool.read(addr, src=rng.choice(READ_SOURCES))
            checked += 1
        await pool.flush()
    assert pool.board.uncorrectable == checked and pool.board.corrected == 0


@cocotb.test(**watchdog())
async def pool_stale_flag(dut):
    """stale is set when a write to the read's address is granted in t+1 or
    t+2, and only then; the read still returns the word as it was at t."""
    pool = PoolAlone(dut)
    await pool.start()
    rng = random.Random(34)
    addr_a, addr_b = 5, 6
    for gap in range(1, 5):
        for target in (addr_a, addr_b):
            old_word = hsiao.encode(rng.getrandbits(64))
            pool.board.backdoor_write(addr_a, old_word)
            pool.board.backdoor_write(addr_b, hsiao.encode(rng.getrandbits(64)))
            await pool.read(addr_a)
            for _ in range(gap - 1):
                await pool.step()
            await pool.write(target, hsiao.encode(rng.getrandbits(64)))
            await pool.flush()
    # A read, then another read of the same word: not stale.
    await pool.read(addr_a)
    await pool.read(addr_a)
    await pool.flush()
    # Two writes inside one window, mixed with reads of other words.
    await pool.read(addr_a)
    await pool.write(addr_a, hsiao.encode(1))
    await pool.write(addr_a, hsiao.encode(2))
    await pool.read(addr_a)
    await pool.flush()
    assert pool.board.stale == 3, f"{pool.board.stale} stale responses, expected 3"


@cocotb.test(**watchdog())
async def pool_reset_in_flight(dut):
    """Reads in flight when reset is asserted give no response afterwards."""
    pool = PoolAlone(dut)
    await pool.start()
    for addr in range(4):
        pool.board.backdoor_write(addr, hsiao.encode(addr))
    for addr in range(3):
        await pool.read(addr)
    dut.rst_ni.value = 0
    pool.board.clear_pending()
    for _ in range(3):
        await pool.step()
    dut.rst_ni.value = 1
    for _ in range(4):
        await pool.step()
    await pool.read(3)
    await pool.flush()


def forbid_early_grants(bench, log):
    """Until init_done only zeroize writes may reach the port, one word a
    cycle; the scrubber does not ask."""

    def check(sample):
        if sample.init_done:
            return
        assert sample.grant in (0, 1 << SRC_INIT), (
            f"cycle {sample.cycle}: grant {sample.grant:06b} before init_done")
        assert not (sample.valid >> SRC_SCRUB) & 1 and not sample.scrub_due, (
            f"cycle {sample.cycle}: scrub request before init_done")
        if sample.grant:
            assert sample.port.we and sample.port.wdata == 0, (
                f"cycle {sample.cycle}: init access {sample.port} is not a write of the all-zero codeword")
            log.append((sample.cycle, sample.port.addr))

    bench.listeners.append(check)


async def zeroize_and_check(bench, init_log):
    """Run to init_done; every word written once, consecutively, with a valid
    codeword, before init_done rose. `init_log` collects from the reset on."""
    snapshot = {}

    def take_snapshot(sample):
        # In the first cycle with init_done, before any other access lands.
        if sample.init_done and not snapshot:
            snapshot.update({addr: sram_upset.read_word(bench.wrap, addr)
                             for addr in range(bench.nreg)})

    bench.listeners.append(take_snapshot)
    done = await bench.wait_init()
    bench.listeners.remove(take_snapshot)
    nreg = bench.nreg
    addresses = [addr for _, addr in init_log]
    cycles = [cycle for cycle, _ in init_log]
    assert sorted(addresses) == list(range(nreg)), (
        f"zeroize wrote {len(addresses)} words, {len(set(addresses))} distinct, expected all {nreg}")
    assert cycles == list(range(cycles[0], cycles[0] + nreg)), "zeroize writes are not one per cycle"
    assert done.cycle - cycles[-1] <= 2, (
        f"init_done rose {done.cycle - cycles[-1]} cycles after the last zeroize write")
    decoded = hsiao.decode(0)
    assert decoded[2:4] == (False, False), "the all-zero word must be a clean codeword"
    for addr in range(nreg):
        stored = snapshot[addr]
        assert stored == 0, f"pool word {addr} holds {stored} when init_done rises"
    return done


def keep_requesters_busy(bench, rng):
    """Command reads always asking, write-queue and bus writes often."""
    def cmd_read():
        return POOL_REQ.pack(we=0, addr=rng.randrange(bench.nreg), tag=rng.getrandbits(CMD_TAG.width))

    def any_write():
        return POOL_REQ.pack(we=1, addr=rng.randrange(bench.nreg),
                             wdata=hsiao.encode(rng.getrandbits(64)))

    bench.refill[SRC_CMD] = cmd_read
    bench.refill[SRC_WQ] = lambda: any_write() if rng.random() < 0.3 else None
    bench.refill[SRC_BUS] = lambda: any_write() if rng.random() < 0.3 else None


@cocotb.test(**watchdog())
async def subsys_zeroize(dut):
    """From random initial state, with every other requester asking: zeroize
    writes all NREG words with the all-zero codeword, one per cycle, before
    init_done; nothing else is granted until then. After init_done the others
    get the port. A reset in operation repeats it."""
    bench = SubsysBench(dut, MAX_CYCLES)
    rng = random.Random(35)
    init_log = []
    forbid_early_grants(bench, init_log)
    keep_requesters_busy(bench, rng)
    await bench.start()
    await zeroize_and_check(bench, init_log)
    before = list(bench.grant_counts)
    await bench.run(300)
    after = bench.grant_counts
    assert after[SRC_CMD] > before[SRC_CMD] and after[SRC_WQ] > before[SRC_WQ], (
        "requesters not served after init_done")
    bench.board.check_memory()
    # Reset in operation: words hold data, requests are pending.
    for addr in range(0, bench.nreg, 37):
        bench.board.backdoor_write(addr, hsiao.encode(rng.getrandbits(64) | 1))
    init_log.clear()
    await bench.reset(cycles=2, keep_requests=True)
    bench.board.memory = {}
    first = await bench.step()
    assert not first.init_done, "init_done still set after reset"
    await zeroize_and_check(bench, init_log)
    await bench.run(200)
    await bench.quiesce()
    bench.board.check_memory()


@cocotb.test(**watchdog())
async def subsys_fix_race(dut):
    """The in-place add case through the real pool and fix queue: a command
    read of A finds a correctable error and a write of a newer word to A is
    granted before the fix write-back could be. Whatever the write's timing,
    A ends holding the newest word; with no write, the corrected word is
    written back. The scrubber is off so that only these accesses touch A."""
    bench = SubsysBench(dut, MAX_CYCLES)
    rng = random.Random(36)
    await bench.start(scrub_enable=0)
    await bench.wait_init()
    writebacks = []
    bench.listeners.append(lambda sample: writebacks.append(sample.port.addr)
                           if sample.grant == 1 << SRC_FIX else None)
    addr_a = 77
    for delay in (None, 0, 1, 2, 3, 4, 5):
        old_data = rng.getrandbits(64)
        new_word = hsiao.encode(rng.getrandbits(64))
        bench.board.backdoor_write(addr_a, hsiao.encode(old_data))
        bench.board.backdoor_flip(addr_a, rng.randrange(hsiao.CODE_BITS))
        writebacks.clear()
        bench.read(SRC_CMD, addr_a, tag=5)
        read_grant = await bench.run_until(lambda sample: sample.grant == 1 << SRC_CMD, 10,
                                           "command read grant")
        if delay is not None:
            for _ in range(delay):
                await bench.step()
            # The write-queue entry of the in-place result asks for the port.
            bench.write(SRC_WQ, addr_a, new_word)
            write_grant = await bench.run_until(lambda sample: sample.grant == 1 << SRC_WQ, 20,
                                                "write-queue grant")
            gap = write_grant.cycle - read_grant.cycle
        await bench.quiesce()
        final = sram_upset.read_word(bench.wrap, addr_a)
        if delay is None:
            assert final == hsiao.encode(old_data), "corrected word not written back"
            assert writebacks == [addr_a]
        else:
            assert final == new_word, (
                f"write {gap} cycles after the read: A holds {final:#020x}, the newer word is "
                f"{new_word:#020x} (stale corrected word written back)")
            # Written before the response: no fix entry at all.
            if gap <= READ_LATENCY:
                assert writebacks == [], f"write {gap} cycles after the read: fix write-back {writebacks}"
        dut._log.info("race: write delay %s, fix write-backs %s", delay, writebacks)
        bench.board.check_memory()


class MacroModelRef:
    """The datasheet's operation table for one single-port macro: per word,
    the stored bits and which of them have ever been written."""

    def __init__(self, words, width):
        self.words = words
        self.mask = (1 << width) - 1
        self.stored = {}
        self.known = {}
        self.dout = 0
        self.dout_known = 0

    def clock(self, men, wen, ren, addr, din, bm):
        if not men:
            return
        if wen:
            old = self.stored.get(addr, 0)
            self.stored[addr] = (old & ~bm | din & bm) & self.mask
            self.known[addr] = self.known.get(addr, 0) | bm
        if ren:
            # A read, or a write-through showing the word as written.
            self.dout = self.stored.get(addr, 0)
            self.dout_known = self.known.get(addr, 0)


@cocotb.test(timeout_time=20000 * CLOCK_NS, timeout_unit="ns")
async def model_operation_table(dut):
    """The SRAM macro model against the datasheet's operation table: masked
    writes, registered reads held until the next read, write-through, no
    operation without MEN, the BIST port in place of the functional one while
    BIST_EN is set, and unknown data for bits never written."""
    width = len(dut.A_DIN)
    words = 1 << len(dut.A_ADDR)
    core = dut.u_core
    assert len(core.memory) == words
    rng = random.Random(width * words)
    ref = MacroModelRef(words, width)
    ports = {False: ("A_MEN", "A_WEN", "A_REN", "A_ADDR", "A_DIN", "A_BM"),
             True: ("A_BIST_MEN", "A_BIST_WEN", "A_BIST_REN", "A_BIST_ADDR", "A_BIST_DIN",
                    "A_BIST_BM")}
    for names in ports.values():
        for name in names:
            getattr(dut, name).value = 0
    dut.A_DLY.value = 1
    dut.A_BIST_EN.value = 0
    # Both clocks in phase, started once the inputs are driven (the model
    # checks A_DLY on the first edge).
    await Timer(1, unit="ns")
    Clock(dut.A_CLK, CLOCK_NS, unit="ns").start()
    Clock(dut.A_BIST_CLK, CLOCK_NS, unit="ns").start()
    await FallingEdge(dut.A_CLK)
    bist = False
    hot = [rng.randrange(words) for _ in range(12)] + [0, words - 1]
    for step in range(12000):
        # Switch ports now and then, with idle cycles around the switch as
        # the datasheet requires.
        if step % 500 == 499:
            for names in ports.values():
                for name in names[:3]:
                    getattr(dut, name).value = 0
            await FallingEdge(dut.A_CLK)
            bist = not bist
            dut.A_BIST_EN.value = int(bist)
            await FallingEdge(dut.A_CLK)
            await FallingEdge(dut.A_CLK)
            continue
        men = int(rng.random() < 0.85)
        wen = int(rng.random() < 0.4)
        ren = int(rng.random() < 0.6)
        addr = rng.choice(hot)
        din = rng.getrandbits(width)
        bm = rng.choice(((1 << width) - 1, rng.getrandbits(width), 0))
        idle = ports[not bist]
        # The port not selected carries noise that must be ignored.
        for name, value in zip(idle, (1, 1, 1, rng.randrange(words), rng.getrandbits(width),
                                      (1 << width) - 1)):
            getattr(dut, name).value = value
        for name, value in zip(ports[bist], (men, wen, ren, addr, din, bm)):
            getattr(dut, name).value = value
        await FallingEdge(dut.A_CLK)
        ref.clock(men, wen, ren, addr, din, bm)
        dout = dut.A_DOUT.value
        if dout.is_resolvable:
            got = dout.to_unsigned()
            assert got & ref.dout_known == ref.dout & ref.dout_known, (
                f"step {step}: A_DOUT {got:#x}, expected {ref.dout:#x} on known bits "
                f"{ref.dout_known:#x}")
        for check_addr in (addr, rng.choice(hot)):
            known = ref.known.get(check_addr, 0)
            assert core.written[check_addr].value.to_unsigned() == known, (
                f"step {step}: written flags of word {check_addr}")
            stored = core.memory[check_addr].value.to_unsigned()
            assert stored & known == ref.stored.get(check_addr, 0) & known, (
                f"step {step}: word {check_addr} holds {stored:#x}")
