"""Bit writer and NAL packing"""

START_CODE = b'\x00\x00\x00\x01'


class BitWriter:
    def __init__(self):
        self.bits = []

    def __len__(self):
        return sum(len(chunk) for chunk in self.bits)

    def put(self, value, nbits):
        if nbits:
            if value < 0 or value >> nbits:
                raise ValueError('value %d does not fit in %d bits' % (value, nbits))
            self.bits.append(format(value, '0%db' % nbits))

    def code(self, pattern):
        self.bits.append(pattern)

    def flag(self, value):
        self.bits.append('1' if value else '0')

    def ue(self, value):
        if value < 0:
            raise ValueError('ue(v) of negative value %d' % value)
        word = value + 1
        self.bits.append('0' * (word.bit_length() - 1) + format(word, 'b'))

    def se(self, value):
        self.ue(2 * value - 1 if value > 0 else -2 * value)

    def te(self, value, max_value):
        if max_value > 1:
            self.ue(value)
        else:
            self.flag(not value)

    def align_zero(self):
        pad = -len(self) % 8
        self.bits.append('0' * pad)

    def trailing(self):
        self.bits.append('1')
        self.align_zero()

    def payload(self):
        text = ''.join(self.bits)
        if len(text) % 8:
            raise ValueError('RBSP is not byte aligned')
        return int(text, 2).to_bytes(len(text) // 8, 'big') if text else b''


def nal_unit(nal_ref_idc, nal_unit_type, rbsp):
    # Insert emulation prevention bytes after every pair of zero bytes
    out = bytearray(START_CODE)
    out.append((nal_ref_idc << 5) | nal_unit_type)
    zeros = 0
    for byte in rbsp:
        if zeros >= 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)
