"""Gate-level top-level test of sram_edac: the routed netlist in Icarus, driven
through both Wishbone ports by the block tests' environment, which checks every
response, register, interrupt output and SRAM word against sram_edac_model.
Directed: full and partial writes in both banks, read-back, then single-bit
upsets of a data bit and of a check bit planted through the SRAM model's
backdoor, read corrected, counted, logged and written back."""
import cocotb

import sram_edac_model as sem
from edac_env import EdacEnv

# (bank, word in the SRAM model, value): the written values, independent of
# the design; the reads must return them.
WORDS = [(0, 0, 0x0123_4567), (0, 1, 0x89AB_CDEF), (0, 2, 0xFFFF_FFFF), (0, 3, 0x0000_0000),
         (1, 5, 0xA5A5_5A5A), (1, 9, 0x1357_9BDF)]
UPSETS = [(1, 1 << 13), (4, 1 << 35)]     # (index into WORDS, stored bit): data bit 13, check bit 3


# Icarus 13 evaluates $countones of an expression wrongly ($countones(~ce_n) of
# 2'b11 gives 4 to 13), so the SRAM model's "one chip select at most" check
# fires on every cycle; this test makes that check itself, on the pins, and
# takes every other kind of protocol violation from the model.
MULTI_CE_KIND = 1 << 1


def check_one_chip_select(env):
    def hook(cycle):
        selects = ~int(env.dut.u_dut.sram_ce_n_o.value) & ((1 << env.banks) - 1)
        if selects & (selects - 1):
            env.fail(f"chip selects 0b{selects:b} low together")
    env.cycle_hooks.append(hook)


def check_protocol(env):
    kinds = int(env.dut.chk_violation_kinds_o.value) & ~MULTI_CE_KIND
    assert kinds == 0, f"SRAM model: protocol violations, kinds 0x{kinds:04x}"
    env.raise_if_failed()


async def checkpoint(env):
    """EdacEnv.checkpoint with the protocol check above."""
    await env.quiesce()
    await env.check_registers()
    env.check_memory()
    check_protocol(env)


@cocotb.test()
async def test_gate_level_top(dut):
    env = EdacEnv(dut, seed=1)
    await env.start()                     # reset through the synchronizer, PARAMS read back
    check_one_chip_select(env)
    adrs = [env.word(bank, index) for bank, index, _ in WORDS]

    async def body():
        for adr, (_, _, value) in zip(adrs, WORDS):
            env.submit("mem", True, adr, value)
        await env.quiesce()
        reads = [env.submit("mem", False, adr) for adr in adrs]
        await env.quiesce()
        for op, (_, _, value) in zip(reads, WORDS):
            assert (op.kind, op.data) == ("ack", value), f"{op}: {op.kind} 0x{op.data:08x}"
        # A partial write is a read-modify-write at the pins.
        await env.mem_write(adrs[3], 0x0000_BEEF, sel=0x3)
        await env.quiesce()
        for index, mask in UPSETS:
            env.flip(adrs[index], mask)
        for index, _ in UPSETS:
            op = await env.mem_read(adrs[index])
            assert (op.kind, op.data) == ("ack", WORDS[index][2]), \
                f"upset word {op}: {op.kind} 0x{op.data:08x}"
        await checkpoint(env)             # every register, both interrupts, SRAM, pin protocol
        assert env.model.corr_cnt == len(UPSETS), f"model counted {env.model.corr_cnt}"
        for index, _ in UPSETS:
            assert env.backdoor_read(adrs[index]) == sem.encode(WORDS[index][2]), \
                "corrected word not written back"

    await env.guarded(body(), 50_000)
