from model.filter_model import FLAG_PHASE_INVALID, Coef
from model.rod_model import (
    EV_EVID_JUMP,
    EV_MISSING,
    EV_RAW_DROPPED,
    EV_STROBE_ERROR,
    EV_WINDOW_LOST,
    IDLE_LAG,
    LINK_BASE,
    REG_AMP_MIN,
    REG_BANK_WINDOW,
    REG_COEF_CMD,
    REG_CTRL,
    REG_LINK_CTRL,
    REG_LINK_HEALTH,
    REG_LINK_STATUS,
    REG_STAGING,
    REG_SWAP_CTRL,
    REG_SWAP_EVID,
    BuildConfig,
    RodModel,
    staging_from_coef,
)

SMALL = BuildConfig(links=4, channels=6, max_window=5, sample_width=10, pipelines=1)


class Driver:

    def __init__(self, config=SMALL, bcid=100):
        self.model = RodModel(config)
        self.config = config
        self.edge = 10
        self.bcid = bcid
        self.evid = 0x123456
        self.crossing = -1
        self.delays = [0] * config.links

    def write(self, address, data):
        error = self.model.predict_error(True, address, data, 0xF)
        if error is False:
            self.model.write(address, data)
        self.edge += 1
        return error

    def frame(self, samples, bcid):
        data = 0
        for channel, sample in enumerate(samples):
            data |= sample << (channel * self.config.sample_width)
        return data | ((bcid & 0xFF) << (self.config.channels * self.config.sample_width))

    def crossing_step(self, samples_of=None, accept=None, accept_offset=3, skip_frames=()):
        # one interval with a strobe, a frame from every link and an optional accept (bcid, evid)
        self.crossing += 1
        bcid = (self.bcid + self.crossing) % 3564
        for cycle in range(8):
            frames = []
            if cycle == 1:
                for link in range(self.config.links):
                    if link in skip_frames:
                        continue
                    crossing = self.crossing - self.delays[link]
                    samples = samples_of(link, crossing) if samples_of else [40] * self.config.channels
                    frames.append((link, self.frame(samples, self.bcid_of(crossing)), 0))
            do_accept = accept is not None and cycle == accept_offset
            self.model.step(
                self.edge,
                cycle == 0,
                bcid,
                self.evid,
                int(do_accept),
                accept[0] if do_accept else 0,
                accept[1] if do_accept else 0,
                frames,
            )
            self.edge += 1

    def bcid_of(self, crossing):
        return (self.bcid + crossing) % 3564


def unit_coef(threshold=50):
    return Coef(a=[4096] + [0] * 8, b=[0] * 9, g=[0] * 9, h=[0] * 9, k1=0, k2=0, calib=1 << 14, threshold=threshold)


def load_all(driver, coef):
    for index, word in enumerate(staging_from_coef(coef)):
        assert driver.write(REG_STAGING + 4 * index, word) is False
    for bank in (0, 1):
        for link in range(driver.config.links):
            for channel in range(driver.config.channels):
                assert driver.write(REG_COEF_CMD, 1 | (bank << 4) | (link << 8) | (channel << 12)) is False


def header_word(link, window, channels, bank, flags, evid, bcid, raw_mask, raw_words, live):
    return (
        (0xA5 << 120)
        | (link << 116)
        | (window << 112)
        | (channels << 108)
        | (bank << 107)
        | (flags << 96)
        | (evid << 72)
        | (bcid << 60)
        | (raw_mask << 48)
        | (raw_words << 40)
        | live
    )


def record(energy, phase, quality, flags, channel):
    return ((energy & 0xFFFFF) << 44) | ((phase & 0xFFFF) << 28) | (quality << 12) | (flags << 4) | channel


RAMP = [100, 110, 120, 105, 100]


def ramp_samples(link, crossing):
    # channel c of link l carries RAMP[crossing mod 5] + 10 l + c
    return [RAMP[crossing % 5] + 10 * link + channel for channel in range(6)]


