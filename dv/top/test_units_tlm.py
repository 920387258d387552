import cocotb

from evr_env import Env
from test_tlm_top import FRAME, MEASURED, RandomSamples, build_model, compare_reads, read_round, started
from twins import resolve

# error converter latencies 7 clocks apart, the largest change of one
# conversion to the next, so updates come 9 and 23 clocks apart
LATE = 11
EARLY = 4
CLOSEST = FRAME - (LATE - EARLY)


@cocotb.test()
async def test_reads_from_reset(dut):
    """Every measured register read in the first clocks after reset, before
    the first update (the first two error conversions are lost, so the first
    update comes in the third frame), and then across the first windows,
    against the model."""
    env = Env(dut)
    env.err.drop_next = 2
    await env.start()
    await env.release_resets()
    m = env.map
    RandomSamples(env, 81)
    await read_round(env, MEASURED, 1)
    assert not env.updates, f"an update at edge {env.updates[:1]} before the first reads ended"
    await env.write_ok(m.addr("TLM_CTRL"), 2)
    await read_round(env, MEASURED, 6)
    model = build_model(env)
    checked, mismatches = compare_reads(env, model, MEASURED)
    assert not mismatches, "\n".join(mismatches[:12])
    dut._log.info(f"{checked} reads compared, the first update at edge {env.updates[0]}")


@cocotb.test()
async def test_long_windows_and_changes(dut):
    """Windows of 2^9 and 2^12 updates, and window changes written in the
    middle of a window, which take effect at the first update of the next
    one; every read against the model."""
    env = await started(dut)
    m = env.map
    RandomSamples(env, 83)
    control = m.addr("TLM_CTRL")
    for window, updates in ((9, 1100), (4, 40), (12, 4200), (1, 8), (6, 150)):
        await env.write_ok(control, window)
        end = env.clock + FRAME * updates
        while env.clock < end:
            await read_round(env, MEASURED, 1)
            await env.clocks(FRAME * 24)
    model = build_model(env)
    checked, mismatches = compare_reads(env, model, MEASURED)
    assert not mismatches, "\n".join(mismatches[:12])
    dut._log.info(f"{checked} reads compared over {len(env.updates)} updates")


@cocotb.test()
async def test_close_updates(dut):
    """Error conversions that answer 11 and then 4 clocks after their starts,
    the largest change of latency that the update spacing allows, put updates
    9 clocks apart, the closest spacing; each is summed once into the
    averages, the peaks and the energy, with windows of one and four
    updates."""
    env = await started(dut)
    m = env.map
    RandomSamples(env, 85)
    timeout = m.put("ADC_CFG", "TIMEOUT", 15, m.reset("ADC_CFG"))
    await env.write_ok(m.addr("ADC_CFG"), timeout)
    await env.write_ok(m.addr("COMMIT"), 1)
    await env.clocks(FRAME * 4)
    for window in (0, 2):
        await env.write_ok(m.addr("TLM_CTRL"), window)
        for frame in range(60):
            env.err.latency = LATE if frame % 2 == 0 else EARLY
            await read_round(env, MEASURED, 1)
            await env.until(lambda: env.updates[-1] == env.clock + 1, FRAME * 2, "an update strobe")
    env.err.latency = 4
    await env.clocks(FRAME * 4)
    gaps = [b - a for a, b in zip(env.updates, env.updates[1:])]
    assert min(gaps) == CLOSEST, f"closest updates {min(gaps)} clocks apart: gaps {sorted(set(gaps))}"
    assert max(gaps) <= FRAME + (LATE - EARLY), f"updates further apart than the spacing allows: {sorted(set(gaps))}"
    model = build_model(env)
    checked, mismatches = compare_reads(env, model, MEASURED)
    assert not mismatches, "\n".join(mismatches[:12])
    dut._log.info(f"{checked} reads compared, update gaps {sorted(set(gaps))}")


@cocotb.test()
async def test_energy_carry_and_wrap(dut):
    """Near full power the energy register is deposited a few carries below
    bit 32 and below 2^48: ENERGY_LO and ENERGY_HI read against the model
    across the carry into the high half and across the wrap."""
    env = await started(dut)
    m = env.map
    env.vout_source = lambda env: 4000
    env.iph_codes = [511] * env.phases
    register = resolve(dut, "u_tlm.u_meter.energy_q")
    await env.clocks(FRAME * 4)
    deposits = []
    for value in ((1 << 32) - 40, (1 << 48) - 40):
        await env.until(lambda: env.updates[-1] == env.clock + 1, FRAME * 2, "an update strobe")
        # halfway between two energy loads
        await env.clocks(FRAME // 2)
        edge = env.clock + 2

        def deposit(env, value=value):
            register.value = value
        env.at(env.clock + 1, deposit)
        deposits.append((edge, value))
        for _ in range(70):
            await env.read(m.addr("ENERGY_LO"))
            await env.read(m.addr("ENERGY_HI"))
            await env.clocks(FRAME - 4)
    model = build_model(env)
    for edge, value in deposits:
        model.add_energy_deposit(edge, value)
    model.run()
    checked, mismatches = compare_reads(env, model, ("ENERGY_LO", "ENERGY_HI"))
    assert not mismatches, "\n".join(mismatches[:12])
    highs = {transfer.prdata for transfer in env.apb.log if transfer.address == m.addr("ENERGY_HI")}
    assert {0, 1, 0xFFFF} <= highs, f"ENERGY_HI reads {sorted(highs)} miss the carry or the wrap"
    dut._log.info(f"{checked} reads compared, ENERGY_HI values {sorted(highs)}")


@cocotb.test()
async def test_clear_then_read(dut):
    """A clear written in the middle of a long window, between two updates,
    zeroes every measured register, and reads in the clocks after it, before
    the next window closes, return the cleared values; against the model."""
    env = await started(dut)
    m = env.map
    RandomSamples(env, 87)
    control = m.addr("TLM_CTRL")
    clear = 1 << m.lsb("TLM_CTRL", "CLEAR")
    await env.write_ok(control, 1)
    await env.clocks(FRAME * 12)
    for window in (6, 1, 6):
        await env.until(lambda: env.updates[-1] == env.clock + 1, FRAME * 2, "an update strobe")
        await env.clocks(FRAME // 2)
        await env.write_ok(control, window | clear)
        await read_round(env, MEASURED, 3)
        await env.clocks(FRAME * 70)
        await read_round(env, MEASURED, 1)
    model = build_model(env)
    checked, mismatches = compare_reads(env, model, MEASURED)
    assert not mismatches, "\n".join(mismatches[:12])
    dut._log.info(f"{checked} reads compared")
