#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# test_model.py : self-tests of the Kinvara-FRM reference model
# -----------------------------------------------------------------------------

import os
import sys
import tempfile
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kvr_frm_check as kc  # noqa: E402
import kvr_frm_model as km  # noqa: E402
import kvr_frm_synth as ks  # noqa: E402

TESTS = []


def test(function):
    TESTS.append(function)
    return function


# =============================================================================
# Independent references
# =============================================================================

def crc_bitwise(bits, init):
    """CRC-8 x^8 + x^2 + x + 1 over a list of bits, first bit first."""
    register = [(init >> (7 - index)) & 1 for index in range(8)]
    for bit in bits:
        feedback = register[0] ^ bit
        register = register[1:] + [0]
        if feedback:
            register[7] ^= 1
            register[6] ^= 1
            register[5] ^= 1
    return sum(bit << (7 - index) for index, bit in enumerate(register))


def bits_of(value, width):
    return [(value >> (width - 1 - index)) & 1 for index in range(width)]


def payload_rows_accumulator(rows, data_rows):
    """Payload flags from a running accumulator of P per row."""
    flags = []
    total = 0
    for _ in range(data_rows):
        before = total // data_rows
        total += rows
        flags.append(total // data_rows > before)
    return flags


def bip_by_bits(frame, kinds):
    """BIP-8 per lane as the even parity of every bit position of the bytes."""
    result = []
    for lane in range(frame.shape[1]):
        parity = [0] * 8
        for row in range(1, frame.shape[0]):
            if kinds[row] == km.KIND_FEC:
                continue
            word = int(frame[row, lane])
            for byte in range(4):
                value = (word >> (8 * byte)) & 0xFF
                for bit in range(8):
                    parity[bit] ^= (value >> bit) & 1
        result.append(sum(bit << index for index, bit in enumerate(parity)))
    return result


def expect_mismatch(function, text):
    try:
        function()
    except km.Mismatch as error:
        assert text in str(error), f'"{text}" not in "{error}"'
        return str(error)
    raise AssertionError(f'no mismatch, expected one with "{text}"')


# =============================================================================
# Frame arithmetic
# =============================================================================

@test
def payload_rule():
    for data_rows in (28, 252, 1020, 4092):
        for rows in sorted({1, 2, 3, 7, data_rows // 8, data_rows // 2, data_rows * 3 // 4,
                            data_rows - 1, data_rows}):
            mask = km.payload_mask(rows, data_rows)
            assert list(mask) == payload_rows_accumulator(rows, data_rows), (rows, data_rows)
            assert int(mask.sum()) == rows, (rows, data_rows)
            assert mask[-1], (rows, data_rows)
            index = np.flatnonzero(mask)
            if len(index) > 1:
                gaps = np.diff(index)
                assert gaps.max() - gaps.min() <= 1, (rows, data_rows, set(gaps))
            for width in (1, 5, min(64, data_rows)):
                counts = np.convolve(mask.astype(int), np.ones(width, int), 'valid')
                low = (width * rows) // data_rows
                assert counts.min() >= low and counts.max() <= low + 1, (rows, data_rows, width)


@test
def alignment_pattern_autocorrelation():
    signs = [1 if km.ALIGN_PATTERN >> (31 - index) & 1 else -1 for index in range(32)]
    for shift in range(1, 32):
        total = sum(signs[index] * signs[index + shift] for index in range(32 - shift))
        assert abs(total) <= 3, (shift, total)


@test
def crc_check_value():
    message = list(b'123456789')
    reference_bits = [bit for byte in message for bit in bits_of(byte, 8)]
    assert crc_bitwise(reference_bits, 0x00) == 0xF4
    preset = [message[0] ^ 0xFF] + message[1:]
    preset_bits = [bit for byte in preset for bit in bits_of(byte, 8)]
    assert crc_bitwise(reference_bits, 0xFF) == crc_bitwise(preset_bits, 0x00)


@test
def crc_matches_bitwise():
    rng = np.random.default_rng(7)
    values = rng.integers(0, 1 << 63, 400, dtype=np.uint64) << np.uint64(1)
    values |= rng.integers(0, 2, 400, dtype=np.uint64)
    values = np.concatenate([values, np.array([0, (1 << 64) - 1, 1 << 63, 0xFF00], np.uint64)])
    crcs = km.crc8(values)
    for value, crc in zip(values, crcs):
        assert int(crc) == crc_bitwise(bits_of(int(value) >> 8, 56), 0xFF), hex(int(value))
    overhead = km.Overhead(fc=0x12, mode=3, rows=765, req=1, req_id=1, req_mode=5, req_rows=127,
                           cd=4, ack=2, ack_id=1, ack_mode=6)
    value = overhead.pack()
    assert km.Overhead.unpack(value) == km.Overhead(**{**overhead.__dict__,
                                                       'crc': value & 0xFF})
    assert value & 0xFF == crc_bitwise(bits_of(value >> 8, 56), 0xFF)
    assert km.Overhead.unpack(value).crc_good()
    assert not km.Overhead.unpack(value ^ (1 << 40)).crc_good()


@test
def bip_matches_bit_parity():
    rng = np.random.default_rng(11)
    cfg = km.FrmConfig(4, 64, 8, 8, 8)
    for rows in (cfg.data_rows, 45, 1):
        frame = rng.integers(0, 1 << 32, (cfg.frame_words, cfg.lanes), dtype=np.uint64) \
            .astype(np.uint32)
        kinds = np.concatenate([[0, 1, 2, 2], km.data_kinds(rows, cfg.data_rows)])
        assert list(km.frame_bip(frame, kinds)) == bip_by_bits(frame, kinds)
    assert km.marker_word(2, 0x5A) == 0x02FD5AA5


@test
def transmitted_frame_layout():
    cfg = km.FrmConfig(2, 32, 8, 8, 8)
    beats = np.arange(2 * 28, dtype=np.uint32).reshape(28, 2) + 1
    overhead = km.Overhead(fc=5, mode=1, rows=21)
    frame, kinds, taken = km.build_frame(cfg, overhead, [0x11, 0x22], beats, idle=[27])
    assert taken == 20
    assert list(frame[0]) == [km.ALIGN_PATTERN] * 2
    assert list(frame[1]) == [0x00FF11EE, 0x01FE22DD]
    assert (int(frame[2][0]) << 32 | int(frame[3][0])) == overhead.pack()
    assert kinds[-1] == km.KIND_IDLE and not np.any(frame[-1])
    fec = kinds == km.KIND_FEC
    assert int(fec.sum()) == 7 and not np.any(frame[fec])


@test
def timeline_edges():
    line = km.Timeline(0)
    line.set(10, 5)
    line.set(20, 7)
    assert [line.at(cycle) for cycle in (-50, 9, 10, 19, 20, 99)] == [0, 0, 5, 5, 7, 7]
    assert line.during(-50, -40) == [0] and line.during(9, 10) == [0, 5]
    assert line.during(12, 25) == [5, 7] and line.during(30, 40) == [7]


# =============================================================================
# Switch protocol
# =============================================================================

def table_with(**entries):
    table = [0] * km.NUM_MODES
    for key, value in entries.items():
        table[int(key[1:])] = value
    return table


def waited_protocol(mode=1, timeout=1):
    """A protocol out of reset whose wait after the first enable has ended."""
    protocol = km.SwitchProtocol()
    protocol.start(mode)
    for _ in range(timeout):
        protocol.frame(timeout)
    protocol.answer(km.ACK_NONE, 0, 0, 4, timeout)
    return protocol


@test
def protocol_accept_and_countdown():
    table = table_with(m1=100, m2=50)
    protocol = waited_protocol()
    assert protocol.frame(16) == (1, 0, 0, 0, 0, 0)
    assert not protocol.request(1, table, True)
    assert not protocol.request(3, table, True)
    assert not protocol.request(2, table, False)
    assert protocol.request(2, table, True)
    assert not protocol.request(2, table, True)
    assert protocol.frame(16) == (1, 1, 1, 2, 50, 0)
    protocol.answer(km.ACK_ACCEPT, 0, 2, 3)
    assert protocol.state == km.TX_REQUEST
    protocol.answer(km.ACK_ACCEPT, 1, 2, 3)
    fields = [protocol.frame(16) for _ in range(5)]
    assert [item[5] for item in fields] == [3, 2, 1, 0, 0]
    assert fields[3] == (2, 0, 1, 0, 0, 0)
    assert protocol.tx_switches == 1 and protocol.failed == 0


@test
def protocol_refuse_timeout_and_stale_accept():
    table = table_with(m1=100, m2=50, m4=20)
    protocol = waited_protocol()
    assert protocol.request(2, table, True)
    protocol.frame(3)
    protocol.answer(km.ACK_REFUSE, 1, 2, 4)
    assert protocol.frame(3) == (1, 0, 1, 0, 0, 0) and protocol.failed == 1

    assert protocol.request(4, table, True)
    sent = [protocol.frame(3) for _ in range(4)]
    assert [item[1] for item in sent] == [1, 1, 1, 0] and protocol.failed == 2
    protocol.answer(km.ACK_ACCEPT, 0, 4, 4)
    assert protocol.frame(3) == (1, 0, 0, 0, 0, 0)

    protocol.answer(km.ACK_REFUSE, 0, 4, 4)
    assert protocol.request(4, table, True)
    protocol.answer(km.ACK_ACCEPT, 0, 4, 4)
    assert protocol.frame(3)[1:3] == (1, 1) and protocol.state == km.TX_REQUEST


@test
def protocol_waits_for_the_answer():
    table = table_with(m1=100, m2=50, m4=20)
    protocol = waited_protocol()
    assert protocol.answered and protocol.request(2, table, True) and not protocol.answered
    for _ in range(5):
        protocol.frame(3)
    assert protocol.state == km.TX_IDLE and not protocol.request(4, table, True)
    protocol.answer(km.ACK_NONE, 1, 2, 4)
    protocol.answer(km.ACK_REFUSE, 0, 2, 4)
    assert not protocol.request(4, table, True)
    protocol.answer(km.ACK_ACCEPT, 1, 2, 4)
    assert protocol.state == km.TX_IDLE and protocol.request(4, table, True)
    for _ in range(5):
        protocol.frame(3)
    protocol.stop()
    protocol.start(1)
    protocol.answer(km.ACK_NONE, 0, 0, 4, 3)
    assert not protocol.request(2, table, True)
    for _ in range(2):
        protocol.frame(3)
    protocol.answer(km.ACK_NONE, 0, 0, 4, 3)
    assert not protocol.answered
    protocol.stop()
    protocol.start(1)
    for _ in range(3):
        protocol.frame(3)
    assert not protocol.request(2, table, True)
    protocol.answer(km.ACK_NONE, 0, 0, 4, 3)
    assert protocol.answered and protocol.request(2, table, True)


@test
def protocol_ignores_a_stale_answer():
    table = table_with(m1=101, m3=303, m4=404)
    for kind in (km.ACK_ACCEPT, km.ACK_REFUSE):
        protocol = waited_protocol()

        # Request A times out before the far end's answer arrives
        assert protocol.request(4, table, True) and protocol.req_id == 1
        for _ in range(5):
            protocol.frame(4)
        protocol.answer(kind, 1, 4, 2, 4)
        assert protocol.failed == 1 and protocol.answered

        # Request B is never answered, and the far end repeats its answer to A
        assert protocol.request(3, table, True)
        for _ in range(5):
            protocol.frame(4)
            protocol.answer(kind, 1, 4, 2, 4)
        assert protocol.failed == 2 and not protocol.request(4, table, True)

        # TX_EN set again: answered after the fourth frame of the enable
        protocol.stop()
        protocol.start(1)
        for _ in range(4):
            assert not protocol.request(4, table, True)
            protocol.answer(kind, 1, 4, 2, 4)
            protocol.frame(4)
        protocol.answer(kind, 1, 4, 2, 4)

        # Request C carries A's REQ_ID and ignores the kept answer
        assert protocol.request(4, table, True) and protocol.req_id == 1
        sent = []
        for _ in range(5):
            protocol.answer(kind, 1, 4, 2, 4)
            sent.append(protocol.frame(4))
        assert [item[1] for item in sent] == [1, 1, 1, 1, 0], sent
        assert not any(item[5] for item in sent) and protocol.tx_switches == 0
        assert protocol.failed == 3 and protocol.answered

    # Another answer in between ends the staleness
    protocol = waited_protocol()
    protocol.kept = (km.ACK_ACCEPT, 1, 4)
    assert protocol.request(4, table, True) and protocol.stale == (km.ACK_ACCEPT, 1, 4)
    protocol.answer(km.ACK_ACCEPT, 1, 4, 2, 4)
    assert protocol.state == km.TX_REQUEST
    protocol.answer(km.ACK_NONE, 1, 4, 2, 4)
    protocol.answer(km.ACK_ACCEPT, 1, 4, 2, 4)
    assert protocol.state == km.TX_COUNTDOWN


@test
def protocol_waits_after_reset():
    table = table_with(m1=101, m4=404)
    for ack_id in (0, 1):
        # No answer counts before the wait after the first enable ends
        protocol = km.SwitchProtocol()
        assert not protocol.answered and not protocol.request(4, table, False)
        protocol.start(1)
        for kind in (km.ACK_ACCEPT, km.ACK_REFUSE, km.ACK_ACCEPT):
            assert not protocol.request(4, table, True)
            protocol.answer(kind, ack_id, 4, 2, 3)
            assert not protocol.answered, (ack_id, kind)
            protocol.frame(3)
        protocol.answer(km.ACK_ACCEPT, ack_id, 4, 2, 3)
        assert protocol.answered and protocol.request(4, table, True)

        # TX_EN cleared before the wait ends starts it anew
        protocol = km.SwitchProtocol()
        protocol.start(1)
        for _ in range(2):
            protocol.frame(3)
        protocol.stop()
        protocol.answer(km.ACK_ACCEPT, ack_id, 4, 2, 3)
        protocol.start(1)
        for _ in range(2):
            protocol.frame(3)
            protocol.answer(km.ACK_REFUSE, ack_id, 4, 2, 3)
        assert not protocol.answered and not protocol.request(4, table, True)
        protocol.frame(3)
        protocol.answer(km.ACK_NONE, ack_id, 4, 2, 3)
        assert protocol.answered

    # The far end repeats its accept of the request before the reset, which
    # is stale for the first request after it
    protocol = km.SwitchProtocol()
    protocol.start(1)
    for _ in range(10):
        protocol.answer(km.ACK_ACCEPT, 1, 4, 2, 10)
        protocol.frame(10)
    protocol.answer(km.ACK_ACCEPT, 1, 4, 2, 10)
    assert protocol.request(4, table, True) and protocol.req_id == 1
    sent = []
    for _ in range(11):
        protocol.answer(km.ACK_ACCEPT, 1, 4, 2, 10)
        sent.append(protocol.frame(10))
    assert [item[1] for item in sent] == [1] * 10 + [0] and not any(item[5] for item in sent)
    assert protocol.tx_switches == 0 and protocol.failed == 1

    # A kept refuse does not end it either, and the far end's new accept starts
    # the countdown
    protocol = km.SwitchProtocol()
    protocol.start(1)
    for _ in range(10):
        protocol.answer(km.ACK_REFUSE, 1, 4, 2, 10)
        protocol.frame(10)
    protocol.answer(km.ACK_REFUSE, 1, 4, 2, 10)
    assert protocol.request(4, table, True)
    protocol.answer(km.ACK_REFUSE, 1, 4, 2, 10)
    sent = [protocol.frame(10)]
    protocol.answer(km.ACK_ACCEPT, 1, 4, 2, 10)
    sent += [protocol.frame(10) for _ in range(3)]
    assert [item[5] for item in sent] == [0, 2, 1, 0] and sent[-1][0] == 4, sent
    assert protocol.tx_switches == 1 and protocol.failed == 0


def run_protocol_check(overheads, reads, switches, start_mode=1, table=None, switch_cfg=0x0302):
    """TransmitCheck rules on frames whose row 0 goes out every 100 cycles."""
    cfg = km.FrmConfig(2, 32, 8, 8, 8)
    host = km.HostState(cfg)
    for entry, value in enumerate(table or table_with(m1=28, m2=14, m3=7)):
        host.table[entry].set(0, value)
    host.start_mode.set(0, start_mode)
    host.switch_cfg.set(0, switch_cfg)
    host.ctrl.set(10, 1)
    host.switches = switches

    class Reads:
        pass

    receiver = Reads()
    receiver.reads = [km.ReadOverhead(cycle, cycle + 5, item) for cycle, item in reads]
    receiver.answer = km.Timeline((0, 0, 0))
    check = km.TransmitCheck(cfg, host, receiver)
    frames = [km.TxFrame(0, 100 + 100 * index, item, True) for index, item in enumerate(overheads)]
    check._protocol(0, 10, None, frames)
    return check


def oh(fc, mode=1, req=0, req_id=0, req_mode=0, req_rows=0, cd=0, ack=0, ack_id=0, ack_mode=0):
    return km.Overhead(fc=fc, mode=mode, rows=0, req=req, req_id=req_id, req_mode=req_mode,
                       req_rows=req_rows, cd=cd, ack=ack, ack_id=ack_id, ack_mode=ack_mode)


@test
def protocol_rules_of_the_checker():
    accept = oh(0, ack=km.ACK_ACCEPT, ack_id=1, ack_mode=2)
    good = [oh(0), oh(1, req=1, req_id=1, req_mode=2, req_rows=14),
            oh(2, req=1, req_id=1, req_mode=2, req_rows=14, cd=2),
            oh(3, req=1, req_id=1, req_mode=2, req_rows=14, cd=1), oh(4, mode=2, req_id=1)]
    check = run_protocol_check(good, [(240, accept)], [(150, 2)])
    assert len(check.events['tx_switch']) == 1

    # Countdown with no accept, or with a stale one
    expect_mismatch(lambda: run_protocol_check(good, [], [(150, 2)]), 'no accept')
    stale = oh(0, ack=km.ACK_ACCEPT, ack_id=0, ack_mode=2)
    expect_mismatch(lambda: run_protocol_check(good, [(240, stale)], [(150, 2)]), 'no accept')

    # Accept read long before the frame that should start the countdown
    late = good[:2] + [oh(2, req=1, req_id=1, req_mode=2, req_rows=14)]
    expect_mismatch(lambda: run_protocol_check(late, [(205, accept)], [(150, 2)]),
                    'expected a countdown')

    # Timeout at T = 3 frames
    timeout = [oh(0)] + [oh(index, req=1, req_id=1, req_mode=2, req_rows=14)
                         for index in range(1, 4)] + [oh(4, req_id=1)]
    check = run_protocol_check(timeout, [], [(150, 2)])
    assert len(check.events['fail_switch']) == 1
    longer = timeout[:4] + [oh(4, req=1, req_id=1, req_mode=2, req_rows=14)]
    expect_mismatch(lambda: run_protocol_check(longer, [], [(150, 2)]), 'expected to end')
    early = timeout[:3] + [oh(3, req_id=1)]
    expect_mismatch(lambda: run_protocol_check(early, [], [(150, 2)]), 'no refuse')

    # No timeout once an accept was taken before the row 0
    expect_mismatch(lambda: run_protocol_check(timeout, [(440, accept)], [(150, 2)]),
                    'an accept taken')

    # Refuse ends the request, but only with its ACK_ID and ACK_MODE
    refuse = oh(0, ack=km.ACK_REFUSE, ack_id=1, ack_mode=2)
    ended = timeout[:2] + [oh(2, req_id=1)]
    assert run_protocol_check(ended, [(240, refuse)], [(150, 2)]).events['fail_switch']
    other = oh(0, ack=km.ACK_REFUSE, ack_id=1, ack_mode=3)
    expect_mismatch(lambda: run_protocol_check(ended, [(240, other)], [(150, 2)]), 'no refuse')

    # A kept answer that names the new request is stale until the far end
    # sends another answer
    expect_mismatch(lambda: run_protocol_check(good, [(120, accept), (240, accept)], [(150, 2)]),
                    'no accept')
    check = run_protocol_check(good, [(20, accept), (120, oh(0)), (240, accept)], [(150, 2)])
    assert len(check.events['tx_switch']) == 1
    expect_mismatch(lambda: run_protocol_check(ended, [(120, refuse), (240, refuse)], [(150, 2)]),
                    'no refuse')
    check = run_protocol_check(timeout, [(120, refuse), (240, refuse), (340, refuse)], [(150, 2)])
    assert len(check.events['fail_switch']) == 1
    check = run_protocol_check(ended, [(140, accept), (240, refuse)], [(150, 2)])
    assert check.events['fail_switch']

    # A read around the serve cycle of the SWITCH write may fall on either side
    expect_mismatch(lambda: run_protocol_check(good, [(50, accept), (150, accept),
                                                      (240, accept)], [(150, 2)]), 'no accept')
    check = run_protocol_check(good, [(50, oh(0)), (147, accept)], [(150, 2)])
    assert len(check.events['tx_switch']) == 1

    # REQ_ID must toggle and REQ_ROWS follow the table
    expect_mismatch(lambda: run_protocol_check([oh(0), oh(1, req=1, req_id=0, req_mode=2,
                                                            req_rows=14)], [], [(150, 2)]),
                    'REQ_ID')
    expect_mismatch(lambda: run_protocol_check([oh(0), oh(1, req=1, req_id=1, req_mode=2,
                                                            req_rows=13)], [], [(150, 2)]),
                    'REQ_ROWS')
    expect_mismatch(lambda: run_protocol_check([oh(0), oh(2)], [], []), 'FC')


# =============================================================================
# Round trip through the line
# =============================================================================

def transmit(cfg, cycles, rows_by_mode, mode, rng, client_rate=1.0, all_rows=False):
    tx = km.Transmitter(cfg)
    table = [0] * km.NUM_MODES
    table[mode] = rows_by_mode
    tx.enable(mode)
    tx.end_cycle(None)
    client = []
    line_cycles = []
    line_rows = []
    kinds = []
    for cycle in range(1, cycles):
        pushed = None
        if tx.tready and rng.random() < client_rate:
            pushed = rng.integers(0, 1 << 32, cfg.lanes, dtype=np.uint64).astype(np.uint32)
            client.append(pushed)
        tx.present()
        kind, _, words = tx.transfer(table, (0, 0, 0), km.SWITCH_CFG_RESET)
        line_cycles.append(cycle)
        line_rows.append(words.copy())
        kinds.append(kind)
        tx.end_cycle(pushed)
    return (table, np.array(client, np.uint32), np.array(line_cycles, np.int64),
            np.array(line_rows, np.uint32), np.array(kinds))


def receive(cfg, table, records, ctrl=2, writes=()):
    host = km.HostState(cfg)
    for entry, value in enumerate(table):
        host.table[entry].set(0, value)
    for cycle, entry, value in writes:
        host.table[entry].set(cycle, value)
    host.ctrl.set(0, ctrl)
    cycles = np.array([record[0] for record in records], np.int64)
    masks = np.array([record[1] for record in records], np.int64)
    words = np.array([record[2] for record in records], np.uint32).reshape(-1, cfg.lanes)
    return km.Receiver(cfg, host).run(cycles, masks, words, int(cycles[-1]) + 1)


def delivered(receiver):
    data = np.concatenate([delivery.data for delivery in receiver.deliveries])
    user = np.concatenate([delivery.user for delivery in receiver.deliveries])
    return data, user


def sure(events):
    return [event for event in events if not event.optional]


def contiguous_in(run, sent):
    start = np.flatnonzero(np.all(sent == run[0], axis=1))
    return any(np.array_equal(sent[index:index + len(run)], run) for index in start)


@test
def round_trip_offset_skew_permutation():
    cfg = km.FrmConfig(4, 256, 64, 8, 8)
    rng = np.random.default_rng(5)
    table, client, cycles, rows, kinds = transmit(cfg, 256 * 12, 189, 2, rng)
    setup = ks.LineSetup(offsets=[0, 7, 31, 16], skews=[0, 30, 12, 5], permutation=[2, 0, 3, 1],
                         valid_rate=0.97)
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, rows, rng))
    data, user = delivered(receiver)
    assert len(data) >= 189 * 6, len(data)
    assert contiguous_in(data, client)
    assert np.all(user >> 3 == 2) and not np.any(user & km.USER_LOSS)
    first = np.flatnonzero(user & km.USER_FIRST)
    assert np.all(np.diff(first) == 189)
    lane_numbers = [runs[0].numbers.values[-1] for runs in receiver.lanes]
    assert lane_numbers == [1, 3, 0, 2], lane_numbers
    offsets = [runs[0].states.values[-1][1] for runs in receiver.lanes]
    assert offsets == [0, 7, 31, 16], offsets
    assert not any(sure(receiver.events[name]) for name in ('crc', 'fc', 'skew', 'align_loss',
                                                            'drop_frame', 'mismatch'))
    assert not any(receiver.bip_events)


