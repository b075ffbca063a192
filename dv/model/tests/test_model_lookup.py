# =============================================================================
# test_lookup.py : cuckoo table and software placement
# =============================================================================

import random

import pytest

from sps_model.lookup import FlowTable, h3_index, load_rows
from sps_model.parser import lookup_key


def random_rows(seed):
    generator = random.Random(seed)
    return [[generator.randrange(1024) for _ in range(49)] for _ in range(4)]


def real_or_random_rows():
    try:
        return load_rows()
    except ImportError:
        return random_rows(1)


def test_h3_is_linear():
    rows = random_rows(2)[0]
    a, b = 0x1_2345_6789_ABCD, 0x0_F0F0_1234_5678
    assert h3_index(a ^ b, rows) == h3_index(a, rows) ^ h3_index(b, rows)


def test_lowest_way_wins():
    table = FlowTable(random_rows(3))
    key = lookup_key(1, 0xEF000001, 5004)
    indexes = table.indexes(key)
    table.commit(table.plan_insert(key, 7))
    way, index = table.find(key)
    from sps_model.lookup import StageWrite
    table.commit([StageWrite(3, indexes[3], 1, key, 9)])
    assert table.lookup(key) == (7 if way < 3 else 9)
    table.commit([StageWrite(0, indexes[0], 1, key, 11)])
    assert table.lookup(key) == 11


def test_two_thousand_keys_fit_with_staged_batches():
    table = FlowTable(real_or_random_rows())
    generator = random.Random(5)
    keys = set()
    while len(keys) < 2048:
        keys.add(lookup_key(generator.randrange(2), 0xEF000000 | generator.randrange(1 << 20),
                            generator.randrange(1 << 16)))
    longest = 0
    for number, key in enumerate(sorted(keys)):
        writes = table.plan_insert(key, number % 512)
        assert writes is not None and len(writes) <= 8
        longest = max(longest, len(writes))
        table.commit(writes)
    for number, key in enumerate(sorted(keys)):
        assert table.lookup(key) == number % 512
    assert longest > 1


def test_delete():
    table = FlowTable(random_rows(4))
    key = lookup_key(0, 0xEF000005, 1)
    table.commit(table.plan_insert(key, 2))
    table.commit(table.plan_delete(key))
    assert table.lookup(key) is None
