"""Fixed-point arithmetic of the loops: rounded shift, CORDIC, divider, coefficients, log and C/N0."""

import math

M32 = (1 << 32) - 1

CORDIC_ITERATIONS = 16
CORDIC_ANGLES = [round((1 << 20) * math.atan(2.0 ** -i) / (2.0 * math.pi)) for i in range(CORDIC_ITERATIONS)]
CORDIC_INPUT_LIMIT = 1 << 28
CORDIC_WIDTH = 34

LOG_TABLE = [round(64 * math.log2(1 + f / 64)) for f in range(64)]
CN0_SCALE = 24660
CN0_OFFSET = 240
CN0_MAX = 1023

STATE_LIMIT = 1 << 62


def rshr(x, k):
    if k == 0:
        return x
    return (x + (1 << (k - 1))) >> k


def wrap_signed(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


def sat(x):
    return max(-STATE_LIMIT, min(STATE_LIMIT - 1, x))


def _fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


class Vector:
    """Result of one vectoring CORDIC run."""

    __slots__ = ("theta2", "theta4", "magnitude", "xn", "yn")

    def __init__(self, theta2, theta4, magnitude, xn, yn):
        self.theta2 = theta2
        self.theta4 = theta4
        self.magnitude = magnitude
        self.xn = xn
        self.yn = yn


def cordic(x, y):
    if not (abs(x) < CORDIC_INPUT_LIMIT and abs(y) < CORDIC_INPUT_LIMIT):
        raise ValueError("CORDIC input out of range")
    if x == 0 and y == 0:
        return Vector(0, 0, 0, 0, 0)

    half = 0
    if x < 0:
        x, y, half = -x, -y, 1

    # Normalize so that the larger input has its leading one at bit 28
    k = 0
    largest = max(abs(x), abs(y))
    while (largest << (k + 1)) < (1 << 29):
        k += 1
    x <<= k
    y <<= k
    xn, yn = x, y

    z = 0
    for i, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
        assert _fits(x, CORDIC_WIDTH) and _fits(y, CORDIC_WIDTH) and _fits(z, CORDIC_WIDTH)

    theta2 = rshr(z, 4)
    theta4 = ((theta2 + half * (1 << 15) + (1 << 15)) % (1 << 16)) - (1 << 15)
    return Vector(theta2, theta4, rshr(x, k), xn, yn)


def divide(numerator, denominator, bits=16):
    """Restoring shift-and-subtract division of numerator x 2^15 by denominator, bits quotient bits."""
    if denominator <= 0 or numerator < 0:
        raise ValueError("divider operands out of range")
    dividend = numerator << 15
    remainder = 0
    quotient = 0
    for i in range(dividend.bit_length() - 1, -1, -1):
        remainder = (remainder << 1) | ((dividend >> i) & 1)
        quotient <<= 1
        if remainder >= denominator:
            remainder -= denominator
            quotient |= 1
    if quotient >> bits:
        raise ValueError("quotient exceeds the divider width")
    return quotient


def signed_ratio(a, b):
    """sgn(a - b) x floor(|a - b| x 2^15 / (a + b)), 0 when a + b is 0."""
    total = a + b
    if total == 0:
        return 0
    difference = a - b
    quotient = divide(abs(difference), total)
    return -quotient if difference < 0 else quotient


def lock_value(vector):
    a = vector.xn >> 13
    b = vector.yn >> 13
    return signed_ratio(a * a, b * b)


def mulk(error, coefficient):
    mantissa, shift = coefficient
    return rshr(error * mantissa << 32, shift)


def lg(x):
    """Base-2 logarithm of an integer of at least 1, in units of 1/64."""
    p = x.bit_length() - 1
    fraction = ((x << 6) >> p) - 64
    return 64 * p + LOG_TABLE[fraction]


def cn0_estimate(num, den, epochs, epoch_ms):
    if num <= 0:
        return 0
    if den <= 0:
        return CN0_MAX
    value = (rshr((lg(num) - lg(den)) * CN0_SCALE, 16) + CN0_OFFSET
             - rshr(lg(epochs * epoch_ms) * CN0_SCALE, 16))
    return max(0, min(CN0_MAX, value))
