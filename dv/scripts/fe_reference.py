"""Float64 front end: pre-emphasis, Hann window, numpy.fft, mel bands, floor, log2, normalization."""

import numpy as np

HOP = 256
WINDOW = 512
BINS = 257
BANDS = 40
TABLE_DEPTH = 512

# The first frame after reset carries hop number 1
FIRST_HOP = 1

# Bins in absolute units are 2^-7 of the DFT of the 18-bit FFT input, and
# that input is twice the Hann-windowed sample, so 2^-6 of the DFT of u * hann.
ABSOLUTE_GAIN = 2.0 ** -6


def preemphasis(x, enabled, coefficient):
    """enabled and coefficient hold one value per sample."""
    previous = np.concatenate([[0], x[:-1]]).astype(np.float64)
    y = np.clip(x - coefficient / 32768.0 * previous, -65536, 65535)
    return np.where(enabled, y, x.astype(np.float64))


def used_entries(table, length):
    """(bin, band, weight) of the entries that the table walk adds."""
    entries = []
    last_bin = 0
    for entry in table[:min(length, TABLE_DEPTH)]:
        entry = int(entry)
        bin_index = entry & 0x1FF
        band = (entry >> 9) & 0x3F
        if bin_index >= BINS:
            break
        if bin_index < last_bin:
            continue
        last_bin = bin_index
        if band < BANDS:
            entries.append((bin_index, band, (entry >> 16) / 32768.0))
    return entries


def filter_matrix(table, length):
    matrix = np.zeros((BANDS, BINS))
    for bin_index, band, weight in used_entries(table, length):
        matrix[band, bin_index] += weight
    return matrix


def preemphasis_settings(settings, start, count):
    """Per-sample PREEMPH_EN and coefficient, with the change made while RUN was 0."""
    index = start + np.arange(count)
    resumed = index >= settings.get("pause_sample", 1 << 62)
    enabled = np.where(resumed, settings.get("resume_preemph_en", 0),
                       settings.get("preemph_en", 0))
    coefficient = np.where(resumed, settings.get("resume_preemph_coef", 0),
                           settings.get("preemph_coef", 0)) & 0xFFFF
    return enabled.astype(bool), coefficient


def features(pcm, settings, table, start=0):
    """Unrounded INT8-scaled features, shape (frames, 2, 40), for one stream from reset.

    start is the case's sample number of pcm[:, 0].
    """
    ctrl = settings.get("mel_ctrl", 0)
    scale_register = settings.get("mel_scale", 0)
    floor_value = float(settings.get("mel_floor", 0))
    length = ctrl & 0x3FF
    norm_shift = (ctrl >> 16) & 0xF
    normalize = (ctrl >> 20) & 1
    log_offset = (ctrl >> 24) & 0xFF
    steps = (scale_register & 0xFFFF) * 2.0 ** 18 / 2.0 ** ((scale_register >> 16) & 0x1F)

    samples = pcm.shape[1]
    frames = samples // HOP
    n = np.arange(WINDOW)
    hann = 0.5 - 0.5 * np.cos(2 * np.pi * n / WINDOW)
    matrix = filter_matrix(table, length)

    logs = np.zeros((frames, 2, BANDS))
    enabled, coefficient = preemphasis_settings(settings, start, samples)
    for channel in range(2):
        y = preemphasis(pcm[channel], enabled, coefficient)
        padded = np.concatenate([np.zeros(HOP), y])
        for frame in range(frames):
            u = padded[frame * HOP:frame * HOP + WINDOW]
            spectrum = ABSOLUTE_GAIN * np.fft.rfft(u * hann)
            power = spectrum.real ** 2 + spectrum.imag ** 2
            logs[frame, channel] = np.log2(np.maximum(matrix @ power + floor_value, 1.0))

    out = np.zeros_like(logs)
    mean = None
    for frame in range(frames):
        x = logs[frame]
        m = x if mean is None else mean
        d = x - m
        mean = m + d / 2.0 ** norm_shift
        g = d if normalize else x - log_offset
        out[frame] = np.clip(g * steps, -128, 127)
    return out