@test
def round_trip_every_offset_and_all_rows():
    cfg = km.FrmConfig(2, 64, 8, 8, 8)
    for offset in range(32):
        rng = np.random.default_rng(offset)
        table, client, cycles, rows, kinds = transmit(cfg, 64 * 8, 45, 5, rng)
        setup = ks.LineSetup(offsets=[offset, 31 - offset], skews=[0, 3], permutation=[1, 0])
        receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, rows, rng), ctrl=6)
        data, user = delivered(receiver)
        payload = (user & km.USER_FEC) == 0
        assert np.all(np.diff(np.flatnonzero(user & km.USER_FIRST)) == cfg.data_rows), offset
        assert int(np.sum(~payload)) % (cfg.data_rows - 45) == 0
        assert not np.any(data[~payload]), offset
        assert contiguous_in(data[payload], client), offset


@test
def skew_above_limit_is_counted():
    cfg = km.FrmConfig(2, 64, 8, 8, 8)
    rng = np.random.default_rng(3)
    table, client, cycles, rows, kinds = transmit(cfg, 64 * 10, 60, 1, rng)
    setup = ks.LineSetup(offsets=[3, 3], skews=[0, 5], permutation=[0, 1])
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, rows, rng))
    assert len(sure(receiver.events['skew'])) > 2 and not receiver.deliveries
    skews = receiver.skews[0].values + receiver.skews[1].values
    assert max(skews) == cfg.deskew_depth // 2 + 1, skews
    setup = ks.LineSetup(offsets=[3, 3], skews=[0, 4], permutation=[0, 1])
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, rows, rng))
    assert not sure(receiver.events['skew']) and len(receiver.deliveries[0].data)


