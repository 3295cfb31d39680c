from dataclasses import dataclass

from jtp.model import jtp_algo
from jtp.model.jtp_model import (
    BANK_BASE,
    CTRL_ENABLE,
    CTRL_TOWERS,
    LINK_BASE,
    LINK_CTRL,
    LINK_STATUS,
    REG_ALIGN,
    REG_CTRL,
    REG_ORBIT,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
    BuildConfig,
    JtpModel,
    signed,
)

ORBIT = 3564


@dataclass
class Transfer:
    write: bool
    address: int
    data: int = 0
    strobe: int = 0xF
    error: bool = False


class Script:
    # drives the model alone: a strobe every period cycles, one frame a link in a chosen cycle

    def __init__(self, links=16, top_k=6):
        self.config = BuildConfig(links, top_k)
        self.model = JtpModel(self.config)
        self.cycle = 0
        self.model.reset(0)
        self.model.leave_reset(1)
        self.cycle = 1
        self.bcid = 100
        self.index = 0
        self.delays = [0] * links
        self.drop = set()
        self.offset = 3
        self.pending = {}
        self.writes = []

    def frame(self, link, crossing_index):
        data = 0
        for r in range(12):
            data |= ((link * 7 + r * 3 + crossing_index) % 50) << (10 * r)
        return data | ((self.bcid_of(crossing_index)) & 0xFF) << 120

    def bcid_of(self, index):
        return (100 + index) % ORBIT

    def run(self, cycles, strobe_every=8, accept_at=None):
        accept_at = accept_at or {}
        for _ in range(cycles):
            self.cycle += 1
            strobe = int(self.cycle % strobe_every == 0)
            bcid = 0
            if strobe:
                self.index += 1
                bcid = self.bcid_of(self.index)
                for link in range(self.config.links):
                    if (link, self.index - self.delays[link]) not in self.drop:
                        self.pending.setdefault(self.cycle + self.offset, []).append((link, self.frame(link, self.index - self.delays[link]), 0))
            frames = self.pending.pop(self.cycle, [])
            accept = accept_at.pop(self.cycle, None)
            write = self.writes.pop(0) if self.writes and self.writes[0][0] == self.cycle else None
            self.model.step(
                self.cycle, strobe, bcid, 0, int(accept is not None), accept if accept is not None else 0, 0, frames,
                write[1] if write else None,
            )
            if write:
                return_error = self.model.errors
                assert not return_error, return_error

    def write(self, address, data, error=False):
        self.writes.append((self.cycle + 1, Transfer(True, address, data, 0xF, error)))
        self.run(1)


def enabled_script(align=4, links=16):
    script = Script(links)
    for link in range(links):
        script.write(LINK_BASE + 0x40 * link + LINK_CTRL, 0x5)
    if align != 4:
        script.write(REG_ALIGN, align)
    script.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    return script


def test_first_crossings_invalid_and_latency():
    script = enabled_script()
    script.run(8 * 20)
    model = script.model
    assert not model.errors, model.errors
    records = model.records
    assert len(records) >= 15
    # the first A strobes after reset start crossings whose rows were never written
    assert all(record.valid == (signed(record.crossing) >= 1) for record in records)
    assert not records[0].valid
    first_valid = [record for record in records if record.valid][0]
    assert first_valid.crossing == 1
    words = [cycle for cycle in range(first_valid.start, first_valid.start + 40) if cycle in model.rt_expected]
    assert words == [] or words[0] == first_valid.start + 24


def test_rt_words_at_latency():
    script = enabled_script()
    script.run(8 * 10)
    model = script.model
    start = [record for record in model.in_flight if record.valid]
    assert start
    record = start[0]
    for offset in range(4):
        first, word = model.rt_expected[record.start + 24 + offset]
        assert first == (offset == 0)
        assert word == record.record.words[offset]


def test_cut_crossing_is_invalid():
    script = enabled_script()
    script.run(8 * 10 - (script.cycle % 8))
    model = script.model
    # a strobe three cycles after the last one cuts the crossing it started
    last = model.current
    assert last is not None and last.valid
    script.model.step(script.cycle + 3, 1, script.bcid_of(script.index + 1), 0, 0, 0, 0, [])
    assert last.cut and not last.valid
    assert all(cycle not in model.rt_expected for cycle in range(last.start + 24, last.start + 27))
    assert model.counters["timing_errors"].exact() == 1