def started_driver(delay=0):
    driver = Driver()
    driver.write(REG_BANK_WINDOW[0], 5 | (0xFE << 8))
    driver.write(REG_BANK_WINDOW[1], 5 | (0xFE << 8))
    load_all(driver, unit_coef())
    for link in range(4):
        assert driver.write(LINK_BASE + 0x40 * link + REG_LINK_CTRL, 0x5 | (delay << 8)) is False
        driver.delays[link] = delay
    assert driver.write(REG_CTRL, 1) is False
    return driver


def test_fragment_of_a_unit_filter():
    driver = started_driver()
    for _ in range(40):
        driver.crossing_step(ramp_samples)

    # accepted crossing 40 - 20 = 20, window 18 to 22 carries RAMP[3], RAMP[4], RAMP[0..2]
    target = 20
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(target), driver.evid))
    for _ in range(3):
        driver.crossing_step(ramp_samples)
    model = driver.model

    # channel c of link 1 carries the window plus 10 + c
    window = [RAMP[x % 5] for x in range(18, 23)]
    assert window == [105, 100, 100, 110, 120]
    records = []
    for channel in range(6):
        samples = [value + 10 + channel for value in window]
        energy = 16 * samples[0]
        quality = sum((sample - samples[0]) ** 2 for sample in samples)
        assert quality == 25 + 25 + 25 + 225
        records.append(record(energy, 0, quality, 1 << 6, channel))
    raw_bits = 6 * 5 * 10
    stream = 0
    for channel in range(6):
        for index, value in enumerate(window):
            stream |= (value + 10 + channel) << (10 * (5 * channel + index))
    raw = [stream & ((1 << 128) - 1), (stream >> 128) & ((1 << 128) - 1), stream >> 256]
    assert raw_bits == 300 and stream >> 300 == 0
    words = [header_word(1, 5, 6, 0, 0, 0x123456, driver.bcid_of(target), 0x3F, 3, 0xF)]
    words += [records[0] | (records[1] << 64), records[2] | (records[3] << 64), records[4] | (records[5] << 64)]
    words += raw
    assert model.check_fragment(words, driver.edge), model.errors
    assert not model.errors

    # a fragment that drops channel 5's raw data is consistent as well
    model.errors.clear()
    records2 = []
    for channel in range(6):
        samples = [value + 20 + channel for value in window]
        flags = (1 << 6) if channel < 5 else (1 << 7)
        records2.append(record(16 * samples[0], 0, 300, flags, channel))
    stream = 0
    for channel in range(5):
        for index, value in enumerate(window):
            stream |= (value + 20 + channel) << (10 * (5 * channel + index))
    words2 = [header_word(2, 5, 6, 0, EV_RAW_DROPPED, 0x123456, driver.bcid_of(target), 0x1F, 2, 0xF)]
    words2 += [records2[0] | (records2[1] << 64), records2[2] | (records2[3] << 64), records2[4] | (records2[5] << 64)]
    words2 += [stream & ((1 << 128) - 1), stream >> 128]
    assert model.check_fragment(words2, driver.edge), model.errors

    # a wrong energy is caught
    model.errors.clear()
    bad = list(words)
    bad[0] = header_word(0, 5, 6, 0, 0, 0x123456, driver.bcid_of(target), 0x3F, 3, 0xF)
    records0 = [record(16 * (window[0] + c), 0, 300, 1 << 6, c) for c in range(6)]
    records0[3] = record(16 * (window[0] + 3) + 1, 0, 300, 1 << 6, 3)
    bad[1:4] = [records0[0] | (records0[1] << 64), records0[2] | (records0[3] << 64), records0[4] | (records0[5] << 64)]
    stream = 0
    for channel in range(6):
        for index, value in enumerate(window):
            stream |= (value + channel) << (10 * (5 * channel + index))
    bad[4:] = [stream & ((1 << 128) - 1), (stream >> 128) & ((1 << 128) - 1), stream >> 256]
    assert not model.check_fragment(bad, driver.edge)
    assert len(model.errors) == 1 and "channel 3 record" in model.errors[0]

    # link 3 is still outstanding
    assert [text.split(" ")[1] for text in model.outstanding()] == ["3"]


