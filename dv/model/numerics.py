import ctypes
import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
SOURCES = ["gfh_model.c", "gfh_model_txn.c"]

SEED = 1
NPRB = 1200  # per layer and width
NLAYER = 4
NANT = 8
NSC = 12
NBEAM = 16
LEVEL_DBFS = -12.0
WEIGHT_MODULUS = 0.5  # constant modulus, 4 layers sum to full power
TARGET_DB = -65.0
FULL_SCALE = 32768.0


# BUILD
def build_model(workdir):
    lib = os.path.join(workdir, "libgfh_model.so")
    cmd = ["gcc", "-std=c99", "-O2", "-shared", "-fPIC", "-o", lib]
    cmd += [os.path.join(HERE, s) for s in SOURCES]
    subprocess.run(cmd, check=True)
    model = ctypes.CDLL(lib)
    u32p = ctypes.POINTER(ctypes.c_uint32)
    u8p = ctypes.POINTER(ctypes.c_uint8)
    model.gfh_compress_prb.argtypes = [ctypes.c_int, u32p, u8p]
    model.gfh_compress_prb.restype = ctypes.c_int
    model.gfh_decompress_prb.argtypes = [ctypes.c_int, u8p, u32p]
    model.gfh_decompress_prb.restype = ctypes.c_int
    model.gfh_beamform.argtypes = [u32p, u32p, u32p]
    model.gfh_beamform.restype = None
    return model


