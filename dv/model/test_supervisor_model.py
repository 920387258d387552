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