def test_missing_rows_and_event_id_jump():
    driver = started_driver()
    for _ in range(40):
        driver.crossing_step(ramp_samples, skip_frames=(0,) if driver.crossing + 1 == 20 else ())
    # the frame of crossing 20 never came on link 0, and the accept carries the wrong event ID
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(20), driver.evid + 5))
    driver.crossing_step(ramp_samples)
    model = driver.model
    event = model.events[0]
    assert event.evid_jump and event.start == 18
    window = [RAMP[x % 5] for x in range(18, 23)]
    window[2] = 0
    records = []
    for channel in range(6):
        samples = [value + channel if value else 0 for value in window]
        quality = sum((sample - samples[0]) ** 2 for sample in samples)
        flags = 1 | (1 << 6)
        records.append(record(16 * samples[0], 0, quality, flags, channel))
    stream = 0
    for channel in range(6):
        for index, value in enumerate(window):
            stream |= (value + channel if value else 0) << (10 * (5 * channel + index))
    words = [header_word(0, 5, 6, 0, EV_MISSING | EV_EVID_JUMP, driver.evid + 5, driver.bcid_of(20), 0x3F, 3, 0xF)]
    words += [records[0] | (records[1] << 64), records[2] | (records[3] << 64), records[4] | (records[5] << 64)]
    words += [stream & ((1 << 128) - 1), (stream >> 128) & ((1 << 128) - 1), stream >> 256]
    assert model.check_fragment(words, driver.edge), model.errors


def test_window_lost_bounds():
    driver = started_driver()
    for _ in range(600):
        driver.crossing_step(ramp_samples)
    model = driver.model
    # a window that starts 515 crossings back is lost whatever the timing
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(601 - 513), driver.evid))
    event = model.events[-1]
    assert event.start == 601 - 515
    assert model.lost_bounds(event, 0) == (True, True)
    # one that starts 500 back may be lost only once the crossing passes the reach
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(602 - 498), driver.evid + 1))
    event = model.events[-1]
    assert model.lost_bounds(event, 0) == (False, False)
    for _ in range(12):
        driver.crossing_step(ramp_samples)
    assert model.lost_bounds(event, 0) == (True, False)

    # a lost window carries zero samples and no row flags
    lost = model.events[0]
    records = [record(0, 0, 0, 1 | (1 << 5), channel) for channel in range(6)]
    words = [header_word(0, 5, 6, 0, EV_WINDOW_LOST, lost.evid, lost.bcid, 0, 0, 0xF)]
    words += [records[0] | (records[1] << 64), records[2] | (records[3] << 64), records[4] | (records[5] << 64)]
    assert model.check_fragment(words, driver.edge), model.errors


def test_joining_and_live_mask():
    driver = started_driver()
    # link 2 is enabled late with delay 2, so S = K + 1 - 2
    driver.write(LINK_BASE + 0x80 + REG_LINK_CTRL, 0x4)
    for _ in range(30):
        driver.crossing_step()
    assert driver.write(LINK_BASE + 0x80 + REG_LINK_CTRL, 0x205) is False
    model = driver.model
    assert model.links[2].joining and model.links[2].clean_since == 29 + 1 - 2
    for _ in range(10):
        driver.crossing_step()
    # a window from 25 starts before S = 28, so link 2 is not live and stays joining
    driver.crossing_step(accept=(driver.bcid_of(27), driver.evid))
    assert model.events[-1].live == [True, True, False, True]
    assert model.links[2].joining
    # a window from 29 makes it live, and the joining bit stays set
    driver.crossing_step(accept=(driver.bcid_of(31), driver.evid + 1))
    assert model.events[-1].live == [True, True, True, True]
    assert model.links[2].joining

    # a later accept whose window starts before S again leaves the link out
    driver.crossing_step(accept=(driver.bcid_of(29), driver.evid + 2))
    assert model.events[-1].live == [True, True, False, True]
    # the delay of an active link cannot change
    assert driver.write(LINK_BASE + 0x80 + REG_LINK_CTRL, 0x305) is True

    # the joining bit clears when K - S reaches 1,024
    while driver.crossing + 1 - 28 < 1024:
        driver.crossing_step()
        assert model.links[2].joining
    driver.crossing_step()
    assert not model.links[2].joining