@test
def deskew_starts_every_lane_in_one_frame():
    cfg = km.FrmConfig(4, 256, 64, 8, 8)
    rng = np.random.default_rng(11)
    table, client, cycles, rows, kinds = transmit(cfg, 256 * 16, 200, 1, rng)
    setup = ks.LineSetup(offsets=[4, 17, 0, 29], skews=[0, 32, 32, 32], permutation=[1, 3, 0, 2])
    records = ks.apply_line(cfg, setup, cycles, rows, rng)
    for enable in range(300, 300 + cfg.frame_words, 5):
        host = km.HostState(cfg)
        host.table[1].set(0, 200)
        host.ctrl.set(enable, 2)
        line = np.array([record[0] for record in records], np.int64)
        masks = np.array([record[1] for record in records], np.int64)
        words = np.array([record[2] for record in records], np.uint32).reshape(-1, cfg.lanes)
        receiver = km.Receiver(cfg, host).run(line, masks, words, int(line[-1]) + 1)
        assert not receiver.events['skew'], enable
        assert receiver.deliveries and len(receiver.deliveries[0].data) >= 200 * 6, enable
        skews = [timeline.values[-1] for timeline in receiver.aligned_skews]
        assert sorted(skews) == [0, 0, 0, 32], (enable, skews)


