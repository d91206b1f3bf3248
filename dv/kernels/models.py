#!/usr/bin/env python3
"""NumPy integer models of the FIR, FFT and correlation kernels, with their input data."""

import argparse
import sys

import numpy as np

SEED = 20240607

# FIXED-POINT STEPS

ACC_LIMIT = 1 << 39


def q15(values):
    return np.clip(np.round(np.asarray(values, dtype=np.float64) * 32768.0), -32768, 32767).astype(np.int64)


def check_m40(acc, what):
    acc = np.asarray(acc)
    if np.any(acc >= ACC_LIMIT) or np.any(acc < -ACC_LIMIT):
        raise ValueError("%s leaves the 40-bit range, the model does not cover that" % what)


def round_biased(acc):
    """st1.RDM clear: add 0x8000 and clear bits 15:0."""
    return (np.asarray(acc, dtype=np.int64) + 0x8000) & ~np.int64(0xFFFF)


def sth_high(acc):
    """sth without shift or rnd, st1.SATD set: saturate to 32 bits, then bits 31:16."""
    saturated = np.clip(np.asarray(acc, dtype=np.int64), -(1 << 31), (1 << 31) - 1)
    return (saturated >> 16) & 0xFFFF


def words(values):
    return [int(v) & 0xFFFF for v in np.asarray(values).ravel()]


def signed16(values):
    values = np.asarray(values, dtype=np.int64) & 0xFFFF
    return np.where(values >= 0x8000, values - 0x10000, values)


def data_text(sections):
    """.data text for (symbol, list of words) sections, eight words a line."""
    lines = []
    for symbol, values in sections:
        lines.append("        .data %s" % symbol)
        for start in range(0, len(values), 8):
            chunk = ", ".join("0x%04x" % (v & 0xFFFF) for v in values[start:start + 8])
            lines.append("        .word %s" % chunk)
    return "\n".join(lines) + "\n"


# PLACEMENT
# Each kernel names its buffers by .equ in its source. The default addresses fill a 64 KB DTCM,
# and a smaller DTCM takes the compact ones, which keep data and coefficients on other banks
# with 8 or 16 banks.

class Placed:
    buffers = {}  # .equ name -> attribute holding its address
    compact = {}  # attribute -> address in a DTCM too small for the default

    def place(self, dtcm_words):
        if max(getattr(self, attribute) for attribute in self.buffers.values()) + 0x200 > dtcm_words:
            for attribute, address in self.compact.items():
                setattr(self, attribute, address)

    def equs(self):
        return {name: getattr(self, attribute) for name, attribute in self.buffers.items()}


# FIR