def test_quarantine_and_rejoin():
    driver = started_driver()
    for _ in range(10):
        driver.crossing_step()
    model = driver.model
    link = model.links[1]

    # 16 missing crossings at weight 16 reach the limit of 256
    for _ in range(16):
        driver.crossing_step(skip_frames=(1,))
        assert not link.quarantined
    driver.crossing_step()
    assert link.quarantined and link.cause_score and not link.cause_stuck
    assert not model.links[0].quarantined

    # the delay may be written now, and the write restarts the clean run
    assert driver.write(LINK_BASE + 0x40 + REG_LINK_CTRL, 0x105) is False
    assert link.clean_run == 0
    driver.delays[1] = 1
    steps = 0
    while link.quarantined:
        driver.crossing_step()
        steps += 1
        assert steps < 300
    assert steps == 257
    assert link.joining and link.score == 0 and link.clean_run == 256
    assert link.clean_since == driver.crossing - 2 - 255


def test_register_rules():
    driver = Driver()
    model = driver.model
    assert model.predict_error(False, 0x034, 0, 0) is True
    assert model.predict_error(True, 0x000, 1, 0xF) is True
    assert model.predict_error(True, REG_CTRL, 1, 0x3) is True
    assert model.predict_error(True, LINK_BASE + 0x40 * 4, 1, 0xF) is True
    assert model.predict_error(False, LINK_BASE + 0x1C, 0, 0) is True
    assert model.predict_error(True, REG_BANK_WINDOW[0], 4, 0xF) is True
    assert model.predict_error(True, REG_BANK_WINDOW[0], 6, 0xF) is True
    assert model.predict_error(True, REG_BANK_WINDOW[0], 5, 0xF) is False
    assert model.predict_error(True, REG_COEF_CMD, 3, 0xF) is True
    assert model.predict_error(True, REG_COEF_CMD, 1 | (6 << 12), 0xF) is True
    assert model.predict_error(True, REG_COEF_CMD, 1 | (3 << 8) | (5 << 12), 0xF) is False
    # after reset both banks are idle, and once enabled only the inactive one
    assert model.bank_idle(0) is True and model.bank_idle(1) is True
    driver.write(REG_CTRL, 1)
    assert model.bank_idle(0) is False and model.bank_idle(1) is True
    driver.write(REG_SWAP_EVID, 0x10)
    driver.write(REG_SWAP_CTRL, 1)
    assert model.bank_idle(1) is False
    assert model.predict_error(True, REG_COEF_CMD, 2 | (1 << 4), 0xF) is True
    assert model.predict_read(0x000) == ({0x53434844}, 0xFFFFFFFF)
    assert model.predict_read(0x004) == ({4 | (6 << 8) | (5 << 12) | (10 << 16) | (1 << 20)}, 0xFFFFFFFF)


def unit_fragment(link, evid, bcid, window):
    # fragment of the unit filter for a window of RAMP values, every channel above threshold
    records = []
    stream = 0
    for channel in range(6):
        samples = [value + 10 * link + channel for value in window]
        quality = sum((sample - samples[0]) ** 2 for sample in samples)
        records.append(record(16 * samples[0], 0, quality, 1 << 6, channel))
        for index, value in enumerate(samples):
            stream |= value << (10 * (5 * channel + index))
    words = [header_word(link, 5, 6, 0, 0, evid, bcid, 0x3F, 3, 0xF)]
    words += [records[0] | (records[1] << 64), records[2] | (records[3] << 64), records[4] | (records[5] << 64)]
    return words + [(stream >> (128 * word)) & ((1 << 128) - 1) for word in range(3)]


def write_between_strobes(driver, address, data):
    # the driver's write takes an edge, which would make the next strobe irregular
    error = driver.write(address, data)
    driver.edge -= 1
    return error