def spread(cfg, skews, offsets, permutation, enable=0, frames=12, seed=1, end=None):
    """Receiver of a mode 1 stream with per-lane skews, enabled in a given cycle,
    over the words received before an optional end cycle."""
    rng = np.random.default_rng(seed)
    payload = cfg.data_rows * 3 // 5
    table, client, cycles, rows, kinds = transmit(cfg, cfg.frame_words * frames, payload, 1, rng)
    setup = ks.LineSetup(offsets=offsets, skews=skews, permutation=permutation)
    records = [record for record in ks.apply_line(cfg, setup, cycles, rows, rng)
               if end is None or record[0] < end]
    host = km.HostState(cfg)
    host.table[1].set(0, payload)
    host.ctrl.set(enable, 2)
    line = np.array([record[0] for record in records], np.int64)
    masks = np.array([record[1] for record in records], np.int64)
    words = np.array([record[2] for record in records], np.uint32).reshape(-1, cfg.lanes)
    return km.Receiver(cfg, host).run(line, masks, words, int(line[-1]) + 1), client


@test
def lanes_spread_over_a_frame_count_skew_errors():
    for frame_words, depth in ((512, 128), (256, 64)):
        cfg = km.FrmConfig(8, frame_words, depth, 8, 8)
        half = depth // 2
        step = frame_words // cfg.lanes
        permutation = [5, 2, 7, 0, 3, 6, 1, 4]
        receiver, _ = spread(cfg, [step * lane for lane in range(8)], [12] * 8, permutation)
        for lane, runs in enumerate(receiver.lanes):
            assert runs[0].states.values[-1][0] == km.LOCKED, (frame_words, lane)
            assert runs[0].numbers.values[-1] == permutation.index(lane), (frame_words, lane)

        # The attempt starts at a row 0 of lane 0, which goes over after
        # DeskewDepth/2 + 1 words while lane 1 has written only its row 0.
        # The next one waits for lane 0's second row 0 after the error.
        errors = sure(receiver.events['skew'])
        assert len(errors) >= 3 and len(errors) == len(receiver.events['skew']), frame_words
        starts = [event.early for event in errors]
        assert np.all(np.diff(starts) == 2 * frame_words), (frame_words, starts)
        for cycle in starts:
            skews = [receiver.skews[lane].at(cycle) for lane in range(8)]
            assert skews == [half + 1, 1] + [0] * 6, (frame_words, cycle, skews)
        assert receiver.aligned.values == [False] and not receiver.deliveries, frame_words

        # Lane 0 goes over even when the trace ends before the last row 0
        receiver, _ = spread(cfg, [step * lane for lane in range(8)], [12] * 8, permutation,
                             end=starts[-1] + 8)
        assert [event.early for event in sure(receiver.events['skew'])] == starts, frame_words

        # One lane late by more than the limit, found by the row rule. The
        # retries go over on the early lanes and on the late one in turn.
        late = [0] * 8
        late[3] = half + depth // 4 + 4
        receiver, _ = spread(cfg, late, [12] * 8, permutation)
        errors = sure(receiver.events['skew'])
        starts = [event.early for event in errors]
        assert len(errors) >= 6 and not receiver.deliveries, frame_words
        assert set(np.diff(starts)) == {late[3], frame_words - late[3]}, (frame_words, starts)
        for index, cycle in enumerate(starts):
            skews = [receiver.skews[lane].at(cycle) for lane in range(8)]
            expected = [0 if (lane == 3) == (index % 2 == 0) else half + 1 for lane in range(8)]
            assert skews == expected, (frame_words, index, skews)

        # A skew at the limit aligns from any enable cycle with no error
        skews = [round(half * lane / 7) for lane in range(8)]
        offsets = [3, 31, 0, 17, 8, 22, 5, 12]
        for enable in range(0, frame_words, frame_words // 16 + 5):
            receiver, client = spread(cfg, skews, offsets, permutation, enable, seed=enable)
            assert not receiver.events['skew'], (frame_words, enable)
            shown = [receiver.aligned_skews[lane].values[-1] for lane in range(8)]
            assert shown == [half - skew for skew in skews], (frame_words, enable, shown)
            data, user = delivered(receiver)
            assert len(data) >= 4 * (cfg.data_rows * 3 // 5), (frame_words, enable)
            assert contiguous_in(data, client) and not np.any(user & km.USER_LOSS)


@test
def line_errors_counted_not_lost():
    cfg = km.FrmConfig(4, 256, 64, 8, 8)
    rng = np.random.default_rng(9)
    table, client, cycles, rows, kinds = transmit(cfg, 256 * 40, 252, 1, rng)
    setup = ks.LineSetup(offsets=[5, 9, 0, 30], skews=[3, 0, 9, 1], permutation=[3, 2, 1, 0],
                         error_ratio=1e-2)
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, rows, rng))
    assert not any(runs[0].lock_losses for runs in receiver.lanes)
    assert not receiver.events['align_loss'] and not receiver.events['mismatch']
    assert sum(len(events) for events in receiver.bip_events) > 50
    assert receiver.events['crc']
    decided = [frame for frame in receiver.frames if frame['mode'] is not None]
    assert all(frame['mode'] == 1 for frame in decided) and len(decided) >= 34