def test_error_score_quarantine_and_rejoin():
    script = enabled_script()
    link = 5
    script.write(LINK_BASE + 0x40 * link + 0x04, 0x10 | 0x20 << 16)
    script.write(LINK_BASE + 0x40 * link + 0x08, 0x40 | 4 << 16)
    base = script.index
    for index in range(base + 1, base + 3):
        script.drop.add((link, index))
    script.run(8 * 6)
    state = script.model.links[link]
    assert state.quarantined and state.cause_score
    assert script.model.link_counters[link]["quarantines"].exact() == 1
    script.run(8 * 6)
    assert not state.quarantined and not state.cause_score
    assert state.score == 0
    # the link joins at the first crossing of the clean run
    assert state.first == (base + 3) % 65536 or state.first == base + 3
    script.run(8 * 8)
    assert not state.joining and state.used


def strobes_after(script, count):
    target = script.model.strobes + count
    while script.model.strobes < target:
        script.run(1)


def test_enable_beside_a_strobe_sets_join_distance():
    # d = 2 and A = 4: the enable of a strobe's cycle leaves G at 1, and three more strobes join
    script = Script()
    link = 6
    script.run(8 * 6 - 1 - script.cycle)
    script.write(LINK_BASE + 0x40 * link + LINK_CTRL, 0x205)
    state = script.model.links[link]
    assert script.cycle % 8 == 0
    assert state.joining and state.join_distance == 1
    assert state.first == (script.index + 1 - 2) % 65536
    strobes_after(script, 2)
    assert state.joining and state.join_distance == 3
    strobes_after(script, 1)
    assert not state.joining and not script.model.errors


def test_enable_with_no_delay_joins_after_a_plus_one_strobes():
    script = Script()
    link = 2
    script.run(8 * 6 + 2 - script.cycle)
    script.write(LINK_BASE + 0x40 * link + LINK_CTRL, 0x5)
    state = script.model.links[link]
    assert state.joining and state.join_distance == -1
    strobes_after(script, 4)
    assert state.joining
    strobes_after(script, 1)
    assert not state.joining


def test_rejoin_after_a_long_forced_quarantine():
    # a clean run past 32,768 crossings, where K - A - S is negative as a signed 16-bit value
    script = Script(links=8)
    link = 3
    address = LINK_BASE + 0x40 * link + LINK_CTRL
    script.write(address, 0x7)
    state = script.model.links[link]
    assert state.quarantined and state.cause_forced
    script.run(4 * 33000, strobe_every=4)
    assert state.quarantined and state.clean_run > 32768 and state.join_distance == 16
    script.write(address, 0x5)
    strobes_after(script, 1)
    assert not state.quarantined and not state.joining and state.used
    assert signed(script.model.crossing - script.model.align - state.first) < 0
    assert not script.model.errors, script.model.errors


def run_into(script, crossing, phase=4):
    # stop in the interval of the given crossing, so the next write completes in cycle phase of it
    while not (script.model.crossing == crossing and script.cycle % 8 == phase - 1):
        script.run(1)


def processed(script, crossing):
    model = script.model
    return [record for record in model.records + model.in_flight if record.crossing == crossing]


def test_raised_align_sets_joining_again():
    # A = 1 and d = 0, enabled at K = 100 so S = 101. Joining clears at the strobe that opens
    # 102 (G = 1). ALIGN 15 then sets it again from the strobe that opens 103 (G = 2), which
    # processes crossing 88, and link 0 is first used at 116, for crossing 101.
    script = Script()
    script.write(REG_ALIGN, 1)
    state = script.model.links[0]
    run_into(script, 100)
    script.write(LINK_BASE + LINK_CTRL, 0x5)
    assert state.first == 101 and state.join_distance == -1 and state.joining
    strobes_after(script, 1)
    assert state.joining and state.join_distance == 0
    strobes_after(script, 1)
    assert script.model.crossing == 102 and not state.joining

    script.write(REG_ALIGN, 15)
    script.write(REG_CTRL, CTRL_ENABLE)
    assert not state.joining
    strobes_after(script, 1)
    assert script.model.crossing == 103 and state.joining and state.join_distance == 2
    while script.model.crossing != 116:
        assert state.joining
        strobes_after(script, 1)
    assert not state.joining and state.join_distance == 15

    for crossing in range(88, 102):
        [record] = processed(script, crossing)
        assert record.valid
        assert bool(record.used & 1) == (crossing == 101), crossing
        assert (record.record.words[0] >> 112 & 1) == (crossing != 101), crossing
    assert not script.model.errors, script.model.errors


