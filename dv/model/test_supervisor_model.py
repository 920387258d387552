import random

import pytest

import supervisor_model as s

# x^32 + x^26 + x^23 + x^22 + x^16 + x^12 + x^11 + x^10 + x^8 + x^7 + x^5 + x^4 + x^2 + x + 1
POLYNOMIAL_TERMS = (32, 26, 23, 22, 16, 12, 11, 10, 8, 7, 5, 4, 2, 1, 0)


def polynomial_step(state, word):
    """One MISR step as polynomial arithmetic over GF(2): state times x,
    reduced modulo the polynomial, plus the word."""
    modulus = sum(1 << term for term in POLYNOMIAL_TERMS)
    product = state << 1
    if product >> 32 & 1:
        product ^= modulus
    return product ^ word


def test_misr_matches_polynomial():
    rng = random.Random(5)
    state = s.MISR_SEED
    reference = s.MISR_SEED
    for _ in range(500):
        word = rng.getrandbits(32)
        state = s.misr_step(state, word)
        reference = polynomial_step(reference, word)
        assert state == reference
    assert s.signature([]) == 0xFFFFFFFF


def test_signature_sees_one_bit():
    words = [s.MISR_SEED ^ k for k in range(44)]
    base = s.signature(words)
    for index in range(44):
        for bit in (0, 13, 31):
            changed = list(words)
            changed[index] ^= 1 << bit
            assert s.signature(changed) != base


def test_sets_and_pass_length():
    default = s.ConfigImage(True)
    minimal = s.ConfigImage(False, False)
    assert [len(words) for words in default.addresses] == [44] + [14] * 9
    assert [len(words) for words in minimal.addresses] == [44] + [9] * 9
    assert default.pass_length == 170 and minimal.pass_length == 125
    assert default.addresses[0][0] == 0x100 and default.addresses[0][-1] == 0x1AC
    assert default.locate(0x124) == (0, 9)
    # the shadow and transient registers of the global set enter as 0 in the minimal build
    rpr_cfg = default.locate(s.MAP.addr("RPR_CFG"))
    tre_cfg = default.locate(s.MAP.addr("TRE_CFG"))
    assert default.copy_a[0][rpr_cfg[1]] != 0 and minimal.copy_a[0][rpr_cfg[1]] == 0
    assert default.copy_a[0][tre_cfg[1]] != 0 and minimal.copy_a[0][tre_cfg[1]] == 0


@pytest.mark.parametrize("coefficient,lower,upper", [
    (0, 0, 0), (256, 1, 1), (257, 1, 2), (2162, 8, 9), (0x1FFFF, 511, 511),
    (0x3FFFF, -1, 0), (0x20000, -512, -512), (0x3FF00, -1, -1)])
def test_derived_pair(coefficient, lower, upper):
    pair = s.derived_pair(coefficient)
    assert pair & 0x3FF == lower & 0x3FF
    assert pair >> 16 == upper & 0x3FF


def test_scrub_verdicts():
    image = s.ConfigImage(True)
    words = image.copy_a[0]
    upset = list(words)
    upset[9] ^= 1 << 10
    other = list(words)
    other[9] ^= 1 << 3
    assert image.scrub_set(0) == "none"
    assert image.scrub_set(0, upset, words) == "rewrite_a"
    assert image.scrub_set(0, words, upset) == "rewrite_b"
    assert image.scrub_set(0, upset, other) == "fault"
    image.stored[0] ^= 1
    assert image.scrub_set(0) == "rewrite_signature"
    assert image.apply(0, "rewrite_signature")
    assert image.scrub_set(0) == "none"


def test_commit_rederives_pairs():
    image = s.ConfigImage(True)
    kp = s.MAP.bank_addr(3, "KP")
    image.commit([(kp, 5000)])
    number, index = image.locate(kp)
    assert image.copy_a[number][index] == 5000
    assert image.copy_a[number][len(s.BANK_WORDS)] == s.derived_pair(5000)
    assert image.copy_b == image.copy_a
    assert image.scrub_set(number) == "none"


