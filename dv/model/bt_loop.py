# =============================================================================
# bt_loop.py : bit-true common phase error of the tracking loop
# =============================================================================

import math

STORE_SLOTS = 32
ANGLE_BITS = 22
ITERATIONS = 18
PHASE_BITS = 16
KEEP_FACTOR = 4
ANGLES = tuple(int(math.floor((1 << ANGLE_BITS) * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5))
               for i in range(ITERATIONS))


def atan_turns(x, y):
    """Normalized vectoring CORDIC: phase of (x, y) in turns * 2^16, signed."""
    x = int(x)
    y = int(y)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << (ANGLE_BITS - 1)
    if x == 0 and y == 0:
        return 0

    # normalize the larger part into [2^22, 2^23)
    top = (x | abs(y)).bit_length() - 1
    x <<= ANGLE_BITS - top
    y <<= ANGLE_BITS - top

    for i in range(ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
    z %= 1 << ANGLE_BITS
    cpe = ((z + 32) >> (ANGLE_BITS - PHASE_BITS)) % (1 << PHASE_BITS)
    return cpe - (1 << PHASE_BITS) if cpe >= (1 << (PHASE_BITS - 1)) else cpe


def cpe(beats):
    """CPE of one probe pass from its (I, Q, sign) beats in arrival order.

    Returns None for a pass without beats, which leaves cpe_valid low.
    """
    beats = list(beats)[:STORE_SLOTS]
    n = len(beats)
    if n == 0:
        return None
    values = [((-i, -q) if sign else (i, q)) for i, q, sign in
              ((int(i), int(q), int(sign)) for i, q, sign in beats)]
    power = [int(i) * int(i) + int(q) * int(q) for i, q, _ in beats]
    total = sum(power)

    # leave out pilots above four times the mean of the others
    x = 0
    y = 0
    for (v_i, v_q), p in zip(values, power):
        if (n + 3) * p <= KEEP_FACTOR * total:
            x += v_i
            y += v_q
    return atan_turns(x, y)


def pass_beats(mant_r, mant_i, cp_spans, cp_signs):
    """Beats of the probe pass: the pilot bins of the CP list as the FFT holds them."""
    beats = []
    for span, sign in zip(cp_spans, cp_signs):
        b = (int(span) + 2296) % 4096
        beats.append((int(mant_r[b]), int(mant_i[b]), int(sign)))
    return beats