@test
def lost_lock_after_four_missing_patterns():
    cfg = km.FrmConfig(2, 64, 8, 8, 8)
    rng = np.random.default_rng(4)
    table, client, cycles, rows, kinds = transmit(cfg, 64 * 16, 60, 1, rng)
    damaged = rows.copy()
    zero_rows = np.flatnonzero(kinds == km.KIND_ALIGN)
    damaged[zero_rows[8:11], 0] ^= 0x7F000000
    setup = ks.LineSetup(offsets=[0, 0], skews=[0, 0], permutation=[0, 1])
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, damaged, rng))
    assert not receiver.lanes[0][0].lock_losses
    assert len(receiver.events['drop_frame']) == 3
    damaged[zero_rows[11], 0] ^= 0x7F000000
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, damaged, rng))
    assert len(receiver.lanes[0][0].lock_losses) == 1
    assert len(receiver.events['align_loss']) == 1


@test
def frame_check_takes_six_bit_errors():
    cfg = km.FrmConfig(2, 64, 8, 8, 8)
    rng = np.random.default_rng(6)
    table, client, cycles, rows, kinds = transmit(cfg, 64 * 16, 60, 1, rng)
    zero_rows = np.flatnonzero(kinds == km.KIND_ALIGN)
    setup = ks.LineSetup(offsets=[5, 0], skews=[0, 1], permutation=[0, 1])
    damaged = rows.copy()
    damaged[zero_rows[8], 0] ^= 0x0000003F
    damaged[zero_rows[9], 1] ^= 0x81000101
    damaged[zero_rows[10], 0] ^= 0x24000000
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, damaged, rng))
    assert not receiver.events['drop_frame'] and not receiver.events['align_loss']
    assert not any(runs[0].lock_losses for runs in receiver.lanes)
    assert sum(frame['align'] for frame in receiver.frames) == len(receiver.frames)
    damaged[zero_rows[12], 1] ^= 0x0000007F
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, damaged, rng))
    assert len(receiver.events['drop_frame']) == 1 and not receiver.events['align_loss']


@test
def stalled_lane_fills_the_stores():
    cfg = km.FrmConfig(2, 64, 8, 8, 8)
    rng = np.random.default_rng(8)
    table, client, cycles, rows, kinds = transmit(cfg, 64 * 16, 60, 1, rng)
    setup = ks.LineSetup(offsets=[3, 9], skews=[0, 2], permutation=[0, 1])
    records = ks.apply_line(cfg, setup, cycles, rows, rng)

    # Lane 1 holds its valid low for a while and then sends what it held
    stall_from, stall_cycles = 64 * 8 + 10, cfg.deskew_depth + 4
    words = {0: [], 1: []}
    for cycle, mask, row in records:
        for lane in (0, 1):
            if mask >> lane & 1:
                shift = stall_cycles if lane == 1 and cycle >= stall_from else 0
                words[lane].append((cycle + shift, int(row[lane])))
    merged = {}
    for lane in (0, 1):
        for cycle, word in words[lane]:
            merged.setdefault(cycle, {})[lane] = word
    stalled = [(cycle, sum(1 << lane for lane in merged[cycle]),
                np.array([merged[cycle].get(lane, 0) for lane in (0, 1)], np.uint32))
               for cycle in sorted(merged)]
    receiver = receive(cfg, table, stalled)
    assert len(receiver.events['align_loss']) == 1
    assert not any(runs[0].lock_losses for runs in receiver.lanes)
    assert len(receiver.deliveries) == 1 and receiver.deliveries[0].cut == 'loss'

    # The line runs at full rate, so lane 1 stays behind by more than the limit
    after = [event for event in sure(receiver.events['skew']) if event.early > stall_from]
    assert len(after) >= 4


# =============================================================================
# Receiver mode rules
# =============================================================================

def frame_stream(cfg, table, plan, rng):
    """Rows of consecutive frames from (mode, fields, damage) entries.

    damage maps a logical lane to a mask XORed into its overhead low word.
    """
    rows = []
    bips = [0] * cfg.lanes
    for number, (mode, fields, damage) in enumerate(plan):
        overhead = km.Overhead(fc=number & 0xFF, mode=mode, rows=table[mode], **fields)
        beats = rng.integers(0, 1 << 32, (cfg.data_rows, cfg.lanes), dtype=np.uint64) \
            .astype(np.uint32)
        frame, kinds, _ = km.build_frame(cfg, overhead, bips, beats)
        bips = km.frame_bip(frame, kinds)
        for lane, mask in (damage or {}).items():
            frame[3, lane] ^= mask
        rows.append(frame)
    rows = np.concatenate(rows)
    return np.arange(1, len(rows) + 1, dtype=np.int64), rows


def decide(plan, table=None, lanes=4, writes=()):
    cfg = km.FrmConfig(lanes, 64, 8, 8, 8)
    table = table or [0, 60, 30, 15, 0, 0, 0, 0]
    rng = np.random.default_rng(1)
    cycles, rows = frame_stream(cfg, table, plan, rng)
    setup = ks.LineSetup(offsets=[0] * lanes, skews=[0] * lanes)
    receiver = receive(cfg, table, ks.apply_line(cfg, setup, cycles, rows, rng), writes=writes)
    return receiver, [(frame['rule'], frame['mode']) for frame in receiver.frames]


