import cocotb

from test_pid import (
    CHECKED_REGISTERS,
    FRAME,
    Bench,
    NextBank,
    err_walk,
    first_pulse_after,
    handle_of,
    random_cfg,
    random_writer_update,
    read,
)


@cocotb.test()
async def test_state_check_sees_upsets(dut):
    """One bit of one checked register (or of a parity bit) inverted in a
    random clock of an update: exactly one state error pulse follows, with the
    command strobe of the first edge 6 after the upset, and none before it."""
    bench = Bench(dut, 31)
    rng = bench.rng
    await bench.start()
    seen = {}
    for trial in range(3 * len(CHECKED_REGISTERS)):
        path = CHECKED_REGISTERS[trial % len(CHECKED_REGISTERS)]
        await bench.reset(3)
        bench.checking = True
        bench.state_pulses = []
        cfg = random_cfg(rng, "tame")
        same = NextBank(cfg.kp, cfg.imax, cfg.imin)
        err = rng.randint(-40, 40)
        edge0s = []
        for _ in range(3):
            err = err_walk(rng, err, 10, 100)
            edge0s.append(bench.edges + 1)
            await random_writer_update(bench, rng, err, cfg, same)
        handle = handle_of(dut.u_pid, path)
        width = len(handle)
        bit = rng.randrange(width)
        offset = rng.randrange(FRAME)
        deposit_edge = bench.edges + 1 + offset

        def flip():
            bench.checking = False
            value = read(handle)
            handle.value = value ^ (1 << bit)

        bench.schedule(deposit_edge, flip)
        for _ in range(3):
            err = err_walk(rng, err, 10, 100)
            edge0s.append(bench.edges + 1)
            await random_writer_update(bench, rng, err, cfg, same)
        want = first_pulse_after(edge0s, deposit_edge)
        assert bench.state_pulses == [(want, 1)], (
            f"{path} bit {bit} inverted after edge {offset}: pulses {bench.state_pulses}, wanted one at {want}"
        )
        seen[path] = seen.get(path, 0) + 1
    bench.checking = True
    assert set(seen) == set(CHECKED_REGISTERS)
    dut._log.info(f"{sum(seen.values())} upsets over {len(seen)} registers, each reported once")
