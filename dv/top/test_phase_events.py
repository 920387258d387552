import cocotb

import cover_points
import evr_model
from evr_env import Env, LoopCheck, bring_up
from plant import BuckPlant, Waveform
from plant_rig import (
    DWELL_UPDATES,
    MAP,
    MINIMAL,
    PERIOD_RESET,
    Rig,
    clocks_for,
    count_changes,
    microseconds,
    ph_timing,
    phase_cfg,
    second_pulses,
    write_result,
)

BENCH = "phase_events_min" if MINIMAL else "phase_events"
MAKE_TARGET = f"make test BENCH={BENCH}"


async def managed_rig(dut, load, dwell=DWELL_UPDATES, writes=()):
    plant = BuckPlant(vout=0.0, load=load)
    rig = Rig(dut, plant, keep_vout=True)
    await rig.bring_up()
    await rig.commit([
        (MAP.addr("SS_SLEW"), 8 * MAP.reset("SS_SLEW")),
        (MAP.addr("PHASE_CFG"), phase_cfg()),
        (MAP.addr("PH_TIMING"), ph_timing(dwell=dwell)),
    ] + list(writes))
    assert await rig.soft_start(), f"pgood_o never rose; {await rig.status_report()}"
    return rig, plant


async def wait_for_count(rig, count, limit_seconds):
    async def current():
        return MAP.get("STATUS", "COUNT", await rig.read(MAP.addr("STATUS")))
    waited = 0.0
    while waited < limit_seconds:
        if await current() == count:
            return True
        await rig.run(5e-6)
        waited += 5e-6
    return await current() == count


def tracking_error(rig, since, until):
    """Largest distance of the output from the DAC reference, sampled at every
    error conversion between two clocks."""
    worst = 0.0
    for clock, code in rig.board.dac_samples:
        if since <= clock < until:
            worst = max(worst, abs(rig.recorder.vout_at(clock) - code * 0.5e-3))
    return worst


@cocotb.test()
async def test_fast_dvid_up_from_one_phase(dut):
    """An upward DVID at 40 mV/us from one phase brings in every healthy phase
    at once, and the output follows the reference without a fault."""
    rig, plant = await managed_rig(dut, 5.0)
    assert await wait_for_count(rig, 1, 200e-6), f"not shed to one phase; {await rig.status_report()}"
    high_vid = 1700
    start = rig.clock
    await rig.commit([(MAP.addr("DVID_SLEW"), 251658), (MAP.addr("VID"), high_vid)])
    await rig.run(80e-6)
    report = await rig.status_report()
    end_status = await rig.read(MAP.addr("STATUS"))
    all_in = next((clock for clock, mask in rig.recorder.enable_changes if clock >= start and mask == 0xFF), None)
    worst = tracking_error(rig, start, rig.clock)
    final = abs(plant.vout - high_vid * 0.5e-3)
    figures = {
        "make_target": MAKE_TARGET,
        "all_stages_enabled_after_us": microseconds(all_in - start) if all_in else None,
        "worst_tracking_error_mv": round(worst * 1e3, 3),
        "final_error_mv": round(final * 1e3, 3),
        "count_at_end": MAP.get("STATUS", "COUNT", end_status),
    }
    write_result(BENCH, "dvid_up_one_phase", figures)
    dut._log.info(f"fast dvid: {figures}")
    findings = rig.check_pulses(start) + second_pulses(rig.board.monitor, start)
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert all_in is not None, f"the fast ramp did not bring in every phase; {report}"
    assert worst <= 45e-3, f"output {worst * 1e3:.1f} mV from the reference during the ramp"
    assert final <= 0.01 * high_vid * 0.5e-3, f"output {final * 1e3:.1f} mV from 0.85 V 80 us after the commit"
    assert not findings, "\n".join(findings[:10])


def sample_shed_on_ramp(rig, changes, release_clock):
    """A drop after the release while the DAC code still moves within a
    microsecond either side of it."""
    window = clocks_for(1e-6)
    for clock, before, after in changes:
        if after >= before or clock < release_clock:
            continue
        codes = {code for when, code in rig.board.dac_samples if abs(when - clock) <= window}
        if len(codes) > 1:
            cover_points.sample("corner.dvid_shed_release", "drop")