@test
def mode_rules():
    steady = [(1, {}, None)] * 6
    receiver, rules = decide(steady + [(2, {}, None)] + [(2, {}, None)] * 2)
    assert rules[:2] == [(2, 1), (1, 1)] and rules[-3:] == [(2, 2), (1, 2), (1, 2)], rules
    assert len(receiver.events['mismatch']) == 1

    # No good overhead keeps E, and one good one alone still confirms it
    bad = {lane: 1 for lane in range(4)}
    receiver, rules = decide(steady + [(1, {}, bad), (1, {}, {0: 1, 1: 1, 2: 1})] + steady)
    assert (3, 1) in rules and rules.count((1, 1)) >= 6 and not receiver.events['drop_frame']
    assert len(sure(receiver.events['crc'])) == 2

    # A single good overhead that names another mode makes the frame unknown
    other = [(3, {}, {lane: 1 for lane in (1, 2, 3)})]
    table = [0, 60, 30, 15, 0, 0, 0, 0]
    receiver, rules = decide(steady + other + steady, table)
    assert (4, None) in rules and len(receiver.events['drop_frame']) == 1, rules
    assert rules[rules.index((4, None)) + 1][0] == 2


@test
def scheduled_switch():
    table = [0, 60, 30, 15, 0, 0, 0, 0]
    request = dict(req=1, req_id=1, req_mode=3, req_rows=15)
    plan = [(1, {}, None)] * 5 + [(1, dict(request, cd=cd), None) for cd in (3, 2, 1)] \
        + [(3, {}, None)] * 4
    receiver, rules = decide(plan, table)
    assert rules[-4:] == [(1, 3)] * 4, rules
    assert len(receiver.events['rx_switch']) == 1 and not receiver.events['mismatch']

    # Every countdown overhead damaged but one, and the switch frame unreadable
    bad = {lane: 1 for lane in range(4)}
    countdown = [(1, dict(request, cd=3), None), (1, dict(request, cd=2), bad),
                 (1, dict(request, cd=1), bad), (3, {}, bad)]
    plan = [(1, {}, None)] * 5 + countdown + [(3, {}, None)] * 3
    receiver, rules = decide(plan, table)
    assert rules[-4:] == [(3, 3), (1, 3), (1, 3), (1, 3)], rules
    assert not receiver.events['rx_switch']

    # A schedule is not made for a mode whose P differs here
    plan = [(1, {}, None)] * 5 + [(1, dict(request, req_rows=14, cd=cd), None)
                                  for cd in (3, 2, 1)] + [(3, {}, None)] * 3
    receiver, rules = decide(plan, table)
    assert rules[-3:] == [(2, 3), (1, 3), (1, 3)], rules
    assert len(receiver.events['mismatch']) == 1


@test
def answer_and_accepted_mode():
    table = [0, 60, 30, 15, 0, 0, 0, 0]
    request = dict(req=1, req_id=1, req_mode=2, req_rows=30)
    plan = [(1, {}, None)] * 4 + [(1, request, None)] * 2 + [(1, {}, None)] * 3
    receiver, _ = decide(plan, table)
    answers = receiver.answer.values
    assert (km.ACK_ACCEPT, 1, 2) in answers and answers[-1] == (km.ACK_NONE, 1, 2), answers
    assert 2 in receiver.accept.values and receiver.accept.values[-1] is None
    plan = [(1, {}, None)] * 4 + [(1, dict(request, req_rows=29), None)] + [(1, {}, None)] * 3
    receiver, _ = decide(plan, table)
    assert (km.ACK_REFUSE, 1, 2) in receiver.answer.values
    assert 2 not in receiver.accept.values


@test
def accepted_mode_follows_the_answer():
    table = [0, 60, 30, 15, 0, 0, 0, 0]
    request = dict(req=1, req_id=1, req_mode=2, req_rows=30)
    steady = [(1, {}, None)] * 4

    # A refuse of the same request releases the accepted mode
    plan = steady + [(1, request, None), (1, dict(request, req_rows=29), None)] + steady
    receiver, _ = decide(plan, table)
    assert receiver.accept.values[-2:] == [2, None], receiver.accept.values

    # A new accept replaces it
    other = dict(req=1, req_id=0, req_mode=3, req_rows=15)
    plan = steady + [(1, request, None), (1, other, None)] + steady
    receiver, _ = decide(plan, table)
    assert receiver.accept.values[-3:] == [2, 3, None], receiver.accept.values

    # A frame decided in the accepted mode releases it at once
    plan = steady + [(1, request, None), (2, {}, None)] + steady[:1]
    receiver, rules = decide(plan, table)
    assert receiver.accept.values[-2:] == [2, None] and (2, 2) in rules, receiver.accept.values


@test
def no_good_overhead_after_an_accept_is_dropped():
    table = [0, 60, 30, 15, 0, 0, 0, 0]
    request = dict(req=1, req_id=1, req_mode=2, req_rows=30)
    bad = {lane: 1 for lane in range(4)}
    steady = [(1, {}, None)] * 4

    # Accepted mode held without a schedule: rule 4
    plan = steady + [(1, request, None), (1, {}, bad)] + steady
    receiver, rules = decide(plan, table)
    dropped = rules.index((4, None))
    assert rules[dropped - 1] == (1, 1) and rules[dropped + 1] == (2, 1), rules
    assert len(receiver.events['drop_frame']) == 1
    users = np.concatenate([delivery.user for delivery in receiver.deliveries])
    frames = np.concatenate([delivery.frame for delivery in receiver.deliveries])
    assert users[np.flatnonzero(frames == dropped + 1)[0]] & km.USER_LOSS

    # With the schedule made, or with no accept, rule 3 keeps E
    plan = steady + [(1, dict(request, cd=2), None), (1, {}, bad)]
    receiver, rules = decide(plan + [(2, {}, None)] * 2, table)
    assert rules[-3:] == [(3, 1), (1, 2), (1, 2)] and not receiver.events['drop_frame'], rules
    plan = steady + [(1, dict(request, req_rows=29), None), (1, {}, bad)] + steady
    receiver, rules = decide(plan, table)
    assert (3, 1) in rules and not receiver.events['drop_frame'], rules


def decide_hosted(plan, accesses, resets=()):
    """decide() under the host writes and resets of a trace."""
    cfg = km.FrmConfig(4, 64, 8, 8, 8)
    rng = np.random.default_rng(1)
    cycles, rows = frame_stream(cfg, [0, 60, 30, 15, 0, 0, 0, 0], plan, rng)
    setup = ks.LineSetup(offsets=[0] * cfg.lanes, skews=[0] * cfg.lanes)
    records = ks.apply_line(cfg, setup, cycles, rows, rng)
    line = np.array([record[0] for record in records], np.int64)
    masks = np.array([record[1] for record in records], np.int64)
    words = np.array([record[2] for record in records], np.uint32).reshape(-1, cfg.lanes)
    host = km.apply_host(cfg, accesses, resets)
    receiver = km.Receiver(cfg, host).run(line, masks, words, int(line[-1]) + 1)
    return receiver, [(frame['rule'], frame['mode']) for frame in receiver.frames]


