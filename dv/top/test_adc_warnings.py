from collections import deque

import random

import cocotb

import evr_model
from evr_env import Env, bring_up, commit
from plant_rig import write_result
from top_checks import MAP
from warn_pulses import WarnPulseMonitor

BENCH = "adc_warnings"
MAKE_TARGET = f"make test BENCH={BENCH}"
FRAME = 16
TAG_BIT = 1 << MAP.lsb("WARN", "TAG")
ADC_BIT = 1 << MAP.lsb("FAULT", "ADC")
TAG_CAUSE = 1 << MAP.lsb("ADC_CAUSE", "TAG")
# the latch may follow the valid edge of the sample that completes the count
# by one edge
LATCH_WINDOW = 1
QUIET_FRAMES = 6


def phase_cfg(installed):
    word = MAP.put("PHASE_CFG", "INSTALLED", installed, MAP.reset("PHASE_CFG"))
    return MAP.put("PHASE_CFG", "MANAGE", 0, word)


def adc_cfg(tag_limit=None):
    word = MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))
    if tag_limit is not None:
        word = MAP.put("ADC_CFG", "TAG_LIMIT", tag_limit, word)
    return word


def retagging(adc):
    """Lets the test give the next conversions of the current ADC another
    tag: each entry of adc.retag maps the phase of one start to the tag that
    comes back with its code."""
    adc.retag = deque()
    original = adc.start

    def start(clock, code, tag=0):
        due = original(clock, code, tag)
        if adc.retag and due is not None:
            new_tag = adc.retag.popleft()(tag)
            when, value, _, asked = adc.pending[-1]
            adc.pending[-1] = (when, value, new_tag & 7, asked)
        return due

    adc.start = start


async def regulating(dut, installed, tag_limit=None):
    env = Env(dut)
    env.vout_source = lambda env: env.dac_code
    retagging(env.iph)
    await env.start()
    await env.release_resets()
    await bring_up(env, [(MAP.addr("ADC_CFG"), adc_cfg(tag_limit)), (MAP.addr("PHASE_CFG"), phase_cfg(installed))])
    await env.clocks(FRAME * QUIET_FRAMES)
    return env


def replay(env, until, tag_limit=None):
    """The current ADC's starts and strobes from reset to the given edge
    through the model's checks: (WARN.TAG count, edge of the first TAG cause
    or None)."""
    checks = evr_model.AdcChecks()
    words = dict(evr_model.RegisterFile().applied.words)
    words["ADC_CFG"] = adc_cfg(tag_limit)
    cfg = evr_model.Config(words)
    adc = env.iph
    starts = deque((edge, phase) for edge, phase in adc.starts if edge <= until)
    valids = deque((edge, code, tag) for edge, code, tag, asked in adc.valids if edge <= until)
    first_cause = None
    for edge in range(0, until + 1):
        while valids and valids[0][0] == edge:
            _, code, tag = valids.popleft()
            _, _, causes = checks.valid("IPH", edge, code, cfg, tag)
            if causes & TAG_CAUSE and first_cause is None:
                first_cause = edge + 1
        checks.expire(edge, cfg)
        while starts and starts[0][0] == edge:
            checks.start("IPH", edge, starts.popleft()[1])
    return checks.tag_warnings, first_cause


async def observed_warnings(env, frames):
    """WARN.TAG polled over APB for the given frames, cleared each time it is
    seen: the clocks at which it was found set."""
    seen = []
    end = env.clock + frames * FRAME
    while env.clock < end:
        if await env.read_ok(MAP.addr("WARN")) & TAG_BIT:
            seen.append(env.clock)
            await env.write_ok(MAP.addr("WARN"), TAG_BIT)
    return seen