class Fir64(Placed):
    name = "fir64"
    source = "fir64.s"
    taps = 64
    samples = 256
    ring = 0x0400
    ring_size = 320
    x0_slot = 213
    coef = 0x2000
    out = 0x4000
    out_words = 256
    dual_macs = 64 * 128
    buffers = {"RING": "ring", "COEF": "coef", "Y_OUT": "out"}
    compact = {"coef": 0x0800, "out": 0x1000}

    def __init__(self, seed=SEED):
        rng = np.random.default_rng(seed)

        # Hamming-windowed low-pass at 0.15 fs, DC gain 1.05 so a full-scale step saturates
        n = np.arange(self.taps) - (self.taps - 1) / 2.0
        ideal = 2 * 0.15 * np.sinc(2 * 0.15 * n)
        h = ideal * np.hamming(self.taps)
        self.h = q15(h * 1.05 / h.sum())

        # x[-63..255]: the end of the previous block, then tones, two full-scale runs and noise
        t = np.arange(self.samples)
        tones = 0.4 * np.sin(2 * np.pi * 0.03 * t) + 0.3 * np.sin(2 * np.pi * 0.31 * t)
        x = tones + rng.normal(0.0, 0.05, self.samples)
        x[100:140] = 1.0
        x[140:180] = -1.0
        x[180:] = rng.uniform(-1.0, 1.0, self.samples - 180)
        history = rng.uniform(-0.5, 0.5, self.taps - 1)
        self.x = q15(np.concatenate([history, x]))  # x[m] is self.x[m + 63]

    def data(self):
        ring = np.full(self.ring_size, 0x7FFF, dtype=np.int64)  # the free slot, never read
        for m in range(-(self.taps - 1), self.samples):
            ring[(self.x0_slot + m) % self.ring_size] = self.x[m + self.taps - 1]
        return data_text([("RING", words(ring)), ("COEF", words(self.h))])

    def accumulators(self):
        acc = np.zeros(self.samples, dtype=np.int64)
        for k in range(self.taps):
            acc = acc + 2 * self.h[k] * self.x[self.taps - 1 - k:self.taps - 1 - k + self.samples]
            check_m40(acc, "FIR partial sum")
        return acc

    def expected(self):
        acc = round_biased(self.accumulators())
        check_m40(acc, "FIR rounded sum")
        return words(sth_high(acc))

    def float_check(self, result):
        reference = np.convolve(self.x / 32768.0, self.h / 32768.0)[self.taps - 1:self.taps - 1 + self.samples]
        reference = np.clip(reference, -1.0, 32767 / 32768.0)
        error = np.max(np.abs(signed16(result) / 32768.0 - reference))
        saturated = int(np.sum(np.abs(reference) >= 32767 / 32768.0))
        return error <= 1.0 / 32768, "max error %.2g of float, %d saturated" % (error, saturated)


# FFT

def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