def test_scrub_timing():
    image = s.ConfigImage(True)
    scrubber = s.Scrubber(image, 1000)
    assert scrubber.read_edge(0, 0) == 1001
    assert scrubber.read_edge(0, 9) == 1010
    assert scrubber.verdict_edge(0) == 1000 + 44 + 3
    assert scrubber.read_edge(1, 0) == 1045
    assert scrubber.read_edge(0, 0, 1) == 1171
    # held before the read of this pass, and after it
    assert scrubber.first_catch(0, 9, 1010) == (0, 1047)
    assert scrubber.first_catch(0, 9, 1011) == (1, 1217)


def stepped_catches(image, start, events, horizon):
    """The scrubber edge by edge, written apart from the scan arithmetic of
    the model: starts are (edge, set or None for a landing). Returns the kept
    verdicts as (edge, set, read edges of the scan)."""
    length = image.pass_length
    firsts = [image.pass_index(number, 0) for number in range(len(image.addresses))]
    owner = [number for number, words in enumerate(image.addresses) for _ in words]
    starts = dict(events)
    position = 0
    scan = []
    pending = []
    kept = []
    for edge in range(start + 1, horizon):
        if not (edge in starts and starts[edge] is None):
            kept += [entry for entry in pending if entry[0] == edge]
        pending = [entry for entry in pending if entry[0] != edge]

        number = owner[position]
        if position == firsts[number]:
            scan = []
        scan.append(edge)
        if len(scan) == len(image.addresses[number]) and position == firsts[number] + len(scan) - 1:
            pending.append((edge + s.Scrubber.REWRITE_DELAY, number, list(scan)))
        position = (position + 1) % length

        # a start drops every verdict still in flight
        if edge in starts:
            pending = []
            position = 0 if starts[edge] is None else firsts[starts[edge]]
            scan = []
    return kept


def test_put_off_restart_timing():
    for image, words, delay in ((s.ConfigImage(True), 14, 17), (s.ConfigImage(False, False), 9, 12)):
        scrubber = s.Scrubber(image, 1000)
        number = 1 + 2
        # copy B of word 0 upset just after its read, so the normal pass finds it a pass later
        _, late = scrubber.first_catch(number, 0, scrubber.read_edge(number, 0) + 1)
        restart = 1180
        scrubber.restart(number, restart)
        assert [scrubber.read_edge(number, j, 1) for j in range(words)] == list(range(restart + 1, restart + 1 + words))
        assert scrubber.first_catch(number, 0, scrubber.read_edge(number, 0) + 1) == (1, restart + delay)
        assert restart + delay < late
        # the pass goes on to the end and starts again at set 0
        rest = image.pass_length - image.pass_index(number, 0)
        assert scrubber.read_edge(0, 0, 1) == 1000 + 1 + image.pass_length
        assert scrubber.read_edge(0, 0, 2) == restart + 1 + rest
        assert scrubber.read_edge(number, 0, 2) == restart + 1 + image.pass_length


def test_restart_drops_other_rewrites():
    image = s.ConfigImage(True)
    bank_set = 1
    for restart, kept in ((1058, False), (1059, False), (1060, False), (1061, True)):
        scrubber = s.Scrubber(image, 1000)
        # the last word of set 1 is read at edge 1058 and rewritten at edge 1061
        assert scrubber.verdict_edge(bank_set) == 1061
        scrubber.restart(6, restart)
        assert scrubber.verdict_edge(bank_set) == (1061 if kept else None)
        later = scrubber.first_catch(bank_set, 13, 1001)[1]
        # the next read of set 1 follows sets 6 to 9 and set 0 of the restarted pass
        assert later == (1061 if kept else restart + 1 + (170 - 114) + 44 + 13 + 3)
    # a set whose words are being read at the restart is left for the next pass
    scrubber = s.Scrubber(image, 1000)
    scrubber.restart(6, 1050)
    assert scrubber.read_edge(bank_set, 13, 0) is None
    assert scrubber.verdict_edge(bank_set, 0) is None
    assert scrubber.first_catch(bank_set, 0, 1045) == (1, 1050 + 1 + 56 + 44 + 13 + 3)


