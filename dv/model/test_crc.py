"""CRC generators and the TB CRC combine against py3gpp and galois."""

import pathlib
import sys
import unittest

import galois
import numpy as np
from py3gpp import nrCRCEncode

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from lymodel import crc  # noqa: E402

NAMES = ("24A", "24B", "16")
GF2 = galois.GF(2)


def galois_generator(name):
    length, generator = crc.GENERATORS[name]
    return galois.Poly.Int(generator, field=GF2)


def to_int(poly):
    return int(poly)


class CrcTest(unittest.TestCase):
    def test_against_py3gpp(self):
        rng = np.random.default_rng(11)
        for name in NAMES:
            length = crc.GENERATORS[name][0]
            for size in (1, 7, 8, 24, 100, 1000, 8424):
                bits = rng.integers(0, 2, size)
                encoded = nrCRCEncode(bits, name).reshape(-1)
                parity = int("".join(str(int(bit)) for bit in encoded[size:]), 2)
                self.assertEqual(crc.crc(bits, name), parity, (name, size))
                self.assertTrue(crc.check(encoded, name))
                encoded[rng.integers(0, len(encoded))] ^= 1
                self.assertFalse(crc.check(encoded, name))
                self.assertEqual(length, len(encoded) - size)

    def test_leading_zeros_keep_remainder(self):
        rng = np.random.default_rng(12)
        bits = rng.integers(0, 2, 77)
        for name in NAMES:
            self.assertEqual(crc.crc(np.concatenate([np.zeros(3, int), bits]), name), crc.crc(bits, name))

    def test_power_table_against_galois(self):
        x = galois.Poly([1, 0], field=GF2)
        for name in NAMES:
            generator = galois_generator(name)
            table = crc.power_table(name)
            self.assertEqual(len(table), crc.POWER_TABLE_BITS)
            for j, value in enumerate(table):
                self.assertEqual(value, to_int(pow(x, 2 ** j, generator)), (name, j))

    def test_x_power_and_mulmod_against_galois(self):
        rng = np.random.default_rng(13)
        x = galois.Poly([1, 0], field=GF2)
        for name in NAMES:
            generator = galois_generator(name)
            length = crc.GENERATORS[name][0]
            exponents = [0, 1, 2, 8, 8424, 151 * 8448] + [int(v) for v in rng.integers(0, 151 * 8448, 20)]
            for exponent in exponents:
                self.assertEqual(crc.x_power(exponent, name), to_int(pow(x, exponent, generator)), (name, exponent))
            for _ in range(20):
                a, b = (int(v) for v in rng.integers(0, 1 << length, 2))
                expected = (galois.Poly.Int(a, field=GF2) * galois.Poly.Int(b, field=GF2)) % generator
                self.assertEqual(crc.poly_mulmod(a, b, name), to_int(expected))

    def test_combine_equals_serial_crc(self):
        rng = np.random.default_rng(14)
        for name in ("24A", "16"):
            for count, payload in ((1, 16), (2, 24), (5, 40), (13, 8), (3, 8424)):
                bits = rng.integers(0, 2, count * payload)
                partials = [crc.crc(bits[c * payload:(c + 1) * payload], name) for c in range(count)]
                self.assertEqual(crc.combine(partials, payload, name), crc.crc(bits, name))

                # Any order of arrival gives the same accumulator
                order = rng.permutation(count)
                accumulator = 0
                for c in order:
                    term = crc.x_power((count - 1 - int(c)) * payload, name)
                    accumulator ^= crc.poly_mulmod(partials[c], term, name)
                self.assertEqual(accumulator, crc.crc(bits, name))

    def test_combine_of_valid_transport_block_is_zero(self):
        rng = np.random.default_rng(15)
        for name in ("24A", "16"):
            count, payload = 4, 1000
            tb = nrCRCEncode(rng.integers(0, 2, count * payload - crc.GENERATORS[name][0]), name).reshape(-1)
            partials = [crc.crc(tb[c * payload:(c + 1) * payload], name) for c in range(count)]
            self.assertEqual(crc.combine(partials, payload, name), 0)
            tb[5] ^= 1
            partials[0] = crc.crc(tb[:payload], name)
            self.assertNotEqual(crc.combine(partials, payload, name), 0)


if __name__ == "__main__":
    unittest.main()
