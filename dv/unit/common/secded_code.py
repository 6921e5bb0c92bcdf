# ---------------------------------------------------------------------------
# secded_code.py : Hsiao (104,96) code as the common README defines it
# ---------------------------------------------------------------------------

DATA_W = 96
CHECK_W = 8
CODE_W = DATA_W + CHECK_W
BASES = [0x07, 0x0B, 0x0D, 0x13, 0x15, 0x19, 0x25, 0x1F, 0x2F, 0x37, 0x3B, 0x3D]


def rotate_left(value, amount):
    return ((value << amount) | (value >> (8 - amount))) & 0xFF


def column(position):
    """Parity-check column of codeword bit (data 0 to 95, check 96 to 103)."""
    if position >= DATA_W:
        return 1 << (position - DATA_W)
    return rotate_left(BASES[position // 8], position % 8)


COLUMNS = [column(position) for position in range(CODE_W)]
POSITION_OF = {value: position for position, value in enumerate(COLUMNS)}


def encode(data):
    check = 0
    for position in range(DATA_W):
        if (data >> position) & 1:
            check ^= COLUMNS[position]
    return check


def decode(data, check):
    """Returns (data, corrected, uncorrectable, syndrome)."""
    syndrome = encode(data) ^ check
    if syndrome == 0:
        return data, 0, 0, 0
    position = POSITION_OF.get(syndrome)
    if position is None:
        return data, 0, 1, syndrome
    if position < DATA_W:
        data ^= 1 << position
    return data, 1, 0, syndrome


def flip(data, check, position):
    if position < DATA_W:
        return data ^ (1 << position), check
    return data, check ^ (1 << (position - DATA_W))
