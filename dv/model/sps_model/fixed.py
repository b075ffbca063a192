# =============================================================================
# fixed.py : fixed-point and serial arithmetic helpers
# =============================================================================

RATE_FRAC = 32
TICK_FRAC = 40
SYS_FRAC = 16


def ceil_shift(value, bits):
    return -((-value) >> bits)


def floor_shift(value, bits):
    return value >> bits


def to_rate(ns_per_byte):
    return round(ns_per_byte * (1 << RATE_FRAC))


def to_tick(ns_per_tick):
    return round(ns_per_tick * (1 << TICK_FRAC))


def rate_for_bps(bits_per_second):
    return to_rate(8e9 / bits_per_second)


def tick_for_hz(clock_hz):
    # Nearest 16.40 value of 1e9 / clock_hz, computed exactly.
    numerator = 10**9 << TICK_FRAC
    return (2 * numerator + clock_hz) // (2 * clock_hz)


def wrap(value, bits):
    return value & ((1 << bits) - 1)


def signed(value, bits):
    value = wrap(value, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def serial_lt(a, b, bits=32):
    return signed(a - b, bits) < 0


def serial_le(a, b, bits=32):
    return signed(a - b, bits) <= 0


def serial_max(a, b, bits=32):
    return b if serial_lt(a, b, bits) else a