@cocotb.test()
async def test_dvid_crossing_shed_during_release(dut):
    """A load release from 100 A to 10 A with a DVID ramp down to 0.70 V
    running, so that the filtered current crosses the drop levels while the
    reference moves: the phases shed one by one, no fault latches and the
    output settles at the new reference."""
    release = 260e-6
    rig, plant = await managed_rig(dut, Waveform.steps(100.0, [(release, 10.0, 1e9)]))
    assert await wait_for_count(rig, 4, 200e-6), f"not at four phases at 100 A; {await rig.status_report()}"
    await rig.run(release - 2e-6 - rig.clock * 3e-9)
    start = rig.clock
    low_vid = 1400
    await rig.commit([(MAP.addr("VID"), low_vid)])
    await rig.run(release + 100e-6 - rig.clock * 3e-9)
    report = await rig.status_report()
    end_status = await rig.read(MAP.addr("STATUS"))
    changes = count_changes(rig.recorder, start, PERIOD_RESET)
    final = abs(plant.vout - low_vid * 0.5e-3)
    ramp_end = start + clocks_for(5e-6 + 4e-6)
    during_ramp = [change for change in changes if change[0] <= ramp_end]
    sample_shed_on_ramp(rig, changes, clocks_for(release))
    figures = {
        "make_target": MAKE_TARGET,
        "count_changes": changes,
        "changes_during_ramp": len(during_ramp),
        "final_error_mv": round(final * 1e3, 3),
        "count_at_end": MAP.get("STATUS", "COUNT", end_status),
    }
    write_result(BENCH, "dvid_shed_release", figures)
    dut._log.info(f"dvid and release: {figures}")
    findings = rig.check_pulses(start) + second_pulses(rig.board.monitor, start)
    assert not rig.recorder.fault_low, f"fault_n_o low from clock {rig.recorder.fault_low[0]}; {report}"
    assert during_ramp, f"no shed while the reference moved: {changes}"
    assert MAP.get("STATUS", "COUNT", end_status) == 1, f"count at 10 A: {report}"
    assert final <= 0.01 * low_vid * 0.5e-3, f"output {final * 1e3:.1f} mV from 0.70 V at the end"
    assert not findings, "\n".join(findings[:10])


# phase OCP with phase management, on the scripted converters

def quiet_writes(env, installed, dwell=4):
    m = env.map
    return [
        (m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG"))),
        (m.addr("PHASE_CFG"), phase_cfg(installed)),
        (m.addr("PH_TIMING"), ph_timing(dwell=dwell)),
    ]


async def managed_env(dut, installed, currents):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    env.iph_codes = list(currents)
    await env.start()
    await env.release_resets()
    await bring_up(env, quiet_writes(env, installed))
    return env


async def status(env):
    word = await env.read_ok(env.map.addr("STATUS"))
    return MAP.get("STATUS", "COUNT", word), MAP.get("STATUS", "MASK", word), MAP.get("STATUS", "RUN", word)


def high_clocks(env, phase, since):
    """Clocks from since on in which pwm_o of the phase was high."""
    found = []
    trace = env.pin_trace
    for index, entry in enumerate(trace):
        end = trace[index + 1][0] if index + 1 < len(trace) else env.clock + 1
        if end <= since or entry[1] is None or not entry[1] >> phase & 1:
            continue
        found.extend(range(max(entry[0], since), end))
    return found


def ocp_latch(env, phase, since):
    """Edge at which the phase OCP of the phase latches: the edge after the
    valid edge of its OCP_PHASE.COUNT-th consecutive sample above the limit."""
    limit = MAP.get("OCP_PHASE", "LIMIT", MAP.reset("OCP_PHASE"))
    needed = max(MAP.get("OCP_PHASE", "COUNT", MAP.reset("OCP_PHASE")), 1)
    run = 0
    for edge, code, tag, asked in env.iph.valids:
        if edge < since or asked != phase or tag != phase:
            continue
        run = run + 1 if code > limit else 0
        if run == needed:
            return edge + 1
    return None


def check_loop(env, dut):
    check = LoopCheck(env, evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre))
    check.run()
    dut._log.info(f"{len(check.results)} updates checked, writers {check.writers}, phase rules {check.phase_rules}")
    assert not check.mismatches and not check.apb_mismatches, \
        f"{len(check.mismatches)} command and {len(check.apb_mismatches)} register mismatches\n{check.report()}"
    return check