def test_delay_write_waits_for_the_builder():
    driver = started_driver()
    model = driver.model
    control = LINK_BASE + 0x40 + REG_LINK_CTRL
    for _ in range(40):
        driver.crossing_step(ramp_samples)

    # an accept of the current crossing leaves its last row unwritten for two more crossings
    target = driver.crossing
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(target), driver.evid))
    assert write_between_strobes(driver, control, 0x7) is False
    driver.crossing_step(ramp_samples)
    assert model.links[1].quarantined
    assert write_between_strobes(driver, control, 0x107) is True
    assert model.links[1].delay == 0

    # with the rows written the builder may or may not have read them
    for _ in range(4):
        driver.crossing_step(ramp_samples)
    assert write_between_strobes(driver, control, 0x107) is None

    # once the fragment has left the write is accepted, and it restarts the clean run
    window = [RAMP[crossing % 5] for crossing in range(target - 2, target + 3)]
    words = unit_fragment(1, 0x123456, driver.bcid_of(target), window)
    assert model.check_fragment(words, driver.edge), model.errors
    assert write_between_strobes(driver, control, 0x107) is False
    assert model.links[1].delay == 1 and model.links[1].clean_run == 0

    # a disabled link that is still live in a queued event refuses as well
    driver.delays[1] = 1
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(driver.crossing), driver.evid + 1))
    assert write_between_strobes(driver, LINK_BASE + 0x80 + REG_LINK_CTRL, 0x4) is False
    assert write_between_strobes(driver, LINK_BASE + 0x80 + REG_LINK_CTRL, 0x304) is True
    assert not model.errors


def test_lowered_limit_clamps_the_score():
    driver = started_driver()
    model = driver.model
    link = model.links[1]
    for _ in range(5):
        driver.crossing_step()
    for _ in range(5):
        driver.crossing_step(skip_frames=(1,))
    driver.crossing_step()
    assert link.score == 5 * 16 and not link.quarantined

    # the clamp acts on a clean crossing too, so the score shows the new limit
    assert write_between_strobes(driver, LINK_BASE + 0x40 + REG_LINK_HEALTH, 16 | (50 << 16)) is False
    driver.crossing_step()
    assert link.quarantined and link.cause_score and link.score == 50
    values, mask = model.predict_read(LINK_BASE + 0x40 + REG_LINK_STATUS)
    assert (50 << 16) | 0x46 in {value & mask for value in values}


def test_enable_before_a_strobe():
    driver = started_driver()
    model = driver.model
    for link in (2, 3):
        assert driver.write(LINK_BASE + 0x40 * link + REG_LINK_CTRL, 0x4) is False
    for _ in range(20):
        driver.crossing_step()

    # S is the first crossing whose interval starts after the write, also when a strobe follows at once
    assert write_between_strobes(driver, LINK_BASE + 0x80 + REG_LINK_CTRL, 0x205) is False
    since = driver.crossing + 1 - 2
    driver.crossing_step()
    assert model.links[2].clean_since == model.links[2].first_row == since
    for _ in range(3):
        driver.crossing_step()
    driver.write(LINK_BASE + 0xC0 + REG_LINK_CTRL, 0x305)
    driver.edge -= 2
    since = driver.crossing + 1 - 3
    driver.crossing_step()
    assert model.links[3].clean_since == model.links[3].first_row == since
    assert not model.errors


def bank_fragment(link, evid, bcid, window, bank, phase_invalid=False):
    words = unit_fragment(link, evid, bcid, window)
    words[0] |= bank << 107
    if phase_invalid:
        for index in range(1, 4):
            words[index] |= (FLAG_PHASE_INVALID << 4) | (FLAG_PHASE_INVALID << 68)
    return words


