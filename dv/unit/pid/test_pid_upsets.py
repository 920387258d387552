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
    random clock of an update, and three updates later one bit of another:
    each upset gives exactly one state error pulse, with the command strobe of
    the first edge 6 after it, and no other pulse is seen."""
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
        # a second upset three updates later, in any register, must give a
        # pulse of its own whatever the first left behind
        second = CHECKED_REGISTERS[rng.randrange(len(CHECKED_REGISTERS))]
        wanted = []
        made = []
        for target in (path, second):
            handle = handle_of(dut.u_pid, target)
            bit = rng.randrange(len(handle))
            offset = rng.randrange(FRAME)
            deposit_edge = bench.edges + 1 + offset

            def flip(handle=handle, bit=bit):
                bench.checking = False
                handle.value = read(handle) ^ (1 << bit)

            bench.schedule(deposit_edge, flip)
            made.append(f"{target} bit {bit} after edge {offset}")
            for _ in range(3):
                err = err_walk(rng, err, 10, 100)
                edge0s.append(bench.edges + 1)
                await random_writer_update(bench, rng, err, cfg, same)
            wanted.append((first_pulse_after(edge0s, deposit_edge), 1))
        assert bench.state_pulses == wanted, f"{made}: pulses {bench.state_pulses}, wanted {wanted}"
        seen[path] = seen.get(path, 0) + 1
    bench.checking = True
    assert set(seen) == set(CHECKED_REGISTERS)
    dut._log.info(f"{sum(seen.values())} upsets over {len(seen)} registers, each reported once")
