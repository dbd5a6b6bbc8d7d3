"""NumPy front end of the C transaction model, through ctypes."""

import ctypes

import numpy as np

OK = 0

_I32 = np.ctypeslib.ndpointer(dtype=np.int32, flags="C_CONTIGUOUS")
_U32 = np.ctypeslib.ndpointer(dtype=np.uint32, flags="C_CONTIGUOUS")
_INT_P = ctypes.POINTER(ctypes.c_int)
_INT = ctypes.c_int


class ModelError(RuntimeError):
    pass


def pack_h(h):
    """Complex int16 matrix (M x K) to one int32 per sample, re in bits 15:0."""
    re = np.asarray(h.real, dtype=np.int64) & 0xFFFF
    im = np.asarray(h.imag, dtype=np.int64) & 0xFFFF
    return np.ascontiguousarray(((im << 16) | re).astype(np.uint32).view(np.int32))


def words_to_float(words):
    return np.asarray(words, dtype=np.uint32).view(np.float32).astype(np.float64)


def words_to_complex(words):
    values = words_to_float(words)
    return values[0::2] + 1j * values[1::2]


def float_to_word(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


class Model:
    def __init__(self, library_path):
        self.lib = ctypes.CDLL(library_path)
        lib = self.lib
        lib.msv_model_set_build.argtypes = [_INT, _INT]
        lib.msv_model_latency.argtypes = [_INT] * 5
        lib.msv_model_refl_words.argtypes = [_INT]
        lib.msv_model_refl_written.argtypes = [_INT, _INT]
        lib.msv_model_stage_gram.argtypes = [_INT, _INT, _I32, _U32]
        lib.msv_model_stage_hh.argtypes = [_INT, _U32, _U32, _U32, _U32]
        lib.msv_model_stage_dc.argtypes = [_INT, _INT, _U32, _U32, _U32, _U32, _INT_P]
        lib.msv_model_stage_back.argtypes = [_INT, _INT, ctypes.c_uint32, _U32, _U32, _U32, _U32, _U32,
                                             _U32, _INT_P]
        lib.msv_model_stage_ub.argtypes = [_INT, _INT, _INT, _INT, _I32, _U32, _U32, _U32, _I32]
        lib.msv_model_job.argtypes = [_INT, _INT, _INT, _INT, ctypes.c_uint32, _INT, _I32, _U32, _U32,
                                      _U32, _U32, _U32, _I32, _INT_P, _INT_P]

    @staticmethod
    def _check(status, what):
        if status != OK:
            raise ModelError(f"{what} returned status {status}")

    def set_build(self, m_max, k_max):
        self._check(self.lib.msv_model_set_build(m_max, k_max), "msv_model_set_build")

    def latency(self, m, k, t, iters, stage=0):
        return self.lib.msv_model_latency(m, k, t, iters, stage)

    def gram(self, h):
        m, k = h.shape
        gram = np.zeros(k * (k + 1), dtype=np.uint32)
        self._check(self.lib.msv_model_stage_gram(m, k, pack_h(h), gram), "gram")
        return gram

    def hh(self, k, gram):
        tdiag = np.zeros(k, dtype=np.uint32)
        toff = np.zeros(max(k - 1, 1), dtype=np.uint32)
        refl = np.zeros(self.lib.msv_model_refl_words(k), dtype=np.uint32)
        self._check(self.lib.msv_model_stage_hh(k, gram, tdiag, toff, refl), "hh")
        return tdiag, toff, refl

    def dc(self, k, iters, tdiag, toff):
        lam = np.zeros(k, dtype=np.uint32)
        qd = np.zeros(k * k, dtype=np.uint32)
        ndefl = ctypes.c_int(0)
        self._check(self.lib.msv_model_stage_dc(k, iters, tdiag, toff, lam, qd, ctypes.byref(ndefl)), "dc")
        return lam, qd, ndefl.value

    def back(self, k, t, trunc_frac, lam, qd, refl):
        sigma = np.zeros(t, dtype=np.uint32)
        inv_sigma = np.zeros(t, dtype=np.uint32)
        v = np.zeros(2 * k * t, dtype=np.uint32)
        rank = ctypes.c_int(0)
        self._check(self.lib.msv_model_stage_back(k, t, trunc_frac, lam, qd, refl, sigma, inv_sigma, v,
                                                  ctypes.byref(rank)), "back")
        return sigma, inv_sigma, v, rank.value

    def ub(self, h, t, v, inv_sigma, u_int16=0):
        m, k = h.shape
        u = np.zeros(2 * m * t, dtype=np.uint32)
        u_scale = np.zeros(t, dtype=np.int32)
        self._check(self.lib.msv_model_stage_ub(m, k, t, u_int16, pack_h(h), v, inv_sigma, u, u_scale), "ub")
        return u, u_scale

    @staticmethod
    def u_matrix(u_words, m, t, u_int16):
        """U as an M x T complex matrix: FP32 values, or the int16 samples unscaled."""
        if u_int16:
            parts = u_words.view(np.int32).astype(np.float64)
            return (parts[0::2] + 1j * parts[1::2]).reshape(t, m).T
        return words_to_complex(u_words).reshape(t, m).T

    def job(self, h, t, iters, trunc_frac=0, u_int16=0):
        """Whole job. Returns a dict of raw words and NumPy views."""
        m, k = h.shape
        gram = np.zeros(k * (k + 1), dtype=np.uint32)
        sigma = np.zeros(t, dtype=np.uint32)
        inv_sigma = np.zeros(t, dtype=np.uint32)
        v = np.zeros(2 * k * t, dtype=np.uint32)
        u = np.zeros(2 * m * t, dtype=np.uint32)
        u_scale = np.zeros(t, dtype=np.int32)
        rank = ctypes.c_int(0)
        ndefl = ctypes.c_int(0)
        status = self.lib.msv_model_job(m, k, t, iters, trunc_frac, u_int16, pack_h(h), gram, sigma,
                                        inv_sigma, v, u, u_scale, ctypes.byref(rank), ctypes.byref(ndefl))
        self._check(status, "job")
        return {
            "gram": gram,
            "sigma": words_to_float(sigma),
            "inv_sigma": words_to_float(inv_sigma),
            "v": words_to_complex(v).reshape(t, k).T,
            "u": self.u_matrix(u, m, t, u_int16),
            "u_words": u,
            "u_scale": u_scale,
            "rank": rank.value,
            "ndefl": ndefl.value,
            "words": {"sigma": sigma, "inv_sigma": inv_sigma, "v": v},
        }


def gram_matrix(words, k):
    """Packed upper-triangle words to the full Hermitian matrix."""
    values = words_to_complex(words)
    b = np.zeros((k, k), dtype=complex)
    index = 0
    for row in range(k):
        for col in range(row, k):
            b[row, col] = values[index]
            b[col, row] = np.conj(values[index])
            index += 1
    return b