async def one_event(env, what, arm):
    """Arms one lost or wrong conversion and checks that it gives exactly one
    WARN.TAG, as the model does, and no fault."""
    await env.write_ok(MAP.addr("WARN"), TAG_BIT)
    assert not await env.read_ok(MAP.addr("WARN")) & TAG_BIT, f"{what}: WARN.TAG set before the event"
    before, _ = replay(env, env.clock - 4)
    arm()
    seen = await observed_warnings(env, 4)
    after, cause = replay(env, env.clock - 4)
    env.dut._log.info(f"{what}: WARN.TAG seen at clocks {seen}, model warnings {after - before}")
    assert after - before == 1, f"{what}: the model gives {after - before} warnings for this stimulus"
    assert cause is None, f"{what}: the model raises TAG at edge {cause}"
    assert len(seen) == 1, f"{what}: WARN.TAG seen set {len(seen)} times after one clear, at clocks {seen}"
    assert env.fault_n == 1 and await env.read_ok(MAP.addr("FAULT")) == 0, f"{what}: a fault latched"
    return {"what": what, "warn_clocks": seen, "model_warnings": after - before}


def next_active(installed):
    """The phase after a given one in the round-robin of the installed set."""
    phases = [k for k in range(8) if installed >> k & 1]
    return lambda tag: phases[(phases.index(tag) + 1) % len(phases)]


def drop_one(env):
    env.iph.drop_next = 1


def retag_one(env, mapping):
    env.iph.retag.append(mapping)


@cocotb.test()
async def test_one_phase_lost_and_wrong(dut):
    """One active phase, whose starts all carry tag 0: a lost conversion and
    a conversion that comes back with the tag of an idle phase each give
    exactly one WARN.TAG and no fault, also with the timeout well above the
    latency."""
    env = await regulating(dut, 0x01)
    results = []
    for round_index in range(3):
        results.append(await one_event(env, f"one phase, lost conversion {round_index}", lambda: drop_one(env)))
        await env.clocks(FRAME * 2)
    for round_index, tag in enumerate((1, 5)):
        results.append(await one_event(env, f"one phase, tag {tag} on a phase-0 conversion",
                                       lambda: retag_one(env, lambda _: tag)))
        await env.clocks(FRAME * 2)
    write_result(BENCH, "one_phase", {"make_target": MAKE_TARGET, "events": results})


@cocotb.test()
async def test_several_phases_lost_and_wrong(dut):
    """Eight active phases: a lost conversion, a wrong tag that names the next
    phase in the round-robin and one that names a phase half a rotation away
    each give exactly one WARN.TAG and no fault."""
    installed = 0xFF
    env = await regulating(dut, installed)
    results = []
    for round_index in range(2):
        results.append(await one_event(env, f"eight phases, lost conversion {round_index}", lambda: drop_one(env)))
        results.append(await one_event(env, f"eight phases, tag of the next phase {round_index}",
                                       lambda: retag_one(env, next_active(installed))))
        results.append(await one_event(env, f"eight phases, tag half a rotation away {round_index}",
                                       lambda: retag_one(env, lambda tag: tag ^ 4)))
    write_result(BENCH, "eight_phases", {"make_target": MAKE_TARGET, "events": results})


@cocotb.test()
async def test_three_phases_next_tag(dut):
    """Three active phases (0, 2 and 5): a wrong tag that names the next
    active phase, also across the wrap from 5 to 0, gives exactly one
    WARN.TAG."""
    installed = 0x25
    env = await regulating(dut, installed)
    for round_index in range(4):
        await one_event(env, f"three phases, tag of the next phase {round_index}",
                        lambda: retag_one(env, next_active(installed)))
        await env.clocks(FRAME + 2 * round_index)