def test_align_raise_while_joining_and_after():
    # A = 4 and d = 0, enabled at K = 50 (S = 51). ALIGN 8 written at G = 1 holds joining to
    # K = 59 instead of 55, and ALIGN 15 written once G has stopped at 16 leaves it clear
    script = Script()
    state = script.model.links[3]
    run_into(script, 50)
    script.write(LINK_BASE + 0x40 * 3 + LINK_CTRL, 0x5)
    strobes_after(script, 2)
    assert script.model.crossing == 52 and state.joining and state.join_distance == 1
    script.write(REG_ALIGN, 8)
    for crossing in range(53, 59):
        strobes_after(script, 1)
        assert state.joining, crossing
    strobes_after(script, 1)
    assert script.model.crossing == 59 and not state.joining

    while state.join_distance < 16:
        strobes_after(script, 1)
    assert script.model.crossing == 67
    script.write(REG_ALIGN, 15)
    strobes_after(script, 3)
    assert not state.joining

    # lowered while joining, the bit clears at the next strobe
    script.write(LINK_BASE + 0x40 * 3 + LINK_CTRL, 0x4)
    script.write(LINK_BASE + 0x40 * 3 + LINK_CTRL, 0x5)
    strobes_after(script, 4)
    assert state.joining and state.join_distance == 3
    script.write(REG_ALIGN, 3)
    assert state.joining
    strobes_after(script, 1)
    assert not state.joining
    assert not script.model.errors, script.model.errors


def test_link_ctrl_rewrite_does_not_restart_joining():
    # A = 4 and d = 2, enabled at K = 30 (S = 29, G = 1). Rewrites with the enable already set,
    # one of them clearing auto-rejoin, keep S and G, so joining still clears at K = 33.
    script = Script()
    address = LINK_BASE + 0x40 * 9 + LINK_CTRL
    state = script.model.links[9]
    run_into(script, 30)
    script.write(address, 0x205)
    assert state.first == 29 and state.join_distance == 1
    strobes_after(script, 1)
    script.write(address, 0x205)
    script.write(address, 0x201)
    assert state.first == 29 and state.join_distance == 2 and state.joining
    strobes_after(script, 1)
    assert state.joining
    strobes_after(script, 1)
    assert script.model.crossing == 33 and not state.joining

    script.write(address, 0x205)
    strobes_after(script, 1)
    assert state.first == 29 and not state.joining and state.used
    assert not script.model.errors, script.model.errors


def test_enable_with_a_new_delay():
    # a disabled link at d = 0 enabled with d = 3 at K = 40: S = 38 and G = 2 from the new
    # delay, so joining clears at K = 42
    script = Script()
    address = LINK_BASE + 0x40 * 4 + LINK_CTRL
    state = script.model.links[4]
    run_into(script, 40)
    script.write(address, 0x305)
    assert state.delay == 3 and state.first == 38 and state.join_distance == 2
    strobes_after(script, 1)
    assert state.joining
    strobes_after(script, 1)
    assert script.model.crossing == 42 and not state.joining
    assert not script.model.errors, script.model.errors


def test_clean_run_stops_at_65535():
    script = Script(links=8)
    script.offset = 1
    link = 1
    script.write(LINK_BASE + 0x40 * link + LINK_CTRL, 0x7)
    state = script.model.links[link]
    script.run(2 * 65600, strobe_every=2)
    assert state.quarantined and state.clean_run == 65535
    assert state.clean_word() & 0xFFFF == 0xFFFF

    # the run began with the first row after reset, crossing 1, which stays S at the rejoin
    script.write(LINK_BASE + 0x40 * link + LINK_CTRL, 0x5)
    script.run(2, strobe_every=2)
    assert not state.quarantined and state.first == 1 and state.join_distance == 16
    assert state.clean_word() >> 16 == 1
    assert not script.model.errors, script.model.errors


