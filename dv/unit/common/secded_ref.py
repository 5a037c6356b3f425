"""Reference Hsiao SECDED code, written from the code's description.

Data bit i takes the i-th odd-weight column of weight three or more, ordered
by weight and then by value; check bit j has the unit column 1 << j.
"""


def check_width(data_w):
    """Extended Hamming width: Hamming bits for data_w data bits plus one."""
    hamming = 1
    while (1 << hamming) < data_w + hamming + 1:
        hamming += 1
    return hamming + 1


def columns(data_w):
    check_w = check_width(data_w)
    values = [v for v in range(1 << check_w) if bin(v).count("1") >= 3 and bin(v).count("1") % 2]
    values.sort(key=lambda v: (bin(v).count("1"), v))
    assert len(values) >= data_w
    return values[:data_w]


class Secded:
    def __init__(self, data_w):
        self.data_w = data_w
        self.check_w = check_width(data_w)
        self.columns = columns(data_w)
        self.position = {c: i for i, c in enumerate(self.columns)}

    def encode(self, data):
        check = 0
        for i, column in enumerate(self.columns):
            if (data >> i) & 1:
                check ^= column
        return check

    def decode(self, data, check):
        """Returns (corrected data, single, double, syndrome)."""
        syndrome = self.encode(data) ^ check
        if syndrome == 0:
            return data, False, False, 0
        if syndrome in self.position:
            return data ^ (1 << self.position[syndrome]), True, False, syndrome
        if bin(syndrome).count("1") == 1:
            return data, True, False, syndrome
        return data, False, True, syndrome