async def consecutive_mismatches(dut, installed, limit, arm_many, what):
    """limit - 1 consecutive mismatches raise no fault, limit of them raise
    the ADC fault with cause TAG at the edge the model gives."""
    env = await regulating(dut, installed, tag_limit=limit)
    arm_many(env, limit - 1)
    await env.clocks(FRAME * 4)
    _, cause = replay(env, env.clock - 4, limit)
    assert cause is None, f"{what}: the model raises TAG at edge {cause} for {limit - 1} mismatches"
    assert env.fault_n == 1 and await env.read_ok(MAP.addr("FAULT")) == 0, \
        f"{what}: {limit - 1} consecutive mismatches latched a fault with TAG_LIMIT {limit}"

    since = env.clock
    arm_many(env, limit)
    for _ in range(FRAME * 4):
        await env.clocks(1)
        if env.fault_n == 0:
            break
    latch = env.clock if env.fault_n == 0 else None
    _, cause = replay(env, env.clock, limit)
    dut._log.info(f"{what}: {limit} consecutive mismatches, latch at edge {latch}, model cause at edge {cause}")
    assert cause is not None and cause > since, f"{what}: the model raises no TAG cause for {limit} mismatches"
    assert latch is not None, f"{what}: no fault for {limit} consecutive mismatches with TAG_LIMIT {limit}"
    assert cause <= latch <= cause + LATCH_WINDOW, f"{what}: fault at edge {latch}, model at edge {cause}"
    assert await env.read_ok(MAP.addr("FAULT")) == ADC_BIT
    assert await env.read_ok(MAP.addr("ADC_CAUSE")) == TAG_CAUSE


@cocotb.test()
async def test_one_phase_lost_count(dut):
    """One active phase with TAG_LIMIT 3: two lost conversions in a row count
    two mismatches, three count three and raise cause TAG."""
    def arm(env, count):
        env.iph.drop_next = count
    await consecutive_mismatches(dut, 0x01, 3, arm, "one phase, lost conversions")


@cocotb.test()
async def test_next_tag_count(dut):
    """Eight active phases with TAG_LIMIT 2: one conversion with the tag of
    the next phase counts one mismatch, two in a row count two and raise
    cause TAG."""
    def arm(env, count):
        for _ in range(count):
            retag_one(env, next_active(0xFF))
    await consecutive_mismatches(dut, 0xFF, 2, arm, "eight phases, tags of the next phase")


# current conversions with chosen faults, run twice from reset with the same
# stimulus: first the WARN.TAG pulses are recovered from irq_o under a clear
# stream, then every phase register is read in turn, and both are held to the
# model's match of the same samples

# the sample is reported in the clock after the edge that samples its strobe,
# and WARN.TAG follows one clock later
PULSE_DELAY = 1
FIRST_FAULT = 8 * 40
FAULT_LATENCY = 3
FIRST_SAMPLE_LATENCY = 9


def conversion_code(index):
    """A code that tells the conversions of one phase apart over many rounds."""
    return (index * 7) % 256 - 64


def quiet_tag_cfg():
    word = MAP.put("ADC_CFG", "XCHK_TOL", 255, MAP.reset("ADC_CFG"))
    return MAP.put("ADC_CFG", "TAG_LIMIT", 15, word)


def phase_list(installed):
    return [k for k in range(8) if installed >> k & 1]


class CurrentReplay:
    """The model's match of every current sample from one reset release on:
    (edge, code, tag, asked, conversion index, accepted, warned) each."""

    def __init__(self, env, since, first):
        checks = evr_model.AdcChecks()
        cfg = evr_model.Config(dict(evr_model.RegisterFile().applied.words, ADC_CFG=quiet_tag_cfg()))
        adc = env.iph
        starts = {}
        for edge, phase in adc.starts[first:]:
            starts.setdefault(edge, []).append(phase)
        # a strobe in flight at the reset is sampled while the core is still
        # held, up to the second edge after rst_n rises
        valids = {}
        for (edge, code, tag, asked), index in zip(adc.valids, adc.valid_index):
            if edge >= since + 2:
                valids.setdefault(edge, []).append((code, tag, asked, None if index is None else index - first))
        self.samples = []
        for edge in range(since, env.clock + 1):
            for code, tag, asked, index in valids.get(edge, ()):
                accepted, warn, _ = checks.valid("IPH", edge, code, cfg, tag)
                self.samples.append((edge, code, tag, asked, index, accepted, bool(warn & TAG_BIT)))
            checks.expire(edge, cfg)
            for phase in starts.get(edge, ()):
                checks.start("IPH", edge, phase)

    def pulses(self, since, until):
        return [edge + PULSE_DELAY for edge, *_, warned in self.samples
                if warned and since <= edge + PULSE_DELAY <= until]

    def latest(self, phase, edge):
        """The phase register as read by a transfer that ends at edge."""
        value = 0
        for when, code, tag, _, _, accepted, _ in self.samples:
            if when >= edge:
                break
            if accepted and tag == phase:
                value = code
        return value


