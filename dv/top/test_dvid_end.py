import cocotb

from evr_env import Env, bring_up
from pins import VOUT_LSB
from plant import BuckPlant
from plant_rig import DVID_BOUNDS, clocks_for, microseconds, slew_word, write_result
from top_checks import MAP

BENCH = "dvid_end"
MAKE_TARGET = f"make test BENCH={BENCH}"
MAX_SLEW = (1 << 18) - 1
LOAD = 100.0
START_VID = 1500
SETTLE_BAND = 0.01
WINDOW = 40e-6


def quiet():
    return [(MAP.addr("ADC_CFG"), MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG")))]


async def ramp_end(dut, mv_per_us, direction):
    """Soft start to 0.75 V at 100 A, settle, then one DVID ramp of 100 mV.
    The shadow vote is turned off (RPR_CFG.EN clear), so the main loop alone
    sets the transition. The state check of the main compensator must stay
    quiet through the whole run."""
    slew = slew_word(mv_per_us)
    plant = BuckPlant(vout=0.0, load=LOAD)
    env = Env(dut)
    env.attach_plant(plant)
    await env.start()
    await env.release_resets()
    writes = quiet() + [
        (MAP.addr("SS_SLEW"), MAX_SLEW),
        (MAP.addr("TRE_CFG"), MAP.put("TRE_CFG", "EN", 1, MAP.reset("TRE_CFG"))),
        (MAP.addr("RPR_CFG"), MAP.put("RPR_CFG", "EN", 0, MAP.reset("RPR_CFG"))),
    ]
    state_errors = []

    def state_check(env, clock):
        if env.read_net("pid_state_err") == 1:
            state_errors.append(clock)

    env.hooks.append(state_check)
    await bring_up(env, writes)
    await env.clocks(clocks_for(60e-6))

    vid = START_VID + (200 if direction == "up" else -200)
    landed = []

    def watch(env, clock):
        if not landed and env.dac_code == vid:
            landed.append(len(env.vout_trace) - 1)

    env.hooks.append(watch)
    await env.write_ok(MAP.addr("DVID_SLEW"), slew)
    await env.write_ok(MAP.addr("VID"), vid)
    await env.write_ok(MAP.addr("COMMIT"), 1)
    start = len(env.vout_trace)
    duration = 200 * VOUT_LSB / (slew / 6291 * 1e3)
    await env.clocks(clocks_for(duration + WINDOW + 2e-6))
    assert landed, "the reference did not reach the new VID"
    assert env.fault_n == 1, "a fault latched"

    target = vid * VOUT_LSB
    sign = 1 if direction == "up" else -1
    trace = env.vout_trace
    end = landed[0] + clocks_for(WINDOW)
    reached = next(index for index in range(start, end) if sign * (trace[index] - target) >= 0)
    window = trace[reached:end]
    overshoot = max(sign * (value - target) for value in window)
    counter = max(sign * (target - value) for value in window)
    outside = [index for index in range(landed[0], end) if abs(trace[index] - target) > SETTLE_BAND * target]
    settling = microseconds(outside[-1] - landed[0]) if outside else 0.0
    figures = {
        "make_target": MAKE_TARGET,
        "slew": slew,
        "direction": direction,
        "overshoot_mv": round(overshoot * 1e3, 2),
        "counter_swing_mv": round(counter * 1e3, 2),
        "settling_us": settling,
        "peak_mv": round(max(trace[start:end]) * 1e3, 2),
        "trough_mv": round(min(trace[start:end]) * 1e3, 2),
        "landed_us_after_commit": microseconds(landed[0] - start),
        "state_errors": state_errors,
    }
    write_result(BENCH, f"{direction}_{slew}", figures)
    dut._log.info(f"dvid end {direction} at {slew}: {figures}")
    assert not state_errors, f"state check fired in a fault-free run at clocks {state_errors[:5]}"
    over_limit, counter_limit, settle_limit = DVID_BOUNDS[(mv_per_us, direction == "up")]
    assert overshoot <= over_limit, f"overshoot {overshoot * 1e3:.2f} mV"
    assert counter <= counter_limit, f"counter-swing {counter * 1e3:.2f} mV"
    assert settling <= settle_limit * 1e6, f"settling {settling} us"


@cocotb.test()
async def test_fast_up_ramp_end(dut):
    """40 mV/us from 0.75 V to 0.85 V at 100 A."""
    await ramp_end(dut, 40, "up")


@cocotb.test()
async def test_fast_down_ramp_end(dut):
    """40 mV/us from 0.75 V to 0.65 V at 100 A."""
    await ramp_end(dut, 40, "down")


@cocotb.test()
async def test_slow_up_ramp_end(dut):
    """1 mV/us from 0.75 V to 0.85 V at 100 A."""
    await ramp_end(dut, 1, "up")


@cocotb.test()
async def test_slow_down_ramp_end(dut):
    """1 mV/us from 0.75 V to 0.65 V at 100 A."""
    await ramp_end(dut, 1, "down")
