import random

import cocotb

import evr_model
from evr_env import Env, LoopCheck, bring_up

ID_VALUE = 0x45565201


def loop_env(dut):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    return env


def quiet_writes(env):
    m = env.map
    return [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))]


def random_errors(env, seed):
    rng = random.Random(seed)
    env.err_default = lambda env: rng.randint(-40, 40)


def check_loop(env, dut, since):
    check = LoopCheck(env, evr_model.Controller(), since)
    check.run()
    dut._log.info(f"{len(check.results)} updates checked from edge {since}")
    assert not check.mismatches and not check.apb_mismatches, check.report()
    assert check.results, "no update was checked"
    return check


def check_outputs_in_reset(env, clock):
    entry = env.pins_at(clock)
    assert entry is not None and entry[0] <= clock
    _, pwm, pwm_en, fault_n, irq, pgood = entry
    assert pwm == 0 and pwm_en == 0, f"clock {clock}: pwm_o {pwm:#x}, pwm_en_o {pwm_en:#x} in core reset"
    assert fault_n == 1 and irq == 0 and pgood == 0, f"clock {clock}: fault_n_o {fault_n}, irq_o {irq}, pgood_o {pgood}"


def dac_at(env, clock):
    return env.dac_history.get(clock)


@cocotb.test()
async def test_start_from_reset_state(dut):
    """From the simulator's start state (random in the random-start bench): in
    reset every output is at its reset value, and after the release the
    registers read their reset values and the loop is exact from the first
    update."""
    env = loop_env(dut)
    await env.start()
    for clock in range(2, env.clock + 1):
        check_outputs_in_reset(env, clock)
    assert env.dac_code == 0
    env.set("rst_n", 1)
    env.set("presetn", 1)
    await env.clocks(1)
    released = env.clock
    m = env.map
    reads = [env.apb.submit(False, m.addr(name), access_clock=released + 2 + 2 * k)
             for k, name in enumerate(("STATUS", "FAULT", "WARN", "ERR", "DUTY"))]
    await reads[-1].done.wait()
    expected = [m.by_name[name].reset for name in ("STATUS", "FAULT", "WARN", "ERR", "DUTY")]
    seen = [transfer.prdata for transfer in reads]
    assert seen == expected, f"live registers after the first release: {seen}, expected {expected}"
    for name in ("VID", "OV", "CTRL", "IRQ_FAULT_EN", "FF", "PHASE_CFG"):
        value = await env.read_ok(m.addr(name))
        assert value == m.by_name[name].reset, f"{name} reads {value:#x}"
    random_errors(env, 2)
    await bring_up(env, quiet_writes(env))
    await env.clocks(16 * 30)
    check_loop(env, dut, released + 2)


@cocotb.test()
async def test_core_reset_mid_regulation(dut):
    """rst_n in the middle of an update while regulating and switching: every
    output is in its reset state in the clock of the assertion, transfers get
    PSLVERR until the synchronizer releases the core, an access in the first
    clock after that is served, and the configuration is back at reset."""
    env = loop_env(dut)
    env.dac_history = {}
    env.hooks.append(lambda env, clock: env.dac_history.__setitem__(clock, env.dac_code))
    await env.start()
    await env.release_resets()
    random_errors(env, 4)
    m = env.map
    await bring_up(env, quiet_writes(env) + [(m.addr("VID"), 1450)])
    await env.clocks(16 * 30)
    assert env.pwm != 0 or any(entry[1] for entry in env.pin_trace[-50:]), "no phase switched before the reset"
    await env.write_ok(m.addr("IRQ_WARN_EN"), 0x3FFFF)

    edge0 = env.updates[-1] + 16
    assert_clock = edge0 + 3
    env.set_at(assert_clock, "rst_n", 0)
    during = env.apb.submit(True, m.addr("VID"), 1234, access_clock=assert_clock + 1)
    await env.until_clock(assert_clock)
    check_outputs_in_reset(env, assert_clock)
    assert dac_at(env, assert_clock) == 0, "dac_code_o not zero in the clock of the reset"
    await during.done.wait()
    assert during.pslverr == 1 and during.prdata == 0, f"{during} while rst_n was low"
    await env.clocks(3)
    env.flush_adcs()

    # access in the second clock of the synchronizer: still refused
    release = env.clock + 3
    env.set_at(release, "rst_n", 1)
    early = env.apb.submit(True, m.addr("VID"), 1222, access_clock=release + 1)
    await early.done.wait()
    assert early.pslverr == 1 and early.prdata == 0, f"{early} before the core was released"
    readback = await env.read(m.addr("VID"))
    assert readback.prdata == m.reset("VID"), f"VID reads {readback.prdata} after the reset"
    for clock in range(assert_clock, env.clock + 1):
        check_outputs_in_reset(env, clock)
    assert env.run_state == evr_model.RUN_OFF

    # access in the first clock after the release: served
    env.set("rst_n", 0)
    await env.clocks(3)
    env.flush_adcs()
    release = env.clock + 3
    env.set_at(release, "rst_n", 1)
    first = env.apb.submit(True, m.addr("LOADLINE"), 33, access_clock=release + 2)
    readback = env.apb.submit(False, m.addr("LOADLINE"), access_clock=release + 4)
    await readback.done.wait()
    assert first.pslverr == 0, f"{first}: first clock after the release not served"
    assert readback.prdata == 33, f"{first}: the write in the first clock after the release was lost"
    await env.write_ok(m.addr("LOADLINE"), 0)
    released = release

    # the rail comes up again from the reset state and the loop is exact
    since = released + 2
    await bring_up(env, quiet_writes(env))
    await env.clocks(16 * 40)
    check_loop(env, dut, since)