async def release(env, faults, reset):
    """Releases the core with the faults keyed from its first current start,
    after a core reset in mid-traffic or from power-up. Returns the clock in
    which rst_n went high and the index of that first start."""
    if reset:
        env.set("rst_n", 0)
        await env.clocks(3)
        env.flush_adcs()
    else:
        await env.start()
    first = len(env.iph.starts)
    env.iph.faults = {first + index: fault for index, fault in faults.items()}
    env.iph_source = lambda env, phase: conversion_code(len(env.iph.starts) - first)
    env.set("rst_n", 1)
    env.set("presetn", 1)
    await env.clocks(1)
    return env.clock, first


async def setup_phases(env, installed, released):
    m = env.map
    writes = [(m.addr("ADC_CFG"), quiet_tag_cfg())]
    if installed != 0xFF:
        word = m.put("PHASE_CFG", "MANAGE", 0, m.put("PHASE_CFG", "INSTALLED", installed, m.reset("PHASE_CFG")))
        writes.append((m.addr("PHASE_CFG"), word))
    await env.until_clock(released + 4)
    await commit(env, writes)


async def pulse_pass(env, installed, faults, conversions, early, reset, parity):
    """WARN.TAG pulses over the given number of conversions, with the clear
    stream started on the given parity of clocks after the release."""
    released, first = await release(env, faults, reset)
    monitor = WarnPulseMonitor(env, "TAG")
    if early:
        await env.until_clock(released + 3 + parity)
    else:
        await setup_phases(env, installed, released)
        await env.clocks((env.clock - released + parity) % 2 + 1)
    await monitor.start(settle=not early)
    while len(env.iph.starts) < first + conversions:
        await env.clocks(FRAME)
    await env.clocks(FRAME * 2)
    await monitor.stop()
    return PulsePass(env, monitor, released, first)


class PulsePass:
    """One pass of the monitor with its replay, in clocks from the release."""

    def __init__(self, env, monitor, released, first):
        self.replay = CurrentReplay(env, released, first)
        seen, hidden = monitor.decode()
        self.seen = {clock - released for clock in seen}
        self.hidden = {clock - released for clock in hidden}
        self.since = monitor.since - released
        self.until = monitor.until - 2 - released
        self.released = released
        self.expected = [clock - released for clock in self.replay.pulses(monitor.since, monitor.until - 2)]
        self.strobes = {edge + PULSE_DELAY - released for edge, *_ in self.replay.samples}
        self.samples = [(edge - released,) + tuple(rest) for edge, *rest in self.replay.samples]

    def undecided(self):
        return sorted(clock for clock in self.hidden if clock in self.strobes)


async def read_pass(env, installed, faults, conversions, early=False):
    """After a core reset: every active phase register read in turn over the
    same conversions."""
    released, first = await release(env, faults, reset=True)
    if not early:
        await setup_phases(env, installed, released)
    else:
        await env.until_clock(released + 3)
    m = env.map
    # one round of reads stays queued behind the one on the bus, so the reads
    # follow each other with no idle clock
    def round_of_reads():
        return [env.apb.submit(False, m.iph_addr(phase)) for phase in phase_list(installed)]

    reads = []
    current = round_of_reads()
    while len(env.iph.starts) < first + conversions:
        following = round_of_reads()
        await current[-1].done.wait()
        reads += current
        current = following
    await current[-1].done.wait()
    reads += current
    await env.clocks(FRAME * 2)
    return released, first, reads


