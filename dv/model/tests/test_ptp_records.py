# =============================================================================
# test_ptp_records.py : source queues, record queue and readout words
# =============================================================================

from sps_ptp_model.records import (RECORD_QUEUE_DEPTH, SOURCE_QUEUE_DEPTH, SRC_EXT, SRC_RX, SRC_TX,
                                   Record, Records, record_from_words, record_words, source_number)


def record(source, index, seq):
    return Record(source, index, 1, 2, seq, 0x1122334455667788_9900, 0xABCD_0123_4567, 999_999_999, 0xBEEF)


def test_words_layout_and_round_trip():
    item = record(SRC_TX, 5, 0x4321)
    words = record_words(item)
    assert words[0] == 1 << 31 | 1 << 20 | 5 << 16 | 2 << 8 | 1
    assert words[1] == 0x9900 << 16 | 0x4321
    assert words[2:4] == [0x11223344, 0x55667788]
    assert words[4:] == [0xABCD, 0x01234567, 999_999_999, 0xBEEF]
    assert record_from_words(words) == item
    assert record_words(None) == [0] * 8 and record_from_words([0] * 8) is None


def test_source_order():
    assert [source_number(4, SRC_RX, 0), source_number(4, SRC_TX, 0), source_number(4, SRC_EXT, 1)] == [0, 4, 9]


def test_every_source_in_one_cycle_loses_nothing():
    queues = Records(4)
    for source in range(queues.sources):
        assert queues.offer(source, record(SRC_RX, 0, source))
    for _ in range(queues.sources):
        queues.move()
    assert queues.level() == queues.sources and not any(queues.drops)


def test_full_source_queue_drops_and_keeps_order():
    queues = Records(4)
    for seq in range(6):
        queues.offer(0, record(SRC_RX, 0, seq))
    assert queues.drops[0] == 2
    for _ in range(6):
        queues.move()
    assert [queues.pop().seq_id for _ in range(SOURCE_QUEUE_DEPTH)] == [0, 1, 2, 3]
    assert queues.pop() is None and queues.word(0) == 0


def test_record_queue_holds_256():
    queues = Records(1)
    for seq in range(RECORD_QUEUE_DEPTH + 10):
        queues.offer(0, record(SRC_RX, 0, seq))
        queues.move()
    assert queues.level() == RECORD_QUEUE_DEPTH
    assert queues.waiting() == 4 and queues.drops == [6, 0, 0, 0]