def test_upset_after_put_off_edge():
    image = s.ConfigImage(True)
    number, restart = 3, 1200
    scrubber = s.Scrubber(image, 1000)
    scrubber.edge2(restart - 16)
    scrubber.edge2(restart, number)
    # before the restarted pass reads the word, and just after it
    assert scrubber.first_catch(number, 5, restart + 1)[1] == restart + 17
    assert scrubber.first_catch(number, 5, restart + 6)[1] == restart + 17
    assert scrubber.first_catch(number, 5, restart + 7)[1] == restart + 170 + 17
    # a second put-off edge 2 for the same set restarts nothing
    scrubber.edge2(restart + 16, number)
    assert scrubber.first_catch(number, 5, restart + 7)[1] == restart + 170 + 17
    assert len(scrubber.starts) == 2


def test_edge2_restarts_once_per_put_off_set():
    image = s.ConfigImage(True)
    scrubber = s.Scrubber(image, 1000)
    for edge, put_off in ((1010, None), (1026, 4), (1042, 4), (1058, 4), (1074, None), (1090, 4), (1106, 2)):
        scrubber.edge2(edge, put_off)
    assert [(edge, index) for edge, index, _ in scrubber.starts] == [
        (1000, 0), (1026, image.pass_index(4, 0)), (1090, image.pass_index(4, 0)), (1106, image.pass_index(2, 0))]


def test_landing_drops_rewrite_at_its_edge():
    image = s.ConfigImage(True)
    for landing, kept in ((1060, False), (1061, False), (1062, True)):
        scrubber = s.Scrubber(image, 1000)
        scrubber.land(landing)
        assert scrubber.verdict_edge(1) == (1061 if kept else None)
        assert scrubber.read_edge(0, 0, 1) == landing + 1


@pytest.mark.parametrize("has_rpr", [True, False])
def test_restarts_match_stepped_scrubber(has_rpr):
    image = s.ConfigImage(has_rpr, has_rpr)
    rng = random.Random(11 if has_rpr else 12)
    length = image.pass_length
    sets = len(image.addresses)
    for _ in range(60):
        start = 1000
        events = []
        edge = start
        for _ in range(rng.randrange(0, 6)):
            edge += rng.choice([1, 2, 3, 9, 16, 23, rng.randrange(4, 3 * length)])
            events.append((edge, None if rng.random() < 0.2 else rng.randrange(1, sets)))
        scrubber = s.Scrubber(image, start)
        for edge, number in events:
            if number is None:
                scrubber.land(edge)
            else:
                scrubber.restart(number, edge)
        horizon = edge + 4 * length
        kept = stepped_catches(image, start, events, horizon)
        for _ in range(20):
            number = rng.randrange(sets)
            index = rng.randrange(len(image.addresses[number]))
            held = rng.randrange(start + 1, edge + length)
            expected = next((verdict for verdict, entry, reads in kept
                             if entry == number and reads[index] >= held), None)
            assert expected is not None
            _, verdict = scrubber.first_catch(number, index, held)
            assert verdict == expected, (events, number, index, held)
            # two passes and three clocks, and one pass more for each restart in that time
            restarts = sum(1 for at, entry in events if entry is not None and held <= at <= verdict)
            if not any(entry is None and held <= at <= verdict for at, entry in events):
                assert verdict - held <= (2 + restarts) * length + 3


def make_hiccup(wait=3, retries=2, mode=0x17):
    return s.Hiccup(mode, wait, retries, ov_limit=1800, ot_limit=660)


def test_hiccup_wait_counts_earlier_strobes():
    model = make_hiccup(wait=2)
    assert model.trip("OCP") == s.RUN_HICCUP
    # a strobe in the first clock counts for the next clock
    assert model.clock(strobe=True) == s.RUN_HICCUP
    assert model.clock() == s.RUN_HICCUP
    assert model.clock(strobe=True) == s.RUN_HICCUP
    assert model.clock() == s.RUN_SOFT_START
    assert model.count == 1 and model.faults == 0