def check_pulses(env, passes, what):
    """The pulses seen against the model's, clock by clock. A clock right
    after a pulse that a pass cannot tell is taken from a pass whose clear
    stream has the other parity, which must see the same stimulus."""
    first = passes[0]
    since = max(one.since for one in passes)
    until = min(one.until for one in passes)
    for other in passes[1:]:
        differ = next((pair for pair in zip(first.samples, other.samples) if pair[0] != pair[1]), None)
        assert differ is None and len(other.samples) == len(first.samples), \
            f"{what}: the passes saw different current samples, first {differ}"
    seen = []
    undecided = []
    for clock in range(since, until + 1):
        told = [clock in one.seen for one in passes if clock not in one.hidden]
        assert len(set(told)) <= 1, f"{what}: the passes disagree on a pulse in clock {clock} after the release"
        if told:
            if told[0]:
                seen.append(clock)
        elif clock in first.strobes:
            undecided.append(clock)
    expected = [clock for clock in first.expected if since <= clock <= until]
    env.dut._log.info(f"{what}: {len(seen)} WARN.TAG pulses seen in {len(passes)} passes, model "
                      f"{len(expected)}, {len(undecided)} clocks at a sample left undecided")
    assert not undecided, f"{what}: no pulse can be told in clocks {undecided[:8]} after the release"
    extra = sorted(set(seen) - set(expected))
    missing = sorted(set(expected) - set(seen))
    assert seen == expected, f"{what}: WARN.TAG pulses in clocks after the release that the model has not " \
                             f"{extra[:8]}, model pulses not seen {missing[:8]}"
    return [clock + first.released for clock in seen]


def check_reads(env, replay, reads, what):
    """Every phase register read against the model's latest accepted sample
    of that phase; returns the accepted samples that the reads saw and all
    accepted samples of the phases read between the first and the last read.
    A sample that the next one of its phase replaces within one round of
    reads is not seen."""
    addresses = {env.map.iph_addr(k): k for k in range(8)}
    mismatches = []
    seen = set()
    for transfer in reads:
        phase = addresses[transfer.address]
        expected = replay.latest(phase, transfer.edge)
        if transfer.pslverr or transfer.prdata != expected & 0xFFFFFFFF:
            mismatches.append(f"IPH{phase} read at edge {transfer.edge}: "
                              f"{evr_model.signed(transfer.prdata, 32)}, model {expected}")
        seen.add((phase, expected))
    start = reads[0].edge
    end = reads[-1].edge
    phases = {addresses[transfer.address] for transfer in reads}
    accepted = [(tag, code) for edge, code, tag, _, _, ok, _ in replay.samples
                if ok and start <= edge < end and tag in phases]
    covered = sum(1 for sample in accepted if sample in seen)
    env.dut._log.info(f"{what}: {len(reads)} phase reads, {len(mismatches)} differ from the model, "
                      f"{covered} of {len(accepted)} accepted samples read")
    assert not mismatches, f"{what}:\n" + "\n".join(mismatches[:10])
    return covered, len(accepted)


def fault_rows(replay, faults, phases, conversions):
    """Per fault on the model: its warnings, the warnings that the required
    behaviour gives (one for a lost or wrong conversion, none for a late
    one), and the samples from one round after it on that the match gives to
    another start or refuses."""
    indices = sorted(faults)
    rows = []
    for position, index in enumerate(indices):
        end = indices[position + 1] if position + 1 < len(indices) else conversions
        window = [sample for sample in replay.samples if sample[4] is not None and index <= sample[4] < end]
        warned = sum(1 for sample in window if sample[6])
        required = 0 if faults[index][0] == "late" else 1
        wrong = [sample[4] for sample in window
                 if sample[4] >= index + phases and not (sample[5] and sample[2] == sample[3])]
        rows.append({"conversion": index, "fault": list(faults[index]), "model_warnings": warned,
                     "required_warnings": required, "wrong_after_a_round": wrong})
    return rows


