# =============================================================================
# channel.py : channel and down-converter models
# =============================================================================

import numpy as np

INTERP_HALF = 32
INTERP_BETA = 10.0
CHUNK = 1 << 15

# =============================================================================
# Band-limited interpolation
# =============================================================================


def interpolate(x, times):
    """Samples of band-limited x at arbitrary times (in samples of x).

    A Kaiser-windowed sinc of 64 taps is used. The signal must be
    oversampled at least 1.15 times (active band within +-0.43 of its rate),
    which holds for every FFT size and carrier mode.
    """
    x = np.asarray(x, dtype=complex)
    times = np.asarray(times, dtype=float)
    out = np.zeros(len(times), dtype=complex)
    padded = np.concatenate([np.zeros(INTERP_HALF, complex), x, np.zeros(INTERP_HALF + 1, complex)])
    offsets = np.arange(-INTERP_HALF + 1, INTERP_HALF + 1)
    norm = np.i0(INTERP_BETA)

    for first in range(0, len(times), CHUNK):
        t = times[first:first + CHUNK]
        base = np.floor(t).astype(np.int64)
        frac = t - base
        dist = frac[:, None] - offsets[None, :]
        window = np.i0(INTERP_BETA * np.sqrt(np.clip(1 - (dist / INTERP_HALF) ** 2, 0, 1))) / norm
        kernel = np.sinc(dist) * window
        index = base[:, None] + offsets[None, :] + INTERP_HALF
        valid = (index >= 0) & (index < len(padded))
        taps = np.where(valid, padded[np.clip(index, 0, len(padded) - 1)], 0)
        out[first:first + CHUNK] = np.sum(taps * kernel, axis=1)
    return out


# =============================================================================
# Channel effects
# =============================================================================


def multipath(x, paths, doppler=None):
    """Sum of delayed copies; paths are (delay in samples, complex gain).

    Delays may be fractional or negative (pre-echo). The delay is applied in
    the frequency domain over a zero-padded block, so it is exact for a
    band-limited signal. doppler gives one frequency per path in cycles per
    sample, applied to that path's gain.
    """
    x = np.asarray(x, dtype=complex)
    pad = int(np.ceil(max(abs(d) for d, _ in paths))) + 64
    length = len(x) + 2 * pad
    size = 1 << int(np.ceil(np.log2(length)))
    spectrum = np.fft.fft(np.concatenate([np.zeros(pad, complex), x]), size)
    freq = np.fft.fftfreq(size)
    y = np.zeros(size, dtype=complex)
    n = np.arange(size) - pad
    for index, (delay, gain) in enumerate(paths):
        path = np.fft.ifft(spectrum * np.exp(-2j * np.pi * freq * delay))
        if doppler is not None and doppler[index]:
            path = path * np.exp(2j * np.pi * doppler[index] * n)
        y += gain * path
    return y[pad:pad + len(x)]


def carrier_offset(x, freq, ramp=0.0, phase=0.0):
    """Rotate by freq cycles per sample, plus a ramp in cycles per sample^2."""
    n = np.arange(len(x), dtype=float)
    angle = 2 * np.pi * (phase + freq * n + 0.5 * ramp * n * n)
    return x * np.exp(1j * angle)


def awgn(x, snr_db, power, rng):
    """Add complex noise for snr_db against the reference power per sample."""
    sigma2 = power / 10 ** (snr_db / 10)
    noise = (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x))) * np.sqrt(sigma2 / 2)
    return x + noise


def impulse_bursts(x, count, length, power, rng):
    """Replace count random stretches of length samples by strong noise."""
    y = x.copy()
    starts = []
    for _ in range(count):
        start = int(rng.integers(0, max(1, len(x) - length)))
        burst = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) * np.sqrt(power / 2)
        y[start:start + length] += burst[:len(y[start:start + length])]
        starts.append(start)
    return y, starts


def burst_at(x, start, length, power, rng):
    """Add strong noise over samples start to start + length - 1."""
    y = x.copy()
    stop = min(len(y), start + length)
    count = max(0, stop - start)
    y[start:stop] += (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * np.sqrt(power / 2)
    return y


# =============================================================================
# Down-converter
# =============================================================================


def downconvert(x, ratio, ppm=0.0, offset=0.0):
    """Resample from the elementary rate to the input rate.

    ratio is the nominal number of input samples per elementary sample, and
    ppm is the receiver clock error (positive means the receiver samples
    fast, so more input samples per elementary sample). Input sample m is
    taken at elementary time offset + m / (ratio * (1 + ppm * 1e-6)).
    """
    rate = ratio * (1 + ppm * 1e-6)
    count = int(np.floor((len(x) - 1 - offset) * rate)) + 1
    times = offset + np.arange(count) / rate
    return interpolate(x, times), times


def quantize(x, rms_dbfs, power=None, full_scale=2048):
    """12-bit I/Q with the signal at a complex RMS level relative to full scale.

    The gain is set from power (mean signal power per sample) when given, so
    that added noise does not move the signal level, otherwise from x.
    Returns the integer samples, the gain applied and the clipped count.
    """
    if power is None:
        power = np.mean(np.abs(x) ** 2)
    gain = full_scale * 10 ** (rms_dbfs / 20) / max(np.sqrt(power), 1e-30)
    scaled = x * gain
    re = np.round(scaled.real)
    im = np.round(scaled.imag)
    clipped = int(np.sum((np.abs(re) > full_scale - 1) | (np.abs(im) > full_scale - 1)))
    re = np.clip(re, -full_scale, full_scale - 1).astype(np.int64)
    im = np.clip(im, -full_scale, full_scale - 1).astype(np.int64)
    return re, im, gain, clipped


def pack_input(re, im):
    return ((im & 0xFFF) << 12) | (re & 0xFFF)


# =============================================================================
# Two transmitter groups
# =============================================================================


def two_groups(x1, x2, paths1, paths2, doppler1=None, doppler2=None):
    """Received sum of two groups, each through its own multipath channel."""
    return multipath(x1, paths1, doppler1) + multipath(x2, paths2, doppler2)
