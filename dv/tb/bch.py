import functools

from .config import (CODEWORDS_PER_SECTOR, CODEWORD_BYTES, CODEWORD_DATA_BYTES, CODEWORD_PARITY_BYTES, SECTOR_BYTES,
                     SECTOR_RAW_BYTES)

FIELD_ORDER = 2**14
CODE_LENGTH = FIELD_ORDER - 1
PARITY_BITS = 560
CORRECTABLE = 40
FIELD_POLYNOMIAL = 0x40A9  # x^14 + x^7 + x^5 + x^3 + 1, galois's default for GF(2^14)
CODEWORD_BITS = 8 * CODEWORD_BYTES


@functools.lru_cache(maxsize=1)
def generator():
    """g(x) as an integer, bit i the coefficient of x^i.

    The product runs over the cyclotomic cosets of alpha^1 .. alpha^79 in
    GF(2^14) built on FIELD_POLYNOMIAL, with alpha = x. Tables of powers and
    logarithms do the field arithmetic here, because galois took several
    CPU seconds a suite to compile its own.
    """
    exponents = [0] * (2 * CODE_LENGTH)
    logarithms = [0] * FIELD_ORDER
    value = 1
    for power in range(CODE_LENGTH):
        exponents[power] = exponents[power + CODE_LENGTH] = value
        logarithms[value] = power
        value <<= 1
        if value & FIELD_ORDER:
            value ^= FIELD_POLYNOMIAL
    if value != 1 or len(set(exponents[:CODE_LENGTH])) != CODE_LENGTH:
        raise RuntimeError("the field polynomial is not primitive")

    product = [1]    # highest power first
    done = set()
    for power in range(1, 2 * CORRECTABLE, 2):
        exponent = power % CODE_LENGTH
        if exponent in done:
            continue
        coset = []
        while exponent not in coset:
            coset.append(exponent)
            exponent = exponent * 2 % CODE_LENGTH
        done.update(coset)
        for member in coset:
            root_log = member
            product = product + [0]
            for index in range(len(product) - 2, -1, -1):
                if product[index]:
                    product[index + 1] ^= exponents[logarithms[product[index]] + root_log]
    if len(product) - 1 != PARITY_BITS or any(value > 1 for value in product):
        raise RuntimeError("BCH generator is not a binary polynomial of degree 560")
    return int("".join(str(value) for value in product), 2)


def field_polynomial():
    import galois

    return str(galois.GF(FIELD_ORDER).irreducible_poly)


@functools.lru_cache(maxsize=1)
def _table():
    polynomial = generator()
    table = []
    for value in range(256):
        remainder = value << PARITY_BITS
        for bit in range(PARITY_BITS + 7, PARITY_BITS - 1, -1):
            if remainder >> bit & 1:
                remainder ^= polynomial << (bit - PARITY_BITS)
        table.append(remainder)
    return table


_MASK = (1 << PARITY_BITS) - 1


def parity(data):
    """70 parity bytes of 1,024 data bytes, data byte 0 bit 7 highest."""
    table = _table()
    remainder = 0
    for byte in data:
        remainder = ((remainder << 8) & _MASK) ^ table[((remainder >> (PARITY_BITS - 8)) ^ byte) & 0xFF]
    return remainder.to_bytes(CODEWORD_PARITY_BYTES, "big")


@functools.lru_cache(maxsize=4096)
def encode_codeword(data):
    return bytes(data) + parity(data)


def encode_sector(data):
    """4,376 raw bytes of one 4 KiB sector: four codewords in order."""
    if len(data) != SECTOR_BYTES:
        raise ValueError("a sector holds 4096 bytes")
    out = bytearray()
    for index in range(CODEWORDS_PER_SECTOR):
        out += encode_codeword(bytes(data[index * CODEWORD_DATA_BYTES:(index + 1) * CODEWORD_DATA_BYTES]))
    return bytes(out)


def sector_data(raw):
    return b"".join(raw[index * CODEWORD_BYTES:index * CODEWORD_BYTES + CODEWORD_DATA_BYTES]
                    for index in range(CODEWORDS_PER_SECTOR))


def is_codeword(raw):
    return parity(raw[:CODEWORD_DATA_BYTES]) == bytes(raw[CODEWORD_DATA_BYTES:CODEWORD_BYTES])


def flip_bits(buffer, offset, positions):
    """Flip bits of the codeword at offset; position p is the bit of x^p."""
    for position in positions:
        byte = CODEWORD_BYTES - 1 - position // 8
        buffer[offset + byte] ^= 1 << (position % 8)


def zero_bits(raw):
    return CODEWORD_BITS - sum(bin(byte).count("1") for byte in raw)


assert SECTOR_RAW_BYTES == CODEWORDS_PER_SECTOR * CODEWORD_BYTES