def pulse_rows(rows, replay, seen, conversions):
    """The pulses seen, counted per fault by the conversion whose sample
    raised each."""
    by_clock = {edge + PULSE_DELAY: index for edge, _, _, _, index, _, _ in replay.samples}
    counts = {}
    for clock in seen:
        index = by_clock.get(clock)
        counts[index] = counts.get(index, 0) + 1
    starts = [row["conversion"] for row in rows]
    for position, row in enumerate(rows):
        end = starts[position + 1] if position + 1 < len(starts) else conversions
        row["seen_warnings"] = sum(count for index, count in counts.items()
                                   if index is not None and row["conversion"] <= index < end)
    return rows


def requirement_failures(rows):
    return [row for row in rows if row["wrong_after_a_round"]
            or row["required_warnings"] is not None and row["model_warnings"] != row["required_warnings"]]


async def fault_scenario(dut, installed, faults, conversions, what, early=False):
    """Both passes of one set of faults; the rows per fault."""
    phases = len(phase_list(installed))
    latency = FIRST_SAMPLE_LATENCY if early else FAULT_LATENCY
    env = Env(dut, latencies={"IPH": latency})
    passes = [await pulse_pass(env, installed, faults, conversions, early, reset=False, parity=0)]
    if passes[0].undecided():
        passes.append(await pulse_pass(env, installed, faults, conversions, early, reset=True, parity=1))
    replay = passes[0].replay
    rows = fault_rows(replay, faults, phases, conversions)
    seen = check_pulses(env, passes, f"{what}, pulses")
    rows = pulse_rows(rows, replay, seen, conversions)

    released, first, reads = await read_pass(env, installed, faults, conversions, early)
    replay_reads = CurrentReplay(env, released, first)
    covered, accepted = check_reads(env, replay_reads, reads, f"{what}, phase registers")
    assert env.iph.faults == {}, f"{what}: faults {sorted(env.iph.faults)} never reached"
    return rows, {"covered": covered, "accepted": accepted}


def random_faults(seed, phases, count):
    """Lost, late and wrong-tagged conversions, each more than two rounds of
    the active phases after the one before."""
    rng = random.Random(seed)
    faults = {}
    index = FIRST_FAULT
    for _ in range(count):
        index += rng.randrange(2 * phases + 2, 5 * phases + 8)
        kind = rng.choice(("lost", "late", "tag"))
        if kind == "lost":
            faults[index] = ("lost",)
        elif kind == "late":
            faults[index] = ("late", rng.randrange(1, 7))
        elif phases > 1 and rng.random() < 0.5:
            faults[index] = ("tag_back", rng.randrange(1, phases))
        else:
            faults[index] = ("tag_xor", rng.randrange(1, 8))
    return faults, index + 3 * phases + 8


def report(dut, name, what, rows, reads, required=True):
    """Writes the rows per fault. With required, the model's match must also
    meet the required behaviour at every fault; the random runs leave that
    to the model bench and only record it."""
    failing = requirement_failures(rows)
    write_result(BENCH, name, {"make_target": MAKE_TARGET, "faults": rows, "phase_reads": reads,
                               "requirement_failures": failing})
    dut._log.info(f"{what}: {len(rows)} faults, {sum(row['seen_warnings'] for row in rows)} pulses seen, "
                  f"{reads['covered']} of {reads['accepted']} accepted samples read, "
                  f"{len(failing)} faults where the model misses the required behaviour")
    assert not required or not failing, f"{what}: the model's match misses the required behaviour at {failing[:4]}"


def lost_then_tag_of_lost(phases):
    """Lost conversions, each followed by a sample whose tag names the phase
    of the lost start, spaced by several rounds."""
    faults = {}
    for number in range(4):
        index = FIRST_FAULT + number * (4 * phases + 8)
        faults[index] = ("lost",)
        faults[index + 1] = ("tag_back", 1)
    return faults, FIRST_FAULT + 4 * (4 * phases + 8)


