import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 3
TRIALS = 400


def bench_parameters():
    values = {}
    for item in os.environ.get("EVR_BENCH_PARAMS", "").split():
        name, value = item.split("=", 1)
        values[name] = int(value, 0)
    return values


PARAMS = bench_parameters()
WIDTH = PARAMS["WIDTH"]
RESET_VALUE = PARAMS["RESET_VALUE"]
MASK = (1 << WIDTH) - 1


def majority(a, b, c):
    result = 0
    for bit in range(WIDTH):
        votes = ((a >> bit) & 1) + ((b >> bit) & 1) + ((c >> bit) & 1)
        if votes >= 2:
            result |= 1 << bit
    return result


def copies(dut):
    return [dut.u_copy0.q, dut.u_copy1.q, dut.u_copy2.q]


def read(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._path} is {value}"
    return int(value)


def random_triple():
    kind = random.choice(("independent", "one_upset", "agree"))
    base = random.getrandbits(WIDTH)
    if kind == "independent":
        return [random.getrandbits(WIDTH) for _ in range(3)]
    if kind == "one_upset":
        triple = [base, base, base]
        victim = random.randrange(3)
        triple[victim] ^= 1 << random.randrange(WIDTH)
        return triple
    return [base, base, base]


async def start(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    dut.en_i.value = 0
    dut.d_i.value = 0
    dut.rst_n.value = 0
    await Timer(2 * CLOCK_NS, unit="ns")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def check_steady(dut, expected):
    await ReadOnly()
    for handle in copies(dut):
        assert read(handle) == expected, f"{handle._path} = {read(handle):#x}, expected {expected:#x}"
    assert read(dut.q_o) == expected
    assert read(dut.mismatch_o) == 0


@cocotb.test()
async def test_reset_value(dut):
    dut.en_i.value = 0
    dut.d_i.value = 0
    dut.rst_n.value = 1
    await Timer(1, unit="ns")

    # reset acts without a clock edge
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    await check_steady(dut, RESET_VALUE)
    await Timer(1, unit="ns")

    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    await FallingEdge(dut.clk)
    dut.en_i.value = 1
    dut.d_i.value = ~RESET_VALUE & MASK
    for _ in range(3):
        await RisingEdge(dut.clk)
        await check_steady(dut, RESET_VALUE)

    # release, then assert again in the middle of a cycle
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await check_steady(dut, ~RESET_VALUE & MASK)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    await check_steady(dut, RESET_VALUE)


@cocotb.test()
async def test_vote_and_rewrite(dut):
    await start(dut)
    for _ in range(TRIALS):
        triple = random_triple()
        expected = majority(*triple)
        for handle, value in zip(copies(dut), triple):
            handle.value = value
        await ReadOnly()
        assert [read(h) for h in copies(dut)] == triple
        assert read(dut.q_o) == expected, f"copies {[hex(v) for v in triple]}: q_o {read(dut.q_o):#x}, expected {expected:#x}"
        expected_mismatch = int(len(set(triple)) > 1)
        assert read(dut.mismatch_o) == expected_mismatch, f"copies {[hex(v) for v in triple]}"

        # every copy takes the voted value on the next edge
        await RisingEdge(dut.clk)
        await check_steady(dut, expected)
        await FallingEdge(dut.clk)


@cocotb.test()
async def test_load_overrides_vote(dut):
    await start(dut)
    for _ in range(TRIALS // 2):
        data = random.getrandbits(WIDTH)
        triple = random_triple()
        for handle, value in zip(copies(dut), triple):
            handle.value = value
        dut.en_i.value = 1
        dut.d_i.value = data
        await RisingEdge(dut.clk)
        await check_steady(dut, data)
        await FallingEdge(dut.clk)
        dut.en_i.value = 0
        dut.d_i.value = random.getrandbits(WIDTH)

        # the value holds while en_i is low
        for _ in range(random.randrange(1, 4)):
            await RisingEdge(dut.clk)
            await check_steady(dut, data)
        await FallingEdge(dut.clk)