def test_amp_min_is_taken_by_the_idle_bank():
    driver = started_driver()
    model = driver.model
    for _ in range(40):
        driver.crossing_step(ramp_samples)

    # bank 0 took the reset value at the enable, and bank 1 is idle, so it takes the write
    assert write_between_strobes(driver, REG_AMP_MIN, 0xFFFF) is False
    assert model.bank_min == [{8}, {0xFFFF}]
    assert model.predict_read(REG_AMP_MIN) == ({0xFFFF}, 0xFFFFFFFF)
    target = driver.crossing
    first_evid = driver.evid
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(target), first_evid))
    assert model.events[-1].bank == 0 and model.events[-1].amp_mins == {8}

    # from the swap on the events are of bank 1 and every phase is invalid
    driver.evid += 1
    assert write_between_strobes(driver, REG_SWAP_EVID, driver.evid) is False
    assert write_between_strobes(driver, REG_SWAP_CTRL, 1) is False
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(target + 1), driver.evid))
    assert model.events[-1].bank == 1 and model.events[-1].amp_mins == {0xFFFF}
    for _ in range(4):
        driver.crossing_step(ramp_samples)

    early = [RAMP[crossing % 5] for crossing in range(target - 2, target + 3)]
    late = [RAMP[crossing % 5] for crossing in range(target - 1, target + 4)]
    first_bcid = driver.bcid_of(target)
    second_bcid = driver.bcid_of(target + 1)
    for link in (1, 2):
        assert model.check_fragment(bank_fragment(link, first_evid, first_bcid, early, 0), driver.edge), model.errors
    assert model.check_fragment(bank_fragment(1, driver.evid, second_bcid, late, 1, True), driver.edge), model.errors
    assert not model.check_fragment(bank_fragment(2, driver.evid, second_bcid, late, 1), driver.edge)
    assert len(model.errors) == 6 and all("record" in text for text in model.errors)
    model.errors.clear()

    # the active bank keeps its minimum, and bank 0 may be idle once its fragments have completed
    assert write_between_strobes(driver, REG_AMP_MIN, 300) is False
    assert model.bank_min[1] == {0xFFFF} and model.bank_min_behind[1]
    assert model.bank_min[0] == {8, 0xFFFF, 300}
    for link in (0, 3):
        assert model.check_fragment(bank_fragment(link, first_evid, first_bcid, early, 0), driver.edge), model.errors
    assert model.bank_min[0] == {300}


def test_amp_min_written_right_after_the_enable():
    driver = Driver()
    model = driver.model
    assert driver.write(REG_AMP_MIN, 20) is False
    assert driver.write(REG_CTRL, 1) is False

    # the active bank may still show idle for a few cycles after the enable
    driver.edge += 1
    assert driver.write(REG_AMP_MIN, 30) is False
    assert model.bank_min == [{20, 30}, {30}]
    driver.edge += IDLE_LAG + 2
    model.edge = driver.edge
    assert driver.write(REG_AMP_MIN, 40) is False
    assert model.bank_min == [{20, 30}, {40}]


def fast_strobe(driver):
    # a strobe three cycles after the previous one, with the next BCID
    driver.crossing += 1
    driver.edge -= 5
    driver.model.step(driver.edge, 1, driver.bcid_of(driver.crossing), driver.evid, 0, 0, 0, [])
    driver.edge += 1


def test_fast_strobes_leave_the_window_lost_open():
    driver = started_driver()
    model = driver.model
    for _ in range(100):
        driver.crossing_step(ramp_samples)

    # a window 60 crossings back is read as soon as the accept is queued
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(driver.crossing - 58), driver.evid))
    event = model.events[-1]
    for _ in range(3):
        driver.crossing_step(ramp_samples)
    assert model.lost_bounds(event, 0) == (False, False)

    # a strobe three cycles after the previous one, during the copy, allows either outcome
    fast_strobe(driver)
    for _ in range(2):
        driver.crossing_step(ramp_samples)
    assert model.lost_bounds(event, 0) == (True, False)
    lost = [record(0, 0, 0, 1 | (1 << 5), channel) for channel in range(6)]
    words = [header_word(0, 5, 6, 0, EV_WINDOW_LOST, event.evid, event.bcid, 0, 0, 0xF)]
    words += [lost[0] | (lost[1] << 64), lost[2] | (lost[3] << 64), lost[4] | (lost[5] << 64)]
    assert model.check_fragment(words, driver.edge), model.errors

    # an event accepted after the fast strobe, with its window after it, is judged as before
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(driver.crossing + 1), driver.evid + 1))
    assert not model.events[-1].strobe_error
    assert model.lost_bounds(model.events[-1], 0) == (False, False)