def test_delay_write_in_a_strobe_cycle_counts_that_row():
    # A quarantined link at d = 0 takes d = 1 in the cycle of the strobe that closes crossing K.
    # That strobe writes the row of K - 1 under the new delay, from the frame sent for K - 1, so
    # it is clean and the clean run restarts at one rather than zero.
    script = Script()
    link = 2
    address = LINK_BASE + 0x40 * link + LINK_CTRL
    script.write(address, 0x7)
    state = script.model.links[link]
    strobes_after(script, 12)
    assert state.quarantined and state.clean_run > 5

    # frames from crossing K on are sent one crossing late
    while script.cycle % 8 != 7:
        script.run(1)
    script.delays[link] = 1
    script.run(1)
    closing = script.model.crossing
    script.run(7)
    script.write(address, 0x107)
    assert script.cycle % 8 == 0 and script.model.crossing == closing + 1
    assert state.delay == 1 and state.clean_run == 1 and not state.missing_run
    strobes_after(script, 1)
    assert state.clean_run == 2
    assert script.model.link_counters[link]["errors"].exact() == 0
    assert not script.model.errors, script.model.errors


def test_refusals():
    script = enabled_script()
    model = script.model
    assert model.predict_error(True, REG_ALIGN, 5, 0xF)
    assert model.predict_error(True, REG_ORBIT, 15, 0xF)
    assert not model.predict_error(True, REG_ORBIT, 16, 0xF)
    assert model.predict_error(True, BANK_BASE, 1, 0xF)
    assert not model.predict_error(True, BANK_BASE + 0x80, 1, 0xF)
    assert model.predict_error(True, BANK_BASE + 0x80, 1, 0x7)
    assert model.predict_error(True, BANK_BASE + 0x0C, 1, 0xF)
    assert model.predict_error(False, 0x02C, 0, 0)
    assert model.predict_error(True, LINK_BASE + LINK_STATUS, 0, 0xF)
    # the delay of an active link
    assert model.predict_error(True, LINK_BASE + LINK_CTRL, 0x105, 0xF)
    assert not model.predict_error(True, LINK_BASE + LINK_CTRL, 0x007, 0xF)
    # delay of A or more with the enable set
    script.write(REG_CTRL, 0)
    assert model.predict_error(True, LINK_BASE + LINK_CTRL, 0x405, 0xF)
    script.write(LINK_BASE + LINK_CTRL, 0x4)
    assert not model.predict_error(True, LINK_BASE + LINK_CTRL, 0x404, 0xF)
    assert model.predict_error(True, REG_ALIGN, 0, 0xF)


def test_swap_and_bank_drain():
    script = enabled_script()
    model = script.model
    script.run(8 * 8)
    target = (model.bcid + 3 - model.align) % ORBIT
    script.write(REG_SWAP_BCID, target)
    script.write(REG_SWAP_CTRL, 1)
    assert model.armed
    assert model.predict_error(True, BANK_BASE + 0x80, 1, 0xF)
    script.run(8 * 4)
    assert model.active_bank == 1 and not model.armed
    swap = model.swap_cycle
    assert [record.bank for record in model.records + model.in_flight if record.bcid == target] == [1]
    assert not model.bank_writable(0, swap + 31)
    assert model.bank_writable(0, swap + 32)


def test_accept_expiry_rules():
    script = enabled_script()
    model = script.model
    script.run(8 * 30)
    bcid = model.bcid
    # dist 504 or more is expired at once, and so is a crossing before the first processed one
    script.run(1, accept_at={script.cycle + 1: (bcid - 504) % ORBIT})
    script.run(1, accept_at={script.cycle + 1: (bcid - 503) % ORBIT})
    script.run(1, accept_at={script.cycle + 1: (bcid - 40) % ORBIT})
    script.run(1, accept_at={script.cycle + 1: (bcid - 1) % ORBIT})
    entries = model.entries
    assert entries[0].certain_expiry
    assert entries[1].certain_expiry
    assert entries[2].certain_expiry
    assert not entries[3].certain_expiry and entries[3].expired_cycle is None
    script.run(8 * 8)
    assert entries[3].record_cycle is not None
    # the disable expires entries whose processing has not started
    script.run(1, accept_at={script.cycle + 1: model.bcid})
    script.write(REG_CTRL, 0)
    assert entries[4].certain_expiry