@test
def no_good_overhead_after_an_enable_waits_for_an_idle_read():
    request = dict(req=1, req_id=1, req_mode=2, req_rows=30)
    bad = {lane: 1 for lane in range(4)}
    countdown = [(1, dict(request, cd=cd), None) for cd in range(7, 0, -1)]
    plan = [(1, {}, None)] * 4 + [(1, request, None)] + countdown \
        + [(2, {}, bad), (2, {}, None), (2, {}, bad), (2, {}, None), (2, {}, None)]
    load = [access(0, True, km.REG_MODE_TABLE + 4, 60),
            access(1, True, km.REG_MODE_TABLE + 8, 30), access(2, True, km.REG_CTRL, 2)]

    # Unbroken, the switch frame takes the scheduled mode by rule 3
    receiver, rules = decide_hosted(plan, load)
    assert rules[-6:] == [(1, 1), (3, 2), (1, 2), (3, 2), (1, 2), (1, 2)], rules
    assert not receiver.events['drop_frame'] and not receiver.events['mismatch']

    # The far end counts down across a reset, or a clear and set of RX_EN,
    # that empties entry 2 here. Realigned at the CD 1 frame, this end refuses
    # and makes no schedule. The host loads entry 2 again after the switch
    # frame, which arrives with every overhead bad.
    refill = [access(64 * 12 + 45, True, km.REG_MODE_TABLE + 8, 30)]
    breaks = {'reset': ([access(462, True, km.REG_MODE_TABLE + 4, 60),
                         access(464, True, km.REG_CTRL, 2)], [460]),
              'RX_EN': ([access(460, True, km.REG_CTRL, 0),
                         access(462, True, km.REG_MODE_TABLE + 8, 0),
                         access(464, True, km.REG_CTRL, 2)], [])}
    for name, (accesses, resets) in breaks.items():
        receiver, rules = decide_hosted(plan, load + accesses + refill, resets)
        first = next(index for index, frame in enumerate(receiver.frames)
                     if frame['early'] > 465)
        after = receiver.frames[first:]
        assert after[0]['read'].cd == 1, (name, after[0]['read'])
        assert receiver.answer.at(after[0]['early']) == (km.ACK_REFUSE, 1, 2), name
        assert receiver.schedule.during(465, after[-1]['late']) == [None], name
        assert receiver.accept.during(465, after[-1]['late']) == [None], name

        # Switch frame dropped by rule 4, and rule 3 back after a read with REQ = 0
        assert rules[first:] == [(2, 1), (4, None), (2, 2), (3, 2), (1, 2), (1, 2)], (name, rules)
        assert len(receiver.events['drop_frame']) == 1 and not receiver.events['mismatch'], name
        users = np.concatenate([delivery.user for delivery in receiver.deliveries])
        frames = np.concatenate([delivery.frame for delivery in receiver.deliveries])
        assert not users[np.flatnonzero(frames == first)[0]] & km.USER_LOSS, name
        assert users[np.flatnonzero(frames == first + 2)[0]] & km.USER_LOSS, name


@test
def table_write_around_the_comparison():
    table = [0, 60, 30, 15, 0, 0, 0, 0]
    request = dict(req=1, req_id=1, req_mode=2, req_rows=30)
    plan = [(1, {}, None)] * 4 + [(1, request, None)] + [(1, {}, None)] * 3

    # A write that lands at the overhead rows was read by the comparison
    early = 4 * 64 + 4
    for landed in (early - 1, early + 2, early + 12):
        receiver, _ = decide(plan, table, writes=[(landed, 2, 29)])
        assert (km.ACK_REFUSE, 1, 2) in receiver.answer.values, landed
        assert (km.ACK_ACCEPT, 1, 2) not in receiver.answer.values, landed

    # One that lands after the frame was not
    receiver, _ = decide(plan, table, writes=[(early + 64, 2, 29)])
    assert (km.ACK_ACCEPT, 1, 2) in receiver.answer.values


# =============================================================================
# Registers and interrupt
# =============================================================================

def host_check(accesses):
    cfg = km.FrmConfig(4, 256, 64, 8, 8)
    host = km.apply_host(cfg, accesses)
    receiver = km.Receiver(cfg, host)
    check = km.HostCheck(cfg, host, receiver, km.TransmitCheck(cfg, host, receiver))
    return host, check.writes(accesses)


def access(cycle, write, addr, data, resp=0):
    return km.HostAccess(cycle, write, addr, data, resp)


@test
def register_rules():
    writes = [access(10, True, km.REG_IRQ_ENABLE, 1 << km.ST_REFUSED),
              access(100, True, km.REG_SWITCH, 2, 2),
              access(300, True, km.REG_MODE_TABLE + 8, 253, 2),
              access(310, True, km.REG_MODE_TABLE + 8, 252),
              access(320, True, km.REG_CTRL, 1, 2),
              access(330, True, km.REG_SWITCH_CFG, 0x0100, 2),
              access(340, True, 0xE0, 5, 2),
              access(350, True, km.REG_ID, 5)]
    reads = [access(400, False, km.REG_REFUSED, 4), access(402, False, km.REG_STATUS, 0x100),
             access(404, False, km.REG_CAP, 256 | 4 << 13 | 6 << 17 | 3 << 21 | 3 << 25),
             access(406, False, km.REG_ID, km.ID_VALUE),
             access(408, False, km.REG_MODE_TABLE + 8, 252), access(410, False, 0xF0, 0, 2),
             access(412, False, km.REG_LANE_STATUS + 28, 0)]
    host, check = host_check(writes + reads)
    check.reads(reads)
    assert km.FrmConfig().cap() == 0x066E8400

    for wrong in (access(400, False, km.REG_REFUSED, 3), access(402, False, km.REG_STATUS, 0),
                  access(404, False, km.REG_CAP, 0x066E8400), access(410, False, 0xF0, 0, 0)):
        expect_mismatch(lambda: check.reads([wrong]), 'host cycle')
    for wrong in (access(300, True, km.REG_MODE_TABLE + 8, 253, 0),
                  access(320, True, km.REG_CTRL, 1, 0), access(340, True, 0xE0, 5, 0)):
        expect_mismatch(lambda: host_check([wrong]), 'resp expected')

    # Counter read in the cycles after the event may see it or not
    host, check = host_check(writes[:2])
    check.reads([access(101, False, km.REG_REFUSED, 0), access(101, False, km.REG_REFUSED, 1)])
    check.reads([access(100 + km.EVENT_MARGIN + 1, False, km.REG_REFUSED, 1)])
    clear = [access(200, True, km.REG_CNT_CLEAR, 1), access(201, True, km.REG_STATUS, 0x3FF)]
    host, check = host_check(writes[:2] + clear)
    check.reads([access(210, False, km.REG_REFUSED, 0), access(210, False, km.REG_STATUS, 0)])


@test
def switch_refused_until_answered():
    cfg = km.FrmConfig(4, 256, 64, 8, 8)
    setup = [access(2, True, km.REG_MODE_TABLE + 4, 60), access(4, True, km.REG_MODE_TABLE + 8, 30),
             access(5, True, km.REG_SWITCH_CFG, 0x0101), access(6, True, km.REG_START_MODE, 1),
             access(8, True, km.REG_CTRL, 1), access(100, True, km.REG_SWITCH, 2)]

    # The wait after the first enable ends at the read at 40, after the row 0 at 20
    def run(accesses, reads=(), rows=()):
        host = km.apply_host(cfg, setup + accesses)
        receiver = km.Receiver(cfg, host)
        receiver.reads = [km.ReadOverhead(cycle, cycle + 10, item)
                          for cycle, item in [(40, oh(0))] + list(reads)]
        transmit = km.TransmitCheck(cfg, host, receiver)
        transmit.frames = [km.TxFrame(0, 20, oh(0), True)]
        transmit.frames += [km.TxFrame(1, row, oh(index, req_id=1), True)
                            for index, row in enumerate(rows)]
        check = km.HostCheck(cfg, host, receiver, transmit)
        check.writes(setup + accesses)
        check.reads([item for item in accesses if not item.write])

    run([access(200, True, km.REG_SWITCH, 2, 2), access(210, False, km.REG_TX_STATE, 0x0A11)])
    expect_mismatch(lambda: run([access(200, True, km.REG_SWITCH, 2)]), 'resp expected 2')
    expect_mismatch(lambda: run([access(210, False, km.REG_TX_STATE, 0x8A11)]), 'ANSWERED')

    # An answer with the request's ACK_ID answers it
    refuse = oh(0, ack=km.ACK_REFUSE, ack_id=1, ack_mode=2)
    run([access(300, True, km.REG_SWITCH, 2), access(290, False, km.REG_TX_STATE, 0x8A11)],
        [(250, refuse)])
    stale = oh(0, ack=km.ACK_ACCEPT, ack_id=0, ack_mode=2)
    expect_mismatch(lambda: run([access(300, True, km.REG_SWITCH, 2)], [(250, stale)]),
                    'resp expected 2')

    # Setting TX_EN answers it from the first read after the row 0 of the T-th
    # frame of that enable, here T = 3 and row 0 at 420
    enable = [access(200, True, km.REG_CTRL, 0), access(210, True, km.REG_CTRL, 1),
              access(212, True, km.REG_SWITCH_CFG, 0x0302)]
    rows = [220 + 100 * index for index in range(6)]
    plain = oh(0)
    run(enable + [access(300, True, km.REG_SWITCH, 2, 2)], [(250, plain)], rows)
    expect_mismatch(lambda: run(enable + [access(300, True, km.REG_SWITCH, 2)], [], rows),
                    'resp expected 2')
    run(enable + [access(500, True, km.REG_SWITCH, 2)], [(440, plain)], rows)
    run(enable + [access(500, True, km.REG_SWITCH, 2, 2)], [(400, plain)], rows)
    expect_mismatch(lambda: run(enable + [access(500, True, km.REG_SWITCH, 2)], [(400, plain)],
                                rows), 'resp expected 2')
    run(enable + [access(415, True, km.REG_SWITCH, 2, 2)], [(400, plain)], rows)
    run(enable + [access(500, False, km.REG_TX_STATE, 0x8801)], [(440, plain)], rows)

    # TX_EN cleared before that read restarts the wait
    cleared = enable + [access(430, True, km.REG_CTRL, 0)]
    run(cleared + [access(500, False, km.REG_TX_STATE, 0)], [(440, plain)], rows[:3])
    expect_mismatch(lambda: run(cleared + [access(500, False, km.REG_TX_STATE, 0x8000)],
                                [(440, plain)], rows[:3]), 'ANSWERED')


