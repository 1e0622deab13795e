"""Bit writer and NAL packing"""

START_CODE = b'\x00\x00\x00\x01'
BYTE_TEXT = tuple(format(byte, '08b') for byte in range(256))


class BitWriter:
    def __init__(self):
        self.bits = []
        self.length = 0

    def __len__(self):
        return self.length

    def put(self, value, nbits):
        if nbits:
            if value < 0 or value >> nbits:
                raise ValueError('value %d does not fit in %d bits' % (value, nbits))
            self.bits.append(format(value, '0%db' % nbits))
            self.length += nbits

    def put_bytes(self, data):
        """Whole bytes, as put(byte, 8) of each"""
        self.bits.append(''.join(BYTE_TEXT[byte] for byte in data))
        self.length += 8 * len(data)

    def code(self, pattern):
        self.bits.append(pattern)
        self.length += len(pattern)

    def flag(self, value):
        self.bits.append('1' if value else '0')
        self.length += 1

    def ue(self, value):
        if value < 0:
            raise ValueError('ue(v) of negative value %d' % value)
        word = value + 1
        size = word.bit_length()
        self.bits.append('0' * (size - 1) + format(word, 'b'))
        self.length += 2 * size - 1

    def se(self, value):
        self.ue(2 * value - 1 if value > 0 else -2 * value)

    def te(self, value, max_value):
        if max_value > 1:
            self.ue(value)
        else:
            self.flag(not value)

    def align_zero(self):
        pad = -self.length % 8
        self.bits.append('0' * pad)
        self.length += pad

    def trailing(self):
        self.flag(1)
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
