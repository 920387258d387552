import random

import cocotb

import evr_model
from evr_env import Env, LoopCheck, bench_parameters, bring_up, commit

PARAMS = bench_parameters()
HAS_RPR = bool(PARAMS.get("EVR_HAS_RPR", 1))
HAS_TRE = bool(PARAMS.get("EVR_HAS_TRE", 1))
STATIC_LIVE = ("ID", "BUILD", "CTRL", "IRQ_FAULT_EN", "IRQ_WARN_EN", "TLM_CTRL", "COMMIT")
# every ADC answers at the longest latency the default timeout allows, which
# leaves the first dozen clocks after a reset free of captures
SLOW_ADCS = {"ERR": 12, "VOUT": 12, "VIN": 12, "IPH": 12, "TEMP": 12}


def make_env(dut, latencies=None):
    env = Env(dut, latencies=latencies)
    env.map = env.map.__class__(env.phases, HAS_RPR, HAS_TRE)
    return env


async def started(dut, latencies=None):
    env = make_env(dut, latencies)
    await env.start()
    await env.release_resets()
    return env


def left_out(register):
    """Registers of a unit that the build leaves out read 0 and ignore writes."""
    name = register.name
    if not HAS_RPR and (register.group == "shadow" or name.startswith("RPR_")):
        return True
    return not HAS_TRE and name.startswith("TRE_")


def expected_reset(register):
    return 0 if left_out(register) else register.reset


def is_static(register):
    return register.group in ("committed", "bank", "shadow") or register.name in STATIC_LIVE


def mismatch(register, seen, expected):
    return f"{register.name} at {register.address:#05x}: read {seen:#010x}, expected {expected:#010x}"


@cocotb.test()
async def test_reset_values(dut):
    """Every register's reset value. Live registers are read in the clocks
    right after a core reset, before the first conversion returns."""
    env = await started(dut, SLOW_ADCS)
    m = env.map
    errors = []
    live = [register for register in sorted(m.spec.values(), key=lambda r: r.address) if not is_static(register)]
    batch = 5
    for first in range(0, len(live), batch):
        _, released = await env.core_reset()
        transfers = [env.apb.submit(False, register.address, access_clock=released + 2 + 2 * k)
                     for k, register in enumerate(live[first:first + batch])]
        for transfer in transfers:
            await transfer.done.wait()
        first_capture = min([valid[0] for adc in env.adcs for valid in adc.valids if valid[0] > released] or [1 << 30])
        for register, transfer in zip(live[first:first + batch], transfers):
            assert transfer.edge < first_capture, "a conversion returned before the reset-window reads ended"
            if transfer.pslverr:
                errors.append(f"{register.name} at {register.address:#05x}: pslverr")
            elif transfer.prdata != expected_reset(register):
                errors.append(mismatch(register, transfer.prdata, expected_reset(register)))
    for register in sorted(m.spec.values(), key=lambda r: r.address):
        if not is_static(register):
            continue
        transfer = await env.read(register.address)
        if transfer.pslverr:
            errors.append(f"{register.name} at {register.address:#05x}: pslverr")
        elif transfer.prdata != expected_reset(register):
            errors.append(mismatch(register, transfer.prdata, expected_reset(register)))
    dut._log.info(f"{len(m.spec)} registers read, map overlaps left to the first owner: {m.conflicts}")
    assert not errors, f"{len(errors)} reset values differ:\n" + "\n".join(errors)


