
def check_width(data_w):
    check_w = 1
    while (1 << check_w) < data_w + check_w + 1:
        check_w += 1
    return check_w


def code_width(data_w):
    return data_w + check_width(data_w) + 1


def data_positions(data_w):
    positions = []
    pos = 1
    while len(positions) < data_w:
        if pos & (pos - 1):
            positions.append(pos)
        pos += 1
    return positions


def parity(value):
    return bin(value).count("1") & 1


def encode(data, data_w):
    """The code word is {overall parity, check bits, data}. Data bit k takes
    the k-th Hamming position that is not a power of two, and the overall
    parity makes the whole word even."""
    check_w = check_width(data_w)
    positions = data_positions(data_w)
    checks = 0
    for check in range(check_w):
        bit = 0
        for index, pos in enumerate(positions):
            if (pos >> check) & 1:
                bit ^= (data >> index) & 1
        checks |= bit << check
    body = data | (checks << data_w)
    return body | (parity(body) << (data_w + check_w))