@cocotb.test()
async def test_lost_then_tag_of_lost_phase(dut):
    """After a lost conversion the next sample comes back with the tag of the
    lost start, at eight phases: the model's match is back on the right start
    within one round, every phase register read equals the model, and the
    WARN.TAG pulses equal the model's. The pair looks like a sample two
    clocks late followed by a lost one, so no warning count is required of
    the model here."""
    faults, conversions = lost_then_tag_of_lost(8)
    rows, reads = await fault_scenario(dut, 0xFF, faults, conversions, "lost then tag of the lost phase, eight")
    report(dut, "lost_then_tag_of_lost_eight", "eight phases", merge_pairs(rows), reads)


def merge_pairs(rows):
    """One row per lost start and its wrongly tagged follower."""
    merged = []
    for row in rows:
        if row["fault"][0] == "tag_back" and merged and merged[-1]["conversion"] == row["conversion"] - 1:
            pair = merged[-1]
            pair["fault"] = pair["fault"] + row["fault"]
            pair["model_warnings"] += row["model_warnings"]
            pair["seen_warnings"] += row["seen_warnings"]
            pair["required_warnings"] = None
            pair["wrong_after_a_round"] = row["wrong_after_a_round"]
        else:
            merged.append(dict(row))
    return merged


@cocotb.test()
async def test_lost_then_tag_of_lost_phase_two(dut):
    """The same at two active phases (1 and 6)."""
    faults, conversions = lost_then_tag_of_lost(2)
    rows, reads = await fault_scenario(dut, 0x42, faults, conversions, "lost then tag of the lost phase, two")
    report(dut, "lost_then_tag_of_lost_two", "two phases", merge_pairs(rows), reads)


@cocotb.test()
async def test_random_faults_eight_phases(dut):
    """Random lost, late and wrong-tagged conversions on a fixed seed at eight
    phases: every pulse, counted per fault, and every phase register read
    against the model."""
    faults, conversions = random_faults(4711, 8, 60)
    rows, reads = await fault_scenario(dut, 0xFF, faults, conversions, "random faults, eight phases")
    report(dut, "random_eight", "random faults, eight phases", rows, reads, required=False)


@cocotb.test()
async def test_random_faults_two_phases(dut):
    """The same at two active phases (2 and 5) on another seed."""
    faults, conversions = random_faults(4712, 2, 60)
    rows, reads = await fault_scenario(dut, 0x24, faults, conversions, "random faults, two phases")
    report(dut, "random_two", "random faults, two phases", rows, reads, required=False)


async def first_sample(dut, fault, name):
    rows, reads = await fault_scenario(dut, 0xFF, {0: fault}, 8 * 6, f"first sample after reset, {name}", early=True)
    report(dut, f"first_sample_{name}", f"first sample after reset, {name}", rows, reads)


@cocotb.test()
async def test_first_sample_wrong_tag(dut):
    """The first current sample after reset comes back with a wrong tag, from
    power-up and after a core reset in mid-traffic, at eight phases: one
    pulse, the match on the right start within one round and every phase
    register read against the model."""
    await first_sample(dut, ("tag_xor", 3), "wrong_tag")


@cocotb.test()
async def test_first_conversion_lost(dut):
    """The first current conversion after reset is lost, from power-up and
    after a core reset in mid-traffic, at eight phases, as above."""
    await first_sample(dut, ("lost",), "lost")


def late_by_rounds(phases, lates):
    """Single late conversions, each followed by ones that come back one
    clock apart, spaced by several rounds."""
    faults = {}
    index = FIRST_FAULT
    for late in lates:
        index += 4 * phases + 8
        faults[index] = ("late", late)
    return faults, index + 4 * phases + 8