@cocotb.test()
async def test_access_types(dut):
    """RW fields hold what is written and undefined bits read 0, RO ignores
    writes, COMMIT reads PENDING, shadow addresses read the shadow set."""
    env = await started(dut)
    env.vout_source = lambda env: 1500
    m = env.map
    rng = random.Random(3)
    errors = []
    await env.clocks(64)
    for register in sorted(m.spec.values(), key=lambda r: r.address):
        name = register.name
        if register.access == "RW":
            if register.group == "shadow":
                continue
            mask = 0 if left_out(register) else register.mask
            if name == "TLM_CTRL":
                mask &= ~m.by_name["TLM_CTRL"].field("CLEAR").mask
            if name == "CTRL":
                patterns = (0xFFFFFFFF, 0)
            else:
                patterns = (0xFFFFFFFF, rng.getrandbits(32), 0)
            for pattern in patterns:
                transfer = await env.write(register.address, pattern)
                seen = await env.read(register.address)
                if transfer.pslverr or seen.pslverr:
                    errors.append(f"{name}: pslverr on {pattern:#x}")
                elif seen.prdata != pattern & mask:
                    errors.append(f"{name}: wrote {pattern:#010x}, read {seen.prdata:#010x}, mask {mask:#010x}")
            await env.write(register.address, register.reset)
        elif register.access == "RO":
            if name == "TIMESTAMP":
                continue
            before = await env.read(register.address)
            transfer = await env.write(register.address, ~before.prdata)
            after = await env.read(register.address)
            if transfer.pslverr or before.pslverr or after.pslverr:
                errors.append(f"{name}: pslverr on a read-only access")
            elif after.prdata != before.prdata:
                errors.append(f"{name}: read-only value moved from {before.prdata:#x} to {after.prdata:#x} on a write")
    # write-only COMMIT reads PENDING
    commit_address = m.addr("COMMIT")
    await env.write(commit_address, 0xFFFFFFFE)
    if (await env.read(commit_address)).prdata != 0:
        errors.append("COMMIT: a write without GO set PENDING")
    await env.write(commit_address, 1)
    if (await env.read(commit_address)).prdata != 1:
        errors.append("COMMIT: PENDING not set by GO")
    await env.clocks(40)
    if (await env.read(commit_address)).prdata != 0:
        errors.append("COMMIT: PENDING still set two frames after GO")
    assert not errors, f"{len(errors)} access errors:\n" + "\n".join(errors)


@cocotb.test()
async def test_w1c_registers(dut):
    """WARN and FAULT bits clear on a write of one and ignore a write of zero."""
    env = await started(dut)
    m = env.map
    range_bit = 1 << m.lsb("WARN", "RANGE")
    warn = m.addr("WARN")
    fault = m.addr("FAULT")
    # vout 0 while off sets RANGE
    await env.clocks(64)
    assert (await env.read_ok(warn)) & range_bit, "WARN.RANGE not set by a Vout code of 0"
    env.vout_source = lambda env: 1500
    await env.clocks(40)
    await env.write_ok(warn, 0)
    assert (await env.read_ok(warn)) & range_bit, "WARN.RANGE cleared by a write of 0"
    await env.write_ok(warn, range_bit)
    assert (await env.read_ok(warn)) & range_bit == 0, "WARN.RANGE not cleared by a write of 1"
    # over-temperature latches with enable low and clears by a write of one
    ot_bit = 1 << m.lsb("FAULT", "OT")
    env.temp_code = 700
    await env.until(lambda: env.fault_n == 0, 200, "over-temperature latch")
    env.temp_code = 260
    await env.clocks(40)
    assert await env.read_ok(fault) == ot_bit
    await env.write_ok(fault, ot_bit ^ 0x7FF)
    assert await env.read_ok(fault) == ot_bit, "FAULT.OT cleared by a write of 0 to it"
    await env.write_ok(fault, ot_bit)
    assert await env.read_ok(fault) == 0, "FAULT.OT not cleared by a write of 1 with enable low"
    await env.clocks(2)
    assert env.fault_n == 1


