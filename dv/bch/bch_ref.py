import functools
import inspect

import galois
import numpy as np

GF_M = 14
FIELD_ORDER = (1 << GF_M) - 1
BCH_T = 40
DATA_BITS = 8192
PARITY_BITS = GF_M * BCH_T
CW_BITS = DATA_BITS + PARITY_BITS
DATA_BYTES = DATA_BITS // 8
CW_BYTES = CW_BITS // 8
CW_BEATS = (CW_BYTES + 7) // 8
DATA_BEATS = DATA_BYTES // 8
DRAM_BEATS = DATA_BYTES // 16

# galois 0.5 renamed the keyword that returns the error count of a decode.
ERRORS_KEYWORD = "return_errors" if "return_errors" in inspect.signature(galois.BCH.decode).parameters else "errors"


@functools.lru_cache(maxsize=None)
def code():
    field = galois.GF(2**GF_M)
    bch = galois.BCH(FIELD_ORDER, d=2 * BCH_T + 1, extension_field=field)
    if bch.t != BCH_T or bch.n - bch.k != PARITY_BITS:
        raise RuntimeError(f"unexpected BCH code: n={bch.n} k={bch.k} t={bch.t}")
    return bch


def field_polynomial():
    return code().extension_field.irreducible_poly


def encode(messages):
    """Codeword bits for message bits, both as uint8 arrays of one row each."""
    messages = np.atleast_2d(np.asarray(messages, dtype=np.uint8))
    return np.asarray(code().encode(galois.GF2(messages)), dtype=np.uint8)


# A codeword is a vector of 8,752 bits, index 0 being the coefficient of
# x^8751 (data byte 0, bit 7). On a 64-bit bus, codeword byte k sits in byte
# lane k % 8 of beat k // 8.
def bits_to_bytes(bits):
    return np.packbits(np.atleast_2d(bits), axis=1)


def bytes_to_beats(data, beats):
    """Little-endian 64-bit beats, the last one padded with zero bytes."""
    data = np.atleast_2d(data)
    padded = np.zeros((data.shape[0], beats * 8), dtype=np.uint8)
    padded[:, : data.shape[1]] = data
    return padded.view("<u8")


def bits_to_beats(bits):
    data = bits_to_bytes(bits)
    return bytes_to_beats(data, (data.shape[1] + 7) // 8)


def data_to_dram_beats(data):
    """1,024 data bytes as 64 DRAM beats of 128 bits, byte a at bits [8(a%16)+7:8(a%16)]."""
    words = bytes_to_beats(data, DATA_BEATS)[0].tolist()
    return [words[2 * i] | (words[2 * i + 1] << 64) for i in range(DRAM_BEATS)]


def flip(codewords, positions_per_row):
    received = np.array(codewords, dtype=np.uint8, copy=True)
    for row, positions in enumerate(positions_per_row):
        received[row, positions] ^= 1
    return received


def verdict(received):
    """galois's bounded-distance decision for one received word.

    Returns (corrected, codeword) or (None, None) when the word is beyond
    t of every codeword of the shortened code. galois decodes the shortened
    word as if padded with leading zeros, so a correction that lands in the
    padding shows up as a result that is not a codeword.
    """
    word = galois.GF2(np.asarray(received, dtype=np.uint8)[None, :])
    decoded, corrected = code().decode(word, output="codeword", **{ERRORS_KEYWORD: True})
    decoded, corrected = decoded[0], int(corrected[0])
    if corrected < 0 or bool(code().detect(decoded)):
        return None, None
    decoded = np.asarray(decoded, dtype=np.uint8)
    if int(np.count_nonzero(decoded != np.asarray(received))) != corrected:
        return None, None
    return corrected, decoded