def lost_strobe(driver):
    # the strobe of the next crossing is lost, so the one after it comes 16 cycles late with BCID + 2
    driver.bcid += 1
    driver.edge += 8


def window_fragment(link, evid, bcid, window, flags=0, samples=None):
    records = []
    stream = 0
    for channel in range(6):
        values = [value + 10 * link + channel for value in window] if samples is None else [0] * 5
        quality = sum((value - values[0]) ** 2 for value in values)
        flag_bits = 1 | FLAG_PHASE_INVALID if samples is not None else 1 << 6
        records.append(record(16 * values[0], 0, quality, flag_bits, channel))
        for index, value in enumerate(values):
            stream |= value << (10 * (5 * channel + index))
    raw_words = 0 if samples is not None else 3
    raw_mask = 0 if samples is not None else 0x3F
    words = [header_word(link, 5, 6, 0, flags, evid, bcid, raw_mask, raw_words, 0xF)]
    words += [records[0] | (records[1] << 64), records[2] | (records[3] << 64), records[4] | (records[5] << 64)]
    return words + [(stream >> (128 * word)) & ((1 << 128) - 1) for word in range(raw_words)]


def lost_fragment(link, event):
    return window_fragment(link, event.evid, event.bcid, None, EV_WINDOW_LOST | EV_STROBE_ERROR, samples=0)


def test_queued_window_across_an_irregular_strobe():
    driver = started_driver()
    model = driver.model
    for _ in range(40):
        driver.crossing_step(ramp_samples)

    # an accept in crossing 40 names crossing 38 (window 36 to 40), one in 41 names its own crossing
    # (window 39 to 43), then the strobe of crossing 42 is lost
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(38), driver.evid))
    ending_before = model.events[-1]
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(41), driver.evid))
    spanning = model.events[-1]
    assert (spanning.start, ending_before.start) == (39, 36)
    assert not spanning.strobe_error and not ending_before.strobe_error
    lost_strobe(driver)
    driver.crossing_step(ramp_samples)
    assert model.irregular_crossing == 42
    assert spanning.strobe_error and not ending_before.strobe_error
    assert model.lost_bounds(spanning, 0) == (True, True)

    # an accept in the irregular strobe's own cycle names that crossing and is judged by its start
    lost_strobe(driver)
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(43), driver.evid), accept_offset=0)
    same_cycle = model.events[-1]
    assert model.irregular_crossing == 43 and same_cycle.start == 41 and same_cycle.strobe_error
    for _ in range(4):
        driver.crossing_step(ramp_samples)

    # the fragments: zero samples for the marked events, the rows of 36 to 40 for the other
    for link in range(4):
        window = [RAMP[crossing % 5] for crossing in range(36, 41)]
        words = window_fragment(link, driver.evid, ending_before.bcid, window)
        assert model.check_fragment(words, driver.edge), model.errors
        assert model.check_fragment(lost_fragment(link, spanning), driver.edge), model.errors
        assert model.check_fragment(lost_fragment(link, same_cycle), driver.edge), model.errors
    assert not model.errors


def test_queued_window_across_an_irregular_strobe_with_a_delay():
    # with delay 2 the row of crossing 40 is closed by the strobe of 43, after the strobe lost at 41,
    # so a window that ends at 40 is not marked and reads a row written in the new numbering
    driver = started_driver(delay=2)
    model = driver.model
    for _ in range(41):
        driver.crossing_step(ramp_samples)
    driver.crossing_step(ramp_samples, accept=(driver.bcid_of(38), driver.evid))
    event = model.events[-1]
    lost_strobe(driver)
    for _ in range(6):
        driver.crossing_step(ramp_samples)
    assert not event.strobe_error
    window = [RAMP[crossing % 5] for crossing in range(36, 41)]
    model.check_fragment(window_fragment(0, driver.evid, event.bcid, window), driver.edge)
    assert any("written across an irregular strobe" in text for text in model.errors)