@cocotb.test()
async def test_pslverr_decode(dut):
    """Unmapped and misaligned addresses answer with PSLVERR and have no effect."""
    env = await started(dut)
    m = env.map
    errors = []
    unmapped = [address for address in range(0, 4096, 4) if address not in m.spec]
    for address in unmapped:
        for write in (False, True):
            transfer = await (env.write(address, 0xFFFFFFFF) if write else env.read(address))
            if transfer.pslverr != 1:
                errors.append(f"{'write' if write else 'read'} of unmapped {address:#05x}: no pslverr")
    for register in sorted(m.spec.values(), key=lambda r: r.address):
        for offset in (1, 2, 3):
            transfer = await env.read(register.address + offset)
            if transfer.pslverr != 1:
                errors.append(f"read of {register.address + offset:#05x}: no pslverr")
        if register.access == "RW" and register.group != "shadow":
            transfer = await env.write(register.address + 1, register.reset ^ register.mask)
            after = await env.read(register.address)
            if transfer.pslverr != 1:
                errors.append(f"write of {register.address + 1:#05x}: no pslverr")
            if after.prdata != expected_reset(register):
                errors.append(f"misaligned write changed {register.name} to {after.prdata:#x}")
    dut._log.info(f"{len(unmapped)} unmapped word addresses tried")
    outside = env.apb.prdata_outside_reads
    assert not outside, f"prdata not 0 outside the access phase of a read in {len(outside)} clocks: {outside[:5]}"
    assert not errors, f"{len(errors)} decode errors, first ones:\n" + "\n".join(errors[:20])


def next_edge0(env, after):
    """The first edge 0 later than the given edge, from the error strobes the
    testbench drives (one per 16-clock frame)."""
    due = [entry[2] for entry in env.errors_fed if entry[2] is not None]
    edge = due[-1]
    while edge <= after:
        edge += 16
    return edge


@cocotb.test()
async def test_shadow_write_while_pending(dut):
    """Writes in the committed range are refused while a commit is pending,
    also in the clock in which it lands; a second COMMIT is ignored."""
    env = await started(dut)
    m = env.map
    vid = m.addr("VID")
    kp = m.bank_addr(7, "KP")
    await env.clocks(40)
    for trial in range(6):
        await env.write_ok(vid, 1000 + trial)
        edge0 = next_edge0(env, env.clock + 14)
        go = env.apb.submit(True, m.addr("COMMIT"), 1, access_clock=edge0 - 10)
        second = env.apb.submit(True, m.addr("COMMIT"), 1, access_clock=edge0 - 8)
        refused = env.apb.submit(True, kp if trial % 2 else m.shadow_coef_addr(0, "KP"), 1234,
                                 access_clock=edge0 - 6)
        pending = env.apb.submit(False, m.addr("COMMIT"), access_clock=edge0 - 3)
        landing = env.apb.submit(True, vid, 77, access_clock=edge0 - 1)
        after = env.apb.submit(True, vid, 88, access_clock=edge0 + 1)
        cleared = env.apb.submit(False, m.addr("COMMIT"), access_clock=edge0 + 3)
        readback = env.apb.submit(False, vid, access_clock=edge0 + 5)
        await readback.done.wait()
        assert go.pslverr == 0 and second.pslverr == 0, "COMMIT answered with pslverr"
        assert refused.pslverr == 1, f"{refused}: shadow write accepted while pending"
        assert pending.prdata == 1, "PENDING not set"
        assert landing.pslverr == 1, f"{landing}: shadow write accepted at the landing edge {edge0}"
        assert after.pslverr == 0, f"{after}: shadow write refused after the landing at {edge0}"
        assert cleared.prdata == 0, "PENDING still set after the landing (a second COMMIT was not ignored)"
        assert readback.prdata == 88
        assert await env.read_ok(kp) == m.reset("BANK7_KP"), "a refused write changed the shadow"
        await env.clocks(3 + trial)