class Fft16(Placed):
    name = "fft16"
    source = "fft16.s"
    points = 16
    x_in = 0x0200
    twiddles = 0x1000
    out = 0x0300
    out_words = 32
    buffers = {"X_IN": "x_in", "TW": "twiddles", "WORK": "out"}

    def __init__(self, seed=SEED):
        rng = np.random.default_rng(seed + 1)
        self.re = q15(rng.uniform(-0.9, 0.9, self.points))
        self.im = q15(rng.uniform(-0.9, 0.9, self.points))
        self.re[5] = -32768
        self.im[11] = 32767
        k = np.arange(self.points // 2)
        self.wr = q15(np.cos(2 * np.pi * k / self.points))
        self.wi = q15(-np.sin(2 * np.pi * k / self.points))

    def data(self):
        x = np.empty(2 * self.points, dtype=np.int64)
        x[0::2] = self.re
        x[1::2] = self.im
        table = np.empty(3 * len(self.wr), dtype=np.int64)
        table[0::3] = self.wr
        table[1::3] = -self.wr
        table[2::3] = self.wi
        return data_text([("X_IN", words(x)), ("TW", words(table))])

    def expected(self):
        bits = self.points.bit_length() - 1
        order = [bit_reverse(p, bits) for p in range(self.points)]
        self.saturated = 0
        re = [int(self.re[p]) for p in order]
        im = [int(self.im[p]) for p in order]
        a_term = -32768  # t1 = 0x8000, subtracted by masr
        half = 1
        while half < self.points:
            groups = self.points // (2 * half)
            for j in range(half):
                k = j * groups
                wr, nwr, wi = int(self.wr[k]), -int(self.wr[k]), int(self.wi[k])
                for g in range(groups):
                    a = g * 2 * half + j
                    b = a + half
                    ar, ai, br, bi = re[a], im[a], re[b], im[b]
                    acc0 = br * wr - bi * wi - ar * a_term
                    acc2 = bi * wr + br * wi - ai * a_term
                    acc1 = br * nwr + bi * wi - ar * a_term
                    acc3 = bi * nwr - br * wi - ai * a_term
                    out = []
                    for acc in (acc0, acc2, acc1, acc3):
                        acc = int(round_biased(acc))
                        check_m40(acc, "FFT butterfly")
                        self.saturated += not -(1 << 31) <= acc < 1 << 31
                        out.append(int(signed16(sth_high(acc))))
                    re[a], im[a], re[b], im[b] = out
            half *= 2
        result = np.empty(2 * self.points, dtype=np.int64)
        result[0::2] = re
        result[1::2] = im
        return words(result)

    def float_check(self, result):
        values = signed16(result)
        spectrum = (values[0::2] + 1j * values[1::2]) / 32768.0
        x = (self.re + 1j * self.im) / 32768.0
        reference = np.fft.fft(x) / self.points
        error = np.max(np.abs(spectrum - reference))
        # one rounding per stage, each up to half an LSB per component, plus Q15 twiddles
        return error <= 8.0 / 32768, "max error %.2g of float FFT / 16" % error


class Fft16Saturating(Fft16):
    """A clipped complex tone at bin 1, whose butterflies saturate in the later stages."""
    name = "fft16-sat"

    def __init__(self, seed=SEED):
        super().__init__(seed)
        tone = 1.41 * np.exp(2j * np.pi * np.arange(self.points) / self.points)
        self.re = q15(np.clip(tone.real, -1.0, 1.0))
        self.im = q15(np.clip(tone.imag, -1.0, 1.0))

    def float_check(self, result):
        return self.saturated > 0, "%d butterfly outputs saturate" % self.saturated


# CORRELATION

class Corr(Placed):
    name = "corr"
    source = "corr.s"
    echo_len = 64
    template_len = 16
    lags = 32
    echo = 0x0600
    template = 0x1100
    out = 0x2100
    out_words = 64
    buffers = {"ECHO": "echo", "TMPL": "template", "R_OUT": "out"}
    compact = {"out": 0x1800}

    def __init__(self, seed=SEED):
        rng = np.random.default_rng(seed + 2)
        k = np.arange(self.template_len)
        chirp = np.sin(2 * np.pi * (0.08 + 0.012 * k) * k) * np.hanning(self.template_len + 2)[1:-1]
        self.t = q15(0.95 * chirp)
        echo = rng.normal(0.0, 120.0, self.echo_len)
        echo[9:9 + self.template_len] += 1800.0 * self.t / 32768.0
        echo[30:30 + self.template_len] -= 900.0 * self.t / 32768.0
        self.e = np.clip(np.round(echo), -2048, 2047).astype(np.int64)

    def data(self):
        return data_text([("ECHO", words(self.e)), ("TMPL", words(self.t))])

    def sums(self):
        return np.array([int(np.dot(self.t, self.e[lag:lag + self.template_len]))
                         for lag in range(self.lags)], dtype=np.int64)

    def expected(self):
        sums = self.sums()
        if np.any(sums >= 1 << 31) or np.any(sums < -(1 << 31)):
            raise ValueError("correlation sum leaves 32 bits, stl would wrap it")
        result = []
        for value in sums:
            value = int(value) & 0xFFFFFFFF
            result += [value & 0xFFFF, value >> 16]
        return result

    def float_check(self, result):
        low = np.asarray(result[0::2], dtype=np.int64)
        high = signed16(result[1::2])
        sums = (high << 16) | low
        reference = np.correlate(self.e.astype(np.float64), self.t.astype(np.float64), "valid")
        peak = int(np.argmax(sums))
        exact = np.array_equal(sums, reference[:self.lags].astype(np.int64))
        return exact, "peak at lag %d, equal to np.correlate: %s" % (peak, exact)


KERNELS = [Fir64, Fft16, Fft16Saturating, Corr]


def main(argv=None):
    parser = argparse.ArgumentParser(description="print a kernel's input .data text or expected words")
    parser.add_argument("kernel", choices=[k.name for k in KERNELS])
    parser.add_argument("--expected", action="store_true", help="print the expected output words")
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args(argv)
    kernel = {k.name: k for k in KERNELS}[args.kernel](args.seed)
    if args.expected:
        for offset, word in enumerate(kernel.expected()):
            print("%04x %04x" % (kernel.out + offset, word))
    else:
        sys.stdout.write(kernel.data())
    return 0


if __name__ == "__main__":
    sys.exit(main())