def test_hiccup_wait_zero_and_limits():
    model = make_hiccup(wait=0)
    model.clock(vout=1801, temp=700)
    model.trip("OVP")
    assert model.clock(vout=1800) == s.RUN_HICCUP
    assert model.clock(temp=660) == s.RUN_HICCUP
    assert model.clock() == s.RUN_SOFT_START


def test_hiccup_retries_latch():
    model = make_hiccup(wait=0, retries=1)
    model.trip("UVP")
    assert model.clock() == s.RUN_SOFT_START
    assert model.trip("UVP") == s.RUN_FAULT
    assert model.faults == 1 << s.FAULT_BITS["UVP"] | 1 << s.FAULT_BITS["RETRY"]
    zero = make_hiccup(retries=0)
    assert zero.trip("OCP") == s.RUN_FAULT and zero.faults >> s.FAULT_BITS["RETRY"] & 1


def test_hiccup_latch_mode_and_clears():
    model = make_hiccup(mode=1 << s.HICCUP_MODE_BITS["OCP"])
    assert model.trip("OVP") == s.RUN_FAULT
    assert not model.faults >> s.FAULT_BITS["RETRY"] & 1
    assert model.clear(1 << s.FAULT_BITS["OVP"], enable=True) == 0 and model.run == s.RUN_FAULT
    model.clear(1 << s.FAULT_BITS["OVP"], enable=False)
    assert model.run == s.RUN_OFF


def test_hiccup_enable_low_and_count():
    model = make_hiccup(wait=0, retries=15)
    for restart in range(1, 15):
        model.trip("OT")
        model.clock()
        assert model.count == restart
    model.trip("OT")
    assert model.clock(enable=False) == s.RUN_OFF and model.count == 14
    model.trip("OT")
    assert model.clock() == s.RUN_SOFT_START and model.count == 15
    assert model.trip("OT") == s.RUN_FAULT
    assert model.faults >> s.FAULT_BITS["RETRY"] & 1
    model.clear(1 << s.FAULT_BITS["OT"] | 1 << s.FAULT_BITS["RETRY"], enable=False)
    assert model.count == 0 and model.run == s.RUN_OFF


def test_hiccup_clear_ends_wait():
    model = make_hiccup(wait=100)
    model.trip("OCP")
    model.clock(strobe=True)
    model.count = 3
    model.clear(1 << s.FAULT_BITS["OCP"], enable=True)
    assert model.run == s.RUN_HICCUP and model.count == 3
    model.clear(1 << s.FAULT_BITS["OCP"], enable=False)
    assert model.run == s.RUN_OFF and model.count == 0


@pytest.mark.parametrize("period,on,off,refused", [
    (416, 1, 1, False), (416, 200, 216, False), (416, 200, 217, True), (0, 16, 16, False),
    (0, 16, 17, True), (31, 0, 31, False), (31, 0, 32, True), (40, 0, 0, False)])
def test_min_times_exceed(period, on, off, refused):
    period_word = s.MAP.put("PWM_PERIOD", "PWM_PERIOD", period)
    min_word = s.MAP.put("PWM_MIN", "MIN_ON", on) | s.MAP.put("PWM_MIN", "MIN_OFF", off)
    assert s.min_times_exceed(period_word, min_word) == refused


@pytest.mark.parametrize("has_rpr,has_tre", [(True, True), (False, False)])
def test_block_matches_image(has_rpr, has_tre):
    """The clock-by-clock view of evr_regs and the configuration image agree
    on the sets, their reset words and signatures."""
    image = s.ConfigImage(has_rpr, has_tre)
    block = s.RegisterBlock(8, has_rpr, has_tre)
    assert len(block.sets) == len(image.addresses)
    for number, keys in enumerate(block.sets):
        addresses = [block.pair_address.get(key, key) for key in keys]
        assert addresses == image.addresses[number]
        assert [block.copy_a[key] for key in keys] == image.copy_a[number]
        assert block.sig[number] == image.stored[number]