def test_missing_row_zeroes_link_in_record():
    script = enabled_script()
    script.run(8 * 10)
    target = script.index + 1
    script.drop.add((3, target))
    script.run(8 * 8)
    model = script.model
    matches = [record for record in model.records if record.crossing == target and record.valid]
    assert matches
    assert matches[0].record.zeroed_links == 1 << 3
    assert matches[0].rows[3].missing
    assert jtp_algo.decode_record(matches[0].record.words).zeroed_links == 1 << 3


def accept_near_reach(towers, dist, strobe_gaps):
    # an accept in a strobe's cycle for a crossing dist old, then strobes after the given gaps,
    # and the fragment's header shown a few cycles after the last of them
    script = enabled_script()
    if not towers:
        script.write(REG_CTRL, CTRL_ENABLE)
    script.run(8 * 520)
    script.run(7 - script.cycle % 8)
    model = script.model
    script.run(1, accept_at={script.cycle + 1: (script.bcid_of(script.index + 1) - dist) % ORBIT})
    entry = model.entries[-1]
    assert entry.expired_cycle is None and entry.record_cycle is not None
    cycle = script.cycle
    for gap in strobe_gaps:
        for _ in range(gap - 1):
            cycle += 1
            model.step(cycle, 0, 0, 0, 0, 0, 0, [])
        cycle += 1
        script.index += 1
        model.step(cycle, 1, script.bcid_of(script.index), 0, 0, 0, 0, [])
    cycle += 4
    model.step(cycle, 0, 0, 0, 0, 0, 0, [])
    assert model.on_header(cycle, 0) is entry
    assert not model.errors, model.errors
    return entry, {name for name, _ in model.fragment_outcomes(entry)}


def test_expiry_during_ring_reads():
    # an entry that expires after its take is whole only when every ring read of its fragment
    # was made by the cycle after the expiring strobe: the record, then one row a link
    entry, outcomes = accept_near_reach(True, 503, [2])
    assert entry.expired_cycle is not None and not entry.certain_expiry
    assert outcomes == {"expired"}
    _, outcomes = accept_near_reach(True, 503, [8])
    assert outcomes == {"expired"}
    _, outcomes = accept_near_reach(False, 503, [8])
    assert outcomes == {"expired", "full"}
    _, outcomes = accept_near_reach(False, 499, [8] * 5)
    assert outcomes == {"full"}
    # taken within 16 cycles, and the reads end within three cycles a word of the fragment
    _, outcomes = accept_near_reach(True, 495, [8] * 9)
    assert outcomes == {"expired", "full"}
    _, outcomes = accept_near_reach(True, 494, [8] * 8 + [8, 12])
    assert outcomes == {"full"}
    # strobes closer than eight cycles can stall the reads, so the bound on them no longer holds
    _, outcomes = accept_near_reach(True, 494, [8] * 8 + [3, 12])
    assert outcomes == {"expired", "full"}


def realign_across_disable(align):
    # A = 4 and delays of 1. The strobe of crossing 100 starts 96, then the block is disabled,
    # link 5 is disabled and ALIGN is written before the strobe of 101, and the enable is set
    # again before the strobe of 102.
    script = Script()
    script.delays = [1] * 16
    for link in range(16):
        script.write(LINK_BASE + 0x40 * link + LINK_CTRL, 0x105)
    script.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    script.run(8 * 100 - script.cycle)
    model = script.model
    assert script.index == 100 and model.last_started == 96
    script.write(REG_CTRL, CTRL_TOWERS)
    script.write(LINK_BASE + 0x40 * 5 + LINK_CTRL, 0x104)
    script.write(REG_ALIGN, align)
    script.run(8 * 101 + 2 - script.cycle)
    script.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    assert script.index == 101 and not model.errors, model.errors
    return script