@cocotb.test()
async def test_core_reset_mid_transfer(dut):
    """rst_n asserted in the access phase of a write and of a read: both
    complete at once with PSLVERR, zero read data and no effect."""
    env = loop_env(dut)
    await env.start()
    await env.release_resets()
    m = env.map
    await env.clocks(20)
    for write in (True, False):
        await env.write_ok(m.addr("LOADLINE"), 55)
        access = env.clock + 6
        transfer = env.apb.submit(write, m.addr("LOADLINE"), 77, access_clock=access)
        env.set_at(access, "rst_n", 0)
        await transfer.done.wait()
        assert transfer.pslverr == 1 and transfer.prdata == 0, f"{transfer} with rst_n asserted in its access phase"
        await env.clocks(2)
        env.flush_adcs()
        env.set("rst_n", 1)
        await env.clocks(3)
        value = await env.read_ok(m.addr("LOADLINE"))
        assert value == 0, f"LOADLINE {value} after the reset"


@cocotb.test()
async def test_bus_reset_mid_regulation(dut):
    """presetn during regulation and bus traffic: regulation, configuration and
    status are untouched, the transfer in the clock in which the bus side
    enters reset is dropped, transfers in reset read zero without PSLVERR and
    do nothing, and the first access after the bus side leaves reset is
    served."""
    env = loop_env(dut)
    await env.start()
    await env.release_resets()
    random_errors(env, 8)
    m = env.map
    vid = m.addr("VID")
    loadline = m.addr("LOADLINE")
    await bring_up(env, quiet_writes(env))
    regulating = env.updates[-1] + 16
    await env.clocks(16 * 10)
    status_before = await env.read_ok(m.addr("STATUS"))

    # trial 0: accesses just before the bus side enters reset and just
    # before it leaves; trial 1: in the clock it enters and the first clock
    # after it leaves
    for trial in range(2):
        await env.write_ok(loadline, 10)
        assert_clock = env.clock + 8
        env.set_at(assert_clock, "presetn", 0)
        edge_case = env.apb.submit(True, loadline, 20 + trial, access_clock=assert_clock + 1 + trial)
        read_in_reset = env.apb.submit(False, m.addr("ID"), access_clock=assert_clock + 5)
        write_in_reset = env.apb.submit(True, vid, 1234, access_clock=assert_clock + 7)
        await write_in_reset.done.wait()
        release = env.clock + 20 + 7 * trial
        env.set_at(release, "presetn", 1)
        after = env.apb.submit(True, loadline, 40 + trial, access_clock=release + 1 + trial)
        readback = env.apb.submit(False, loadline, access_clock=release + 4)
        vid_now = env.apb.submit(False, vid, access_clock=release + 6)
        await vid_now.done.wait()
        for transfer in (read_in_reset, write_in_reset):
            assert transfer.pslverr == 0 and transfer.prdata == 0, f"{transfer} while the bus side was in reset"
        if trial == 0:
            assert edge_case.pslverr == 0
            assert after.pslverr == 0 and after.prdata == 0, f"{after}: bus side still in reset"
            assert readback.prdata == 20, f"LOADLINE {readback.prdata}: the access before the reset was lost " \
                                          "or the one in the last reset clock took effect"
        else:
            assert edge_case.pslverr == 0 and edge_case.prdata == 0
            assert after.pslverr == 0, f"{after}: first access after the bus reset"
            assert readback.prdata == 41, f"LOADLINE {readback.prdata}: the access in the clock the bus side " \
                                          "entered reset took effect or the first one after it was lost"
        assert vid_now.prdata == m.reset("VID"), "a write during the bus reset reached VID"
        assert env.run_state == evr_model.RUN_REGULATE
    status_after = await env.read_ok(m.addr("STATUS"))
    assert status_after == status_before, f"STATUS {status_before:#x} became {status_after:#x}"
    await env.write_ok(loadline, 0)
    await env.clocks(16 * 4)
    check_loop(env, dut, 0)
    assert all(value == evr_model.RUN_REGULATE for clock, value in env.run_trace if clock >= regulating)