@test
def switch_refused_after_reset():
    cfg = km.FrmConfig(4, 256, 64, 8, 8)

    def setup(first):
        return [access(first, True, km.REG_MODE_TABLE + 4, 60),
                access(first + 2, True, km.REG_MODE_TABLE + 8, 30),
                access(first + 4, True, km.REG_START_MODE, 1),
                access(first + 6, True, km.REG_SWITCH_CFG, 0x0302),
                access(first + 8, True, km.REG_CTRL, 1)]

    # Row 0 every 256 cycles from the enable, so with T = 3 the wait ends at
    # the first read after the row 0 at enable + 522
    def run(accesses, reads, resets=(), enables=(10,)):
        writes = [item for first in enables for item in setup(first - 8)]
        host = km.apply_host(cfg, writes + accesses, resets)
        receiver = km.Receiver(cfg, host)
        receiver.reads = [km.ReadOverhead(cycle, cycle + 10, item) for cycle, item in reads]
        transmit = km.TransmitCheck(cfg, host, receiver)
        transmit.frames = [km.TxFrame(period, first + 10 + 256 * index, oh(index), True)
                           for period, first in enumerate(enables) for index in range(4)]
        check = km.HostCheck(cfg, host, receiver, transmit)
        check.writes(writes + accesses)
        check.reads([item for item in accesses if not item.write])

    refused = [access(12, True, km.REG_SWITCH, 2, 2), access(450, True, km.REG_SWITCH, 2, 2),
               access(452, False, km.REG_TX_STATE, 0x0001)]
    for ack_id in (0, 1):
        early = [(300, oh(0, ack=km.ACK_ACCEPT, ack_id=ack_id, ack_mode=2)),
                 (400, oh(0, ack=km.ACK_REFUSE, ack_id=ack_id, ack_mode=2))]
        run(refused, early)
        run(refused + [access(545, False, km.REG_TX_STATE, 0x0001),
                       access(600, True, km.REG_SWITCH, 2),
                       access(590, False, km.REG_TX_STATE, 0x8001)], early + [(560, oh(0))])
        expect_mismatch(lambda: run([access(12, True, km.REG_SWITCH, 2)], early), 'resp expected 2')
        expect_mismatch(lambda: run([access(450, True, km.REG_SWITCH, 2)], early),
                        'resp expected 2')
        for cycle in (452, 545):
            expect_mismatch(lambda: run([access(cycle, False, km.REG_TX_STATE, 0x8001)],
                                        early + [(560, oh(0))]), 'ANSWERED')
        expect_mismatch(lambda: run([access(600, True, km.REG_SWITCH, 2, 2)],
                                    early + [(560, oh(0))]), 'resp expected 0')

        # A reset forgets the answered request before it, and the far end's
        # answers to that request answer nothing
        request = access(600, True, km.REG_SWITCH, 2)
        answers = [(560, oh(0)), (700, oh(0, ack=km.ACK_ACCEPT, ack_id=1, ack_mode=2))]
        after = [(1000, oh(0, ack=km.ACK_ACCEPT, ack_id=ack_id, ack_mode=2)),
                 (1300, oh(0, ack=km.ACK_REFUSE, ack_id=ack_id, ack_mode=2))]
        twice = dict(resets=[900], enables=(10, 920))
        run([request, access(922, True, km.REG_SWITCH, 2, 2),
             access(1350, True, km.REG_SWITCH, 2, 2), access(1352, False, km.REG_TX_STATE, 0x0001),
             access(1500, True, km.REG_SWITCH, 2)], answers + after + [(1460, oh(0))], **twice)
        expect_mismatch(lambda: run([request, access(922, True, km.REG_SWITCH, 2)],
                                    answers + after, **twice), 'resp expected 2')
        expect_mismatch(lambda: run([request, access(1352, False, km.REG_TX_STATE, 0x8001)],
                                    answers + after, **twice), 'ANSWERED')


@test
def interrupt_follows_status():
    writes = [access(10, True, km.REG_IRQ_ENABLE, 1 << km.ST_REFUSED),
              access(100, True, km.REG_SWITCH, 2, 2), access(300, True, km.REG_STATUS, 0x100)]
    host, check = host_check(writes)
    good = (np.array([103, 302]), np.array([1, 0]))
    kc.check_irq(host, check, good, 400, 'A')
    for cycles, levels in (([], []), ([90, 302], [1, 0]), ([103], [1]), ([103, 301], [1, 0])):
        trace = (np.array(cycles, dtype=np.int64), np.array(levels, dtype=np.int64))
        expect_mismatch(lambda: kc.check_irq(host, check, trace, 400, 'A'), 'irq_A')

    # IRQ_ENABLE written in cycle 350 lowers irq_o in cycle 352
    writes[2:] = [access(350, True, km.REG_IRQ_ENABLE, 0)]
    host, check = host_check(writes)
    kc.check_irq(host, check, (np.array([103, 352]), np.array([1, 0])), 400, 'A')
    trace = (np.array([103, 351]), np.array([1, 0]))
    expect_mismatch(lambda: kc.check_irq(host, check, trace, 400, 'A'), 'irq_A cycle 351')


# =============================================================================
# Checker on model traces
# =============================================================================

@test
def checker_passes_and_fails_synthetic_cases():
    with tempfile.TemporaryDirectory() as folder:
        for kind in ('plain', 'gaps', 'refuse', 'errors', 'toggle'):
            ks.stock_case(os.path.join(folder, kind), kind, 1)
            kc.check_case(os.path.join(folder, kind))
        case = os.path.join(folder, 'switch')
        ks.stock_case(case, 'switch', 3, frames=36)
        kc.check_case(case)
        path = os.path.join(case, 'm_axis_B.txt')
        lines = open(path).read().splitlines()
        lines[200] = lines[200][:-1] + ('0' if lines[200][-1] != '0' else '1')
        open(path, 'w').write('\n'.join(lines) + '\n')
        expect_mismatch(lambda: kc.check_case(case), 'm_axis_B')
        os.remove(path)
        try:
            kc.check_case(case)
        except km.TraceError as error:
            assert 'missing' in str(error)
        else:
            raise AssertionError('missing trace accepted')


def main():
    failed = 0
    for function in TESTS:
        try:
            function()
            print(f'ok      {function.__name__}')
        except Exception:
            failed += 1
            print(f'FAILED  {function.__name__}')
            traceback.print_exc()
    print(f'{len(TESTS) - failed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
