from __future__ import annotations

import numpy as np

import msn_model as mm

# QUANTIZER
SAMPLE_W = 3
LEVELS = 4
STEP = 0.25  # magnitude thresholds at 0.25, 0.5 and 0.75 of the constellation amplitude
CODE_RATE = (mm.SD_K / mm.SD_N) ** 2


def esn0_from_ebn0(ebn0_db: float, rate: float = CODE_RATE) -> float:
    return ebn0_db + 10.0 * np.log10(rate)


def noise_sigma(esn0_db: float) -> float:
    """Noise deviation per real dimension for a constellation amplitude of 1."""
    return float(np.sqrt(0.5 / 10.0 ** (esn0_db / 10.0)))


def quantize(received: np.ndarray) -> np.ndarray:
    """Received amplitudes to 3-bit samples: bit 2 the hard decision, bits 1:0 the reliability."""
    received = np.asarray(received, dtype=np.float64)
    sign = (received < 0).astype(np.uint8)
    level = np.minimum(np.floor(np.abs(received) / STEP), LEVELS - 1).astype(np.uint8)
    return (sign << 2) | level


def transmit(bits: np.ndarray, rng: np.random.Generator, *, ebn0_db: float | None = None,
             esn0_db: float | None = None) -> np.ndarray:
    """BPSK over AWGN (bit 0 is +1, bit 1 is -1) and quantization, one sample per bit."""
    if (ebn0_db is None) == (esn0_db is None):
        raise ValueError("give exactly one of ebn0_db and esn0_db")
    if esn0_db is None:
        esn0_db = esn0_from_ebn0(ebn0_db)
    bits = np.asarray(bits, dtype=np.uint8)
    amplitude = 1.0 - 2.0 * bits
    received = amplitude + noise_sigma(esn0_db) * rng.standard_normal(bits.shape)
    return quantize(received)


def hard_bits(samples: np.ndarray) -> np.ndarray:
    return (np.asarray(samples, dtype=np.uint8) >> 2) & 1


def channel_values(samples: np.ndarray) -> np.ndarray:
    """Signed decoder input: +1, +3, +5, +7 for bit 0 and the negatives for bit 1."""
    samples = np.asarray(samples, dtype=np.int16)
    magnitude = 2 * (samples & (LEVELS - 1)) + 1
    return np.where(samples & LEVELS, -magnitude, magnitude).astype(np.int16)


# LINE WORDS
def samples_to_line_bits(samples: np.ndarray) -> np.ndarray:
    """Sample k takes line bits 3k to 3k+2, least significant bit first."""
    samples = np.asarray(samples, dtype=np.uint8).ravel()
    return ((samples[:, None] >> np.arange(SAMPLE_W)[None, :]) & 1).astype(np.uint8).ravel()


def line_bits_to_samples(bits: np.ndarray) -> np.ndarray:
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1, SAMPLE_W)
    return (bits << np.arange(SAMPLE_W)[None, :]).sum(axis=1).astype(np.uint8)


def pack_samples(samples: np.ndarray) -> np.ndarray:
    """Rows of 640 samples as 1,920-bit receive words, padded with zero samples."""
    bits = samples_to_line_bits(samples)
    return mm.pack_line(bits, mm.SD_LINE_W * SAMPLE_W)