@cocotb.test()
async def test_commit_atomicity(dut):
    """A commit of several coefficients reaches the compensator on one update:
    every command is compared with the model, which switches them together
    one update after the landing."""
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    await env.start()
    await env.release_resets()
    m = env.map
    await bring_up(env, [(m.addr("ADC_CFG"), m.put("ADC_CFG", "XCHK_TOL", 255, m.reset("ADC_CFG")))])
    pattern = [30, -10, 25, -5, 40, 0, 12, -12]
    changes = [
        {"KP": 8000, "KD": 40000, "UMAX": 9000, "KI": 12000, "ALPHA": 60000},
        {"KP": 20000, "KD": 90000, "UMAX": 26000, "KI": 30000, "ALPHA": 90000},
        {"KP": 3000, "KD": 10000, "UMAX": 4000, "KI": 200, "ALPHA": 100000},
    ]
    for change in changes:
        env.err_script.extend(pattern * 4)
        await env.clocks(16 * 8)
        writes = [(m.bank_addr(7, word), value) for word, value in change.items()]
        await commit(env, writes)
        await env.clocks(16 * 24)
    check = LoopCheck(env, evr_model.Controller())
    check.run()
    assert not check.mismatches and not check.apb_mismatches, check.report()
    duties = [observed[0] for _, observed in check.results if observed]
    assert len(set(duties)) > 8, "the commits did not move the command"


@cocotb.test()
async def test_w1c_same_clock_event(dut):
    """A write of one to a WARN bit in the clock of a new event for it leaves
    the bit set. Every clock of the frame is tried: a clear followed by a read
    two clocks later must find the bit set for exactly two of the sixteen
    offsets (event at the clear edge and one edge later)."""
    env = await started(dut)
    m = env.map
    rail = 1 << m.lsb("WARN", "ERR_RAIL")
    warn = m.addr("WARN")
    env.err_default = lambda env: 255
    await env.clocks(80)
    seen = []
    for offset in range(16):
        edge0 = next_edge0(env, env.clock + 10)
        clear = env.apb.submit(True, warn, rail, access_clock=edge0 + offset - 1)
        read = env.apb.submit(False, warn, access_clock=edge0 + offset + 1)
        await read.done.wait()
        assert clear.pslverr == 0
        seen.append(read.prdata & rail)
        await env.clocks(7)
    pattern = "".join("1" if bit else "0" for bit in seen)
    dut._log.info(f"ERR_RAIL after a clear at edge 0 + k, k = 0..15: {pattern}")
    assert pattern.count("1") == 2 and "11" in pattern + pattern[0], \
        f"expected two neighbouring offsets with the bit kept, saw {pattern}"


@cocotb.test()
async def test_irq_timing(dut):
    """irq_o follows the enabled FAULT and WARN bits one clock after a change."""
    env = await started(dut)
    m = env.map
    range_bit = 1 << m.lsb("WARN", "RANGE")
    await env.clocks(64)
    assert env.irq == 0
    enable = await env.write_ok(m.addr("IRQ_WARN_EN"), range_bit)
    await env.clocks(3)
    edge = enable.edge
    assert env.pins_at(edge)[4] == 0, "irq_o rose in the clock of the enable write"
    assert env.pins_at(edge + 1)[4] == 1, "irq_o not high one clock after the enable write"
    env.vout_source = lambda env: 1500
    await env.clocks(40)
    clear = await env.write_ok(m.addr("WARN"), range_bit)
    await env.clocks(3)
    assert env.pins_at(clear.edge)[4] == 1
    assert env.pins_at(clear.edge + 1)[4] == 0, "irq_o not low one clock after the clear"
    await env.write_ok(m.addr("IRQ_FAULT_EN"), 1 << m.lsb("FAULT", "OT"))
    env.temp_code = 700
    await env.until(lambda: env.fault_n == 0, 200, "over-temperature latch")
    latch = env.clock
    await env.clocks(3)
    assert env.pins_at(latch)[4] == 0, "irq_o rose together with fault_n_o"
    assert env.pins_at(latch + 1)[4] == 1, "irq_o not high one clock after the FAULT bit"
