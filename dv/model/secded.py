"""Hsiao (39,32) SECDED reference: check bits in codeword bits 38:32."""

DATA_BITS = 32
CHECK_BITS = 7

# Data bit j has the j-th weight-3 seven-bit column in ascending order
DATA_COLUMNS = [v for v in range(1 << CHECK_BITS) if bin(v).count("1") == 3][:DATA_BITS]

# Syndrome of a flip of each codeword bit
BIT_SYNDROMES = DATA_COLUMNS + [1 << k for k in range(CHECK_BITS)]


def encode(data):
    check = 0
    for j in range(DATA_BITS):
        if (data >> j) & 1:
            check ^= DATA_COLUMNS[j]
    return (check << DATA_BITS) | data


def syndrome(codeword):
    value = 0
    for i, column in enumerate(BIT_SYNDROMES):
        if (codeword >> i) & 1:
            value ^= column
    return value


def decode(codeword):
    """Return (data, corrected, uncorrectable, syndrome)."""
    syn = syndrome(codeword)
    data = codeword & ((1 << DATA_BITS) - 1)
    if syn == 0:
        return data, False, False, 0
    if syn in BIT_SYNDROMES:
        bit = BIT_SYNDROMES.index(syn)
        if bit < DATA_BITS:
            data ^= 1 << bit
        return data, True, False, syn
    return data, False, True, syn