@cocotb.test()
async def test_late_by_whole_rounds_two_phases(dut):
    """At two active phases (1 and 6), conversions 4 and 8 clocks late, which
    is one and two whole rounds: no WARN.TAG, every sample on its own phase
    from one round after the late one, and every phase register read
    against the model."""
    faults, conversions = late_by_rounds(2, (4, 8, 4, 8))
    rows, reads = await fault_scenario(dut, 0x42, faults, conversions, "late by whole rounds, two phases")
    report(dut, "late_whole_rounds_two", "late by whole rounds, two phases", rows, reads)


@cocotb.test()
async def test_late_by_whole_rounds_four_phases(dut):
    """The same at four active phases (0 to 3) with conversions 8 clocks late."""
    faults, conversions = late_by_rounds(4, (8, 8, 8))
    rows, reads = await fault_scenario(dut, 0x0F, faults, conversions, "late by whole rounds, four phases")
    report(dut, "late_whole_rounds_four", "late by whole rounds, four phases", rows, reads)


@cocotb.test()
async def test_late_conversion_one_phase(dut):
    """One active phase (3): conversions 2, 4, 6 and 8 clocks late hold the
    verdict of their sample and count nothing, and every later sample lands
    on its own start."""
    faults, conversions = late_by_rounds(1, (2, 4, 6, 8))
    rows, reads = await fault_scenario(dut, 0x08, faults, conversions, "late conversion, one phase")
    report(dut, "late_one_phase", "late conversion, one phase", rows, reads)


def hold_tag(adc, phase, value):
    """From now on every conversion of the given phase comes back with the
    given tag."""
    original = adc.start

    def start(clock, code, tag=0):
        due = original(clock, code, tag)
        if tag == phase and due is not None:
            when, returned, _, asked = adc.pending[-1]
            adc.pending[-1] = (when, returned, value, asked)
        return due

    adc.start = start


async def stuck_tag(dut, installed, phase, value, what):
    """The tag of one phase stuck at the value of another: the samples of the
    other phases keep clearing the consecutive count, and the count of the
    stuck phase raises cause TAG within TAG_LIMIT of its rounds, at the edge
    the model gives."""
    env = await regulating(dut, installed)
    limit = max(MAP.get("ADC_CFG", "TAG_LIMIT", adc_cfg()), 1)
    first = len(env.iph.valids)
    since = env.clock
    hold_tag(env.iph, phase, value)
    for _ in range(FRAME * (limit + 4)):
        await env.clocks(1)
        if env.fault_n == 0:
            break
    latch = env.clock if env.fault_n == 0 else None
    _, cause = replay(env, env.clock)
    stuck = [edge for edge, _, tag, asked in env.iph.valids[first:] if asked == phase and tag == value]
    dut._log.info(f"{what}: {len(stuck)} stuck samples, latch at edge {latch}, model cause at edge {cause}")
    assert len(stuck) >= limit, f"{what}: only {len(stuck)} samples of phase {phase} came back"
    bound = stuck[limit - 1] + 1
    assert cause is not None and since < cause <= bound, \
        f"{what}: model cause at edge {cause}, the sample that completes TAG_LIMIT rounds at edge {bound - 1}"
    assert latch is not None, f"{what}: no fault by edge {env.clock}, model cause at edge {cause}"
    assert cause <= latch <= cause + LATCH_WINDOW, f"{what}: fault at edge {latch}, model at edge {cause}"
    assert await env.read_ok(MAP.addr("FAULT")) == ADC_BIT
    assert await env.read_ok(MAP.addr("ADC_CAUSE")) == TAG_CAUSE


@cocotb.test()
async def test_stuck_tag_two_phases(dut):
    """Two active phases (0 and 1), the tag of phase 1 stuck at 0."""
    await stuck_tag(dut, 0x03, 1, 0, "two phases, tag of phase 1 stuck at 0")


@cocotb.test()
async def test_stuck_tag_eight_phases(dut):
    """Eight active phases, the tag of phase 1 stuck at 0."""
    await stuck_tag(dut, 0xFF, 1, 0, "eight phases, tag of phase 1 stuck at 0")