def as_ptr(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


# SAMPLE FORMATS
def pack_re(i, q):
    return (np.asarray(i, np.int64) & 0xFFFF) | ((np.asarray(q, np.int64) & 0xFFFF) << 16)


def unpack_re(words):
    words = np.asarray(words, np.int64)
    i = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    q = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return i, q


# SOURCE AND WEIGHTS
def qam256(rng, shape):
    levels = np.arange(-15, 16, 2, dtype=np.float64)
    symbols = rng.choice(levels, shape) + 1j * rng.choice(levels, shape)
    rms = np.sqrt(np.mean(np.abs(levels) ** 2) * 2.0)
    amplitude = FULL_SCALE * 10.0 ** (LEVEL_DBFS / 20.0)
    samples = symbols / rms * amplitude
    i = np.clip(np.round(samples.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(samples.imag), -32768, 32767).astype(np.int64)
    return i, q


def random_weights(rng):
    phase = rng.uniform(0.0, 2.0 * np.pi, (NBEAM, NANT))
    modulus = WEIGHT_MODULUS * rng.uniform(0.97, 1.0, (NBEAM, NANT))
    w = modulus * np.exp(1j * phase) * FULL_SCALE
    i = np.clip(np.round(w.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(w.imag), -32768, 32767).astype(np.int64)
    return i, q


# INDEPENDENT BFP IN NUMPY
def bits_needed(v):
    v = np.asarray(v, np.int64)
    magnitude = np.where(v < 0, -v - 1, v)
    bits = np.ones_like(magnitude)
    for b in range(1, 17):
        bits = np.where(magnitude >= (1 << (b - 1)), b + 1, bits)
    return bits


def np_compress(width, values):
    # values: (n, 24) int64 in I0 Q0 I1 Q1 order; returns (n, bytes) uint8
    n = values.shape[0]
    if width == 16:
        raw = values.astype(">i2").view(np.uint8).reshape(n, 48)
        return raw
    exponent = np.maximum(bits_needed(values).max(axis=1) - width, 0)
    half = np.where(exponent > 0, 1 << np.maximum(exponent - 1, 0), 0)
    mant = (values + half[:, None]) >> exponent[:, None]
    mant = np.clip(mant, -(1 << (width - 1)), (1 << (width - 1)) - 1)
    unsigned = mant & ((1 << width) - 1)
    bits = ((unsigned[:, :, None] >> np.arange(width - 1, -1, -1)) & 1).reshape(n, 24 * width)
    body = np.packbits(bits.astype(np.uint8), axis=1)
    return np.concatenate([exponent.astype(np.uint8)[:, None], body], axis=1)


def np_decompress(width, data):
    # data: (n, bytes) uint8; returns double samples (n, 24) and the exponents
    n = data.shape[0]
    if width == 16:
        return data[:, :48].copy().view(">i2").astype(np.float64).reshape(n, 24), np.zeros(n, int)
    exponent = (data[:, 0] & 0xF).astype(np.int64)
    bits = np.unpackbits(data[:, 1 : 1 + 3 * width], axis=1).reshape(n, 24, width)
    weights = 1 << np.arange(width - 1, -1, -1)
    unsigned = (bits.astype(np.int64) * weights).sum(axis=2)
    mant = np.where(unsigned >= (1 << (width - 1)), unsigned - (1 << width), unsigned)
    return np.clip(mant * (2.0 ** exponent[:, None]), -32768.0, 32767.0), exponent


# DOWNLINK
def np_beamform(x, w):
    # x: (prb, sc, layer) complex, w: (prb, layer, ant) complex -> (prb, sc, ant)
    return np.einsum("psl,pla->psa", x, w) / FULL_SCALE


def model_downlink(model, width, packed, beam_of, w_i, w_q):
    nprb = packed.shape[1]
    x_words = np.zeros((nprb, NSC, NLAYER), np.uint32)
    overflow = 0
    prb_in = np.zeros(48, np.uint8)
    prb_out = np.zeros(NSC, np.uint32)
    for layer in range(NLAYER):
        for p in range(nprb):
            prb_in[:] = packed[layer, p]
            overflow += model.gfh_decompress_prb(width, as_ptr(prb_in, ctypes.c_uint8),
                                                 as_ptr(prb_out, ctypes.c_uint32))
            x_words[p, :, layer] = prb_out
    weight_words = pack_re(w_i, w_q).astype(np.uint32)
    y_words = np.zeros((nprb, NSC, NANT), np.uint32)
    x_beat = np.zeros(NLAYER, np.uint32)
    w_beat = np.zeros(NLAYER * 4, np.uint32)
    y_beat = np.zeros(4, np.uint32)
    for p in range(nprb):
        rows = weight_words[beam_of[p]]  # (layer, ant)
        for half in range(2):
            w_beat[:] = rows[:, 4 * half : 4 * half + 4].reshape(-1)
            for s in range(NSC):
                x_beat[:] = x_words[p, s]
                model.gfh_beamform(as_ptr(x_beat, ctypes.c_uint32), as_ptr(w_beat, ctypes.c_uint32),
                                   as_ptr(y_beat, ctypes.c_uint32))
                y_words[p, s, 4 * half : 4 * half + 4] = y_beat
    y_i, y_q = unpack_re(y_words)
    x_i, x_q = unpack_re(x_words)
    return y_i + 1j * y_q, x_i + 1j * x_q, overflow


def error_db(reference, measured):
    return 10.0 * np.log10(np.sum(np.abs(measured - reference) ** 2) / np.sum(np.abs(reference) ** 2))


# RUN
def main():
    rng = np.random.default_rng(SEED)
    failures = []
    with tempfile.TemporaryDirectory() as workdir:
        model = build_model(workdir)

        src_i, src_q = qam256(rng, (NLAYER, NPRB, NSC))
        w_i, w_q = random_weights(rng)
        beam_of = rng.integers(0, NBEAM, (NPRB, NLAYER))
        source = (src_i + 1j * src_q).transpose(1, 2, 0)  # (prb, sc, layer)
        w_cplx = (w_i + 1j * w_q)[beam_of]  # (prb, layer, ant)
        y_source = np_beamform(source, w_cplx)

        print("width  model vs NumPy (dB)  model vs source (dB)  exponent overflows")
        rows = []
        for width in range(8, 17):
            # compress in the model and, independently, in NumPy
            nbytes = 48 if width == 16 else 1 + 3 * width
            packed = np.zeros((NLAYER, NPRB, 48), np.uint8)
            re_words = pack_re(src_i, src_q).astype(np.uint32)
            prb_re = np.zeros(NSC, np.uint32)
            prb_out = np.zeros(48, np.uint8)
            for layer in range(NLAYER):
                for p in range(NPRB):
                    prb_re[:] = re_words[layer, p]
                    prb_out[:] = 0
                    model.gfh_compress_prb(width, as_ptr(prb_re, ctypes.c_uint32),
                                           as_ptr(prb_out, ctypes.c_uint8))
                    packed[layer, p] = prb_out
            interleaved = np.stack([src_i, src_q], axis=-1).reshape(NLAYER * NPRB, 24)
            reference_bytes = np_compress(width, interleaved).reshape(NLAYER, NPRB, nbytes)
            if not np.array_equal(packed[:, :, :nbytes], reference_bytes):
                failures.append(f"compress at width {width} differs from the NumPy implementation")

            # downlink in the model and in double precision from the same bytes
            y_model, x_model, overflow = model_downlink(model, width, packed, beam_of, w_i, w_q)
            samples, _ = np_decompress(width, packed.reshape(NLAYER * NPRB, 48)[:, :nbytes])
            samples = samples.reshape(NLAYER, NPRB, NSC, 2)
            x_double = (samples[..., 0] + 1j * samples[..., 1]).transpose(1, 2, 0)
            if not np.array_equal(x_model, x_double):
                failures.append(f"decompress at width {width} differs from the NumPy implementation")
            y_double = np_beamform(x_double, w_cplx)
            vs_double = error_db(y_double, y_model)
            vs_source = error_db(y_source, y_model)
            rows.append((width, vs_double, vs_source))
            print(f"{width:5d}  {vs_double:19.2f}  {vs_source:20.2f}  {overflow:18d}")
            if overflow:
                failures.append(f"width {width}: {overflow} PRBs with an exponent overflow")

        # decompress of random bytes, exponent overflow and saturation included
        for width in range(8, 16):
            nbytes = 1 + 3 * width
            data = rng.integers(0, 256, (2000, nbytes), dtype=np.uint8)
            data[:, 0] &= 0x0F
            expected, exponent = np_decompress(width, data)
            prb_in = np.zeros(48, np.uint8)
            prb_out = np.zeros(NSC, np.uint32)
            for n in range(data.shape[0]):
                prb_in[:nbytes] = data[n]
                flag = model.gfh_decompress_prb(width, as_ptr(prb_in, ctypes.c_uint8),
                                                as_ptr(prb_out, ctypes.c_uint32))
                got_i, got_q = unpack_re(prb_out)
                got = np.stack([got_i, got_q], axis=-1).reshape(24)
                if not np.array_equal(got, expected[n]) or flag != int(exponent[n] > 16 - width):
                    failures.append(f"decompress of random bytes at width {width} differs")
                    break

        for width, vs_double, vs_source in rows:
            verdict = "PASS" if vs_double < TARGET_DB else "FAIL"
            print(f"{verdict} numerics: width {width} model vs NumPy {vs_double:.2f} dB "
                  f"(target below {TARGET_DB:.0f} dB)")
            if verdict == "FAIL":
                failures.append(f"width {width} model vs NumPy {vs_double:.2f} dB")
        width, _, vs_source = rows[-1]
        verdict = "PASS" if vs_source < TARGET_DB else "FAIL"
        print(f"{verdict} numerics: width 16 model vs source {vs_source:.2f} dB "
              f"(target below {TARGET_DB:.0f} dB)")
        if verdict == "FAIL":
            failures.append(f"width 16 model vs source {vs_source:.2f} dB")

    for text in failures:
        print(f"FAIL numerics: {text}")
    print("PASS numerics" if not failures else "FAIL numerics")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
