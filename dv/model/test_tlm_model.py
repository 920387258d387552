import tlm_model as t

FRAME = 16


def run(samples, window=2, clears=(), first=100, lo_reads=()):
    model = t.Telemetry(lambda clock: window(clock) if callable(window) else window)
    for n, (vout, itot) in enumerate(samples):
        model.add_update(first + FRAME * n, vout, itot)
    for edge in clears:
        model.add_clear(edge)
    for clock in lo_reads:
        model.add_energy_lo_read(clock)
    model.run()
    return model


def test_block_average_and_rounding():
    samples = [(10, -1), (11, -2), (12, 0), (14, -2), (100, 7), (100, 7), (100, 7), (100, 7)]
    model = run(samples, window=2)
    fourth = 100 + 3 * FRAME
    assert model.value("VOUT_AVG", fourth + t.AVERAGE_EDGE - 1) == 0
    assert model.value("VOUT_AVG", fourth + t.AVERAGE_EDGE) == (10 + 11 + 12 + 14) >> 2
    # -5 >> 2 rounds toward minus infinity
    assert model.value("IOUT_AVG", fourth + t.AVERAGE_EDGE) == -2
    assert model.value("POUT_AVG", fourth + t.AVERAGE_EDGE) == 0
    eighth = 100 + 7 * FRAME
    assert model.value("VOUT_AVG", eighth + t.AVERAGE_EDGE) == 100
    assert model.value("POUT_AVG", eighth + t.POWER_AVERAGE_EDGE - 1) == 0
    assert model.value("POUT_AVG", eighth + t.POWER_AVERAGE_EDGE) == 700


def test_window_change_applies_next_window():
    switch = 100 + 2 * FRAME

    def window(clock):
        return 2 if clock < switch else 0
    model = run([(8, 0)] * 4 + [(20, 0), (30, 0)], window=window)
    # the first window keeps k = 2 across the change
    assert model.value("VOUT_AVG", 100 + 3 * FRAME + t.AVERAGE_EDGE) == 8
    assert model.value("VOUT_AVG", 100 + 4 * FRAME + t.AVERAGE_EDGE) == 20
    assert model.value("VOUT_AVG", 100 + 5 * FRAME + t.AVERAGE_EDGE) == 30


def test_peaks_signed_current():
    model = run([(5, -20), (3, -7), (9, -30)])
    assert model.value("IOUT_PEAK", 100 + t.PEAK_EDGE - 1) == 0
    assert model.value("IOUT_PEAK", 100 + t.PEAK_EDGE) == -20
    assert model.value("IOUT_PEAK", 100 + 2 * FRAME + t.PEAK_EDGE) == -7
    assert model.value("VOUT_PEAK", 100 + 2 * FRAME + t.PEAK_EDGE) == 9
    assert model.value("POUT_PEAK", 100 + 2 * FRAME + t.POWER_PEAK_EDGE) == 0


def test_energy_carry():
    product = 4095 * 4095
    model = run([(4095, 4095)] * 3)
    # 2 x product passes 2^24 on the second update
    assert product < 1 << 24 < 2 * product
    assert model.value("ENERGY", 100 + FRAME + t.ENERGY_EDGE - 1) == 0
    assert model.value("ENERGY", 100 + FRAME + t.ENERGY_EDGE) == 1
    assert model.value("ENERGY", 100 + 2 * FRAME + t.ENERGY_EDGE) == 2


def test_energy_high_half_latch():
    model = run([(4095, 4095)] * 4, lo_reads=[150])
    assert model.value("ENERGY_HI", 150) == 0
    assert model.value("ENERGY_HI", 151) == 0
    energy = t.History()
    energy.load(10, 5 << 32 | 7)
    model.history["ENERGY"] = energy
    model.energy_lo_reads = [20]
    model.energy_hi = t.History()
    model.energy_hi.load(21, model.history["ENERGY"].at(20) >> 32)
    assert model.value("ENERGY_LO", 20) == 7 and model.value("ENERGY_HI", 21) == 5


def test_clear_drops_earlier_updates():
    samples = [(50, 10)] * 4 + [(60, 20)] * 4
    clear = 100 + 3 * FRAME + 2
    model = run(samples, window=0, clears=[clear])
    # the update with edge 0 before the clear loses its edge 3 and edge 4 loads
    assert model.value("VOUT_AVG", clear) == 0
    assert model.value("VOUT_PEAK", clear) == 0
    assert model.value("POUT_AVG", clear + 2) == 0
    assert model.value("VOUT_PEAK", 100 + 4 * FRAME + t.PEAK_EDGE) == 60
    # an update whose edge 0 is the clear edge counts
    model = run(samples, window=0, clears=[100 + 4 * FRAME])
    assert model.value("VOUT_PEAK", 100 + 4 * FRAME + t.PEAK_EDGE) == 60


def test_timestamp_and_log_wrap():
    model = t.Telemetry(lambda clock: 8)
    for n in range(30):
        model.add_update(100 + FRAME * n, 0, 0)
    # a latch in the clock before edge 0 carries the count before the increment
    model.add_fault_latch(100 + FRAME * 2 - 1, 0x10, 0)
    for n in range(17):
        model.add_fault_latch(200 + 3 * n, 0x20, 1 << (n % 8))
    model.run()
    assert model.value("TIMESTAMP", 99) == 0 and model.value("TIMESTAMP", 100) == 1
    slot, written, entries = model.log(1000)
    assert (slot, written) == (18 % 16, 16)
    assert entries[1] == (model.value("TIMESTAMP", 200 + 3 * 16), 0x20 | 1 << 16)
    assert entries[2] == (7, 0x20 | 2 << 16)
    assert entries[0][1] == 0x20 | (1 << (15 % 8)) << 16
    slot, written, entries = model.log(100 + FRAME * 2)
    assert (slot, written) == (1, 1) and entries[0] == (2, 0x10)


def test_counter_saturates():
    model = t.Telemetry(lambda clock: 8)
    for clock in (10, 11, 12):
        model.add_counter_source("UPSET_PROT", clock)
    model.run()
    assert [model.value("UPSET_PROT", clock) for clock in (10, 11, 13)] == [0, 1, 3]
    model.counter_sources["LOCKS"] = list(range(3))
    assert model.value("LOCKS", 2) == 2