async def wait_count(env, count, limit_frames=400):
    for _ in range(limit_frames // 8):
        await env.clocks(8 * 16)
        seen, _, _ = await status(env)
        if seen == count:
            return
    raise AssertionError(f"count never reached {count}: STATUS {await status(env)}")


@cocotb.test()
async def test_ocp_on_last_active_phase(dut):
    """At light load the manager sheds to one phase; a phase OCP on it removes
    it and an idle phase takes its slot, so the rail keeps regulating on one
    phase with no rail fault."""
    env = await managed_env(dut, 0xFF, [16] * 8)
    m = env.map
    await wait_count(env, 1)
    count, mask, _ = await status(env)
    victim = mask.bit_length() - 1
    assert mask == 1 << victim, f"mask {mask:#x} at count 1"
    since = env.clock
    env.iph_codes[victim] = 450
    await env.clocks(12 * 16)
    latch = ocp_latch(env, victim, since)
    assert latch is not None, "no phase OCP qualified"
    count, mask, run = await status(env)
    faults = await env.read_ok(m.addr("FAULT"))
    phase_faults = await env.read_ok(m.addr("PHASE_FAULT"))
    late = high_clocks(env, victim, latch + 1)
    if phase_faults == 1 << victim and count == 1 and mask != 1 << victim:
        cover_points.sample("corner.ocp_last_phase", "replaced")
        if not late:
            cover_points.sample("invariant.pwm_off", "faulted")
    assert phase_faults == 1 << victim, f"PHASE_FAULT {phase_faults:#x}"
    assert faults == 0 and env.fault_n == 1, f"FAULT {faults:#x}"
    assert run == evr_model.RUN_REGULATE and count == 1, f"count {count}, run {run}"
    replacement = (0xFF & ~(1 << victim)) & -(0xFF & ~(1 << victim))
    assert mask == replacement, f"mask {mask:#x}, expected the lowest idle phase {replacement:#x}"
    assert not late, f"pwm_o[{victim}] high after its OCP latched at edge {latch}, from clock {late[0]}"
    check_loop(env, dut)


@cocotb.test()
async def test_ocp_on_one_of_two_then_none(dut):
    """With two installed phases a phase OCP drops the count to one through an
    announce, the command stays continuous, and an OCP on the last healthy
    phase shuts the rail down with FAULT.NO_PHASE."""
    env = await managed_env(dut, 0b11, [200, 200] + [0] * 6)
    m = env.map
    await env.clocks(20 * 16)
    count, mask, _ = await status(env)
    assert (count, mask) == (2, 0b11), f"count {count}, mask {mask:#x}"
    since = env.clock
    env.iph_codes[1] = 450
    await env.clocks(20 * 16)
    latch = ocp_latch(env, 1, since)
    assert latch is not None, "no phase OCP qualified"
    late = high_clocks(env, 1, latch + 1)
    assert not late, f"pwm_o[1] high after its OCP latched at edge {latch}, from clock {late[0]}"
    count, mask, run = await status(env)
    assert await env.read_ok(m.addr("PHASE_FAULT")) == 0b10
    assert await env.read_ok(m.addr("FAULT")) == 0 and env.fault_n == 1
    assert (count, mask, run) == (1, 0b01, evr_model.RUN_REGULATE), f"count {count}, mask {mask:#x}, run {run}"
    check = check_loop(env, dut)
    assert any(rule == "fault drop" for _, rule, _, _ in check.phase_rules), check.phase_rules
    assert check.recompute_edges, "no continuity recompute at the fault drop"

    env.iph_codes[0] = 450
    await env.until(lambda: env.fault_n == 0, 40 * 16, "rail fault")
    latch = env.clock
    await env.clocks(4 * 16)
    faults = await env.read_ok(m.addr("FAULT"))
    if faults & 1 << m.lsb("FAULT", "NO_PHASE"):
        cover_points.sample("corner.ocp_last_phase", "none left")
    assert faults & 1 << m.lsb("FAULT", "NO_PHASE"), f"FAULT {faults:#x}"
    _, _, run = await status(env)
    assert run == evr_model.RUN_FAULT, f"run state {run}"
    late = high_clocks(env, 0, latch + 2)
    assert not late, f"pwm_o[0] high after the rail fault at edge {latch}, from clock {late[0]}"