def test_raised_alignment_starts_no_crossing_twice():
    script = realign_across_disable(12)
    model = script.model

    # strobes 102 to 108 name crossings 90 to 96 and start nothing
    script.run(8 * 103 + 3 - script.cycle)
    processed = model.counters["processed"].bounds(script.cycle)[1]
    assert model.records[-1].crossing == 96 and model.in_flight == []

    # accepts before the first start: one for the crossing of the interval waits, one for 95
    # is before the first crossing processed since the enable, 97, and expires at once
    script.run(1, accept_at={script.cycle + 1: script.bcid_of(103)})
    script.run(8 * 104 + 3 - script.cycle)
    script.run(1, accept_at={script.cycle + 1: script.bcid_of(95)})
    waiting, old = model.entries
    assert waiting.crossing == 103 and waiting.expired_cycle is None and waiting.record_cycle is None
    assert old.crossing == 95 and old.certain_expiry
    script.run(8 * 109 + 23 - script.cycle)
    assert model.skipped == 7 and model.first_processed == 97
    assert model.counters["processed"].bounds(script.cycle) == (processed, processed)
    assert not any(8 * 102 + 24 <= cycle < 8 * 109 + 24 for cycle in model.rt_expected)

    # from strobe 109 on, one record a crossing in crossing order, each at the usual latency
    script.run(8 * 130 - script.cycle)
    assert not model.errors, model.errors
    crossings = [record.crossing for record in model.records if 80 <= record.crossing <= 110]
    assert crossings == list(range(80, 111))
    assert model.first_processed == 97 and model.skipped == 7
    for record in model.records:
        if 80 <= record.crossing < 97:
            assert record.start == 8 * (record.crossing + 4) and record.used >> 5 & 1
        elif 97 <= record.crossing <= 110:
            assert record.start == 8 * (record.crossing + 12) and not record.used >> 5 & 1
            assert model.rt_expected[record.start + 24] == (True, record.record.words[0])
    assert waiting.record_cycle == 8 * 115 + 24 and waiting.processing.crossing == 103
    assert model.counters["expired"].bounds(script.cycle)[1] == 1


def test_lowered_or_kept_alignment_skips_nothing():
    for align, first in ((4, 98), (2, 100)):
        script = realign_across_disable(align)
        model = script.model
        script.run(8 * 104 + 3 - script.cycle)
        script.run(1, accept_at={script.cycle + 1: script.bcid_of(first - 1)})
        script.run(1, accept_at={script.cycle + 1: script.bcid_of(first)})
        script.run(8 * 120 - script.cycle)
        assert not model.errors, model.errors
        assert model.skipped == 0 and model.first_processed == first
        crossings = [record.crossing for record in model.records if 80 <= record.crossing <= 110]
        assert crossings == list(range(80, 97)) + list(range(first, 111))
        early, served = model.entries
        assert early.certain_expiry and served.expired_cycle is None and served.record_cycle is not None



def test_disable_among_skipped_strobes():
    # an accept for crossing 95 queued before the disable keeps its record when the block is
    # disabled again among the strobes that start nothing, while one for 103, queued after the
    # enable, expires because its processing has not started
    script = Script()
    script.delays = [1] * 16
    for link in range(16):
        script.write(LINK_BASE + 0x40 * link + LINK_CTRL, 0x105)
    script.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    script.run(8 * 99 + 4 - script.cycle)
    script.run(1, accept_at={script.cycle + 1: script.bcid_of(95)})
    script.run(8 * 100 + 2 - script.cycle)
    script.write(REG_CTRL, CTRL_TOWERS)
    script.write(REG_ALIGN, 12)
    script.write(REG_CTRL, CTRL_ENABLE | CTRL_TOWERS)
    script.run(8 * 103 + 3 - script.cycle)
    script.run(1, accept_at={script.cycle + 1: script.bcid_of(103)})
    model = script.model
    assert model.first_processed is None and model.skipped > 0
    script.write(REG_CTRL, CTRL_TOWERS)
    started, waiting = model.entries
    assert started.crossing == 95 and started.expired_cycle is None and started.record_cycle is not None
    assert waiting.crossing == 103 and waiting.certain_expiry
