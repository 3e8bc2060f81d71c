"""Lamb-wave packets on a thin plate seen by a 4 x 4 piezo array."""

import numpy as np

SAMPLE_RATE = 4.0e6
CHANNELS = 16
FULL_SCALE = 8191

# 2 mm aluminium plate, 1.2 m x 1.0 m
PLATE_X = 1.2
PLATE_Y = 1.0
THICKNESS = 2.0e-3
YOUNG = 70.0e9
DENSITY = 2700.0
POISSON = 0.33
RAYLEIGH_SPEED = 2900.0

SENSORS = np.array([(0.15 + 0.3 * (i % 4), 0.125 + 0.25 * (i // 4)) for i in range(CHANNELS)])

FFT_LENGTH = 16384
SOURCE_OFFSET = 256


def frequencies():
    return np.fft.rfftfreq(FFT_LENGTH, 1.0 / SAMPLE_RATE)


def extensional_phase_speed(f):
    """S0 speed, nearly flat below 1 MHz-mm."""
    plate_speed = np.sqrt(YOUNG / (DENSITY * (1.0 - POISSON**2)))
    fd = f * THICKNESS * 1e3 / 1e6
    return plate_speed * (1.0 - 0.02 * fd**2)


def flexural_phase_speed(f):
    """A0 speed from thin-plate bending, saturating toward the Rayleigh speed."""
    stiffness = YOUNG * THICKNESS**3 / (12.0 * (1.0 - POISSON**2))
    omega = 2.0 * np.pi * np.maximum(f, 1.0)
    thin = np.sqrt(omega) * (stiffness / (DENSITY * THICKNESS)) ** 0.25
    return 1.0 / np.sqrt(1.0 / thin**2 + 1.0 / RAYLEIGH_SPEED**2)


def group_speed(phase_speed, f):
    """Group speed d(omega)/dk, from the phase speed curve by differences."""
    omega = 2.0 * np.pi * f
    k = omega / phase_speed(f)
    return np.gradient(omega, k)


def sensor_response(f, resonance=250.0e3, quality=2.0):
    """Broadband piezo sensor as a second-order band-pass."""
    ratio = f / resonance
    return (1j * ratio / quality) / (1.0 - ratio**2 + 1j * ratio / quality)


def impact_spectrum(f, duration):
    """Half-sine contact force of the given length."""
    omega = 2.0 * np.pi * f
    half = np.pi / duration
    spectrum = half * (1.0 + np.exp(-1j * omega * duration)) / (half**2 - omega**2 + 1e-9)
    return spectrum / np.abs(spectrum[0])


def propagate(f, distance, phase_speed, attenuation):
    spreading = 1.0 / np.sqrt(distance + 0.02)
    damping = np.exp(-attenuation * distance * f / 1.0e5)
    return spreading * damping * np.exp(-2j * np.pi * f * distance / phase_speed)


def impact_waves(rng, source, duration, extensional_share):
    """Signals at the 16 sensors for one impact, unit peak, sample 0 is the impact."""
    f = frequencies()
    force = impact_spectrum(f, duration) * sensor_response(f)
    a0_speed = flexural_phase_speed(f)
    s0_speed = extensional_phase_speed(f)
    distances = np.hypot(SENSORS[:, 0] - source[0], SENSORS[:, 1] - source[1])
    signals = np.empty((CHANNELS, FFT_LENGTH))
    for channel, distance in enumerate(distances):
        gain = 1.0 + 0.1 * rng.standard_normal()
        spectrum = force * (propagate(f, distance, a0_speed, 0.6)
                            + extensional_share * propagate(f, distance, s0_speed, 0.3))
        spectrum *= gain * np.exp(-2j * np.pi * f * SOURCE_OFFSET / SAMPLE_RATE)
        signals[channel] = np.fft.irfft(spectrum, FFT_LENGTH)
    signals /= np.max(np.abs(signals))
    return signals[:, SOURCE_OFFSET:], distances


def thermal_snap(rng, length):
    """Slow rise and decay, near-simultaneous on most channels."""
    t = np.arange(length) / SAMPLE_RATE
    rise = rng.uniform(20e-6, 60e-6)
    decay = rng.uniform(200e-6, 600e-6)
    count = int(rng.integers(8, CHANNELS + 1))
    channels = rng.choice(CHANNELS, size=count, replace=False)
    polarity = rng.choice([-1.0, 1.0])
    signals = np.zeros((CHANNELS, length))
    for channel in channels:
        jitter = int(rng.integers(0, 24))
        shape = (1.0 - np.exp(-t / rise)) * np.exp(-t / decay)
        shape = np.concatenate([np.zeros(jitter), shape[: length - jitter]])
        signals[channel] = polarity * rng.uniform(0.5, 1.0) * shape
    return signals / np.max(np.abs(signals))


def emi_spike(rng, length):
    """One to three samples on every channel in the same frame, with a short ring."""
    width = int(rng.integers(1, 4))
    polarity = rng.choice([-1.0, 1.0])
    signals = np.zeros((CHANNELS, length))
    ring = np.array([1.0] * width + [-0.4, 0.15, -0.05])
    for channel in range(CHANNELS):
        signals[channel, : ring.size] = polarity * rng.uniform(0.7, 1.0) * ring
    return signals


def noise_burst(rng, length):
    """Uncorrelated noise bursts on a few channels, no wave structure."""
    signals = np.zeros((CHANNELS, length))
    count = int(rng.integers(2, 7))
    for channel in rng.choice(CHANNELS, size=count, replace=False):
        start = int(rng.integers(0, 64))
        span = int(rng.integers(50, 300))
        end = min(length, start + span)
        signals[channel, start:end] = rng.standard_normal(end - start)
    return signals / np.max(np.abs(signals))


def random_source(rng):
    return np.array([rng.uniform(0.02, PLATE_X - 0.02), rng.uniform(0.02, PLATE_Y - 0.02)])


def quantize(values):
    """14-bit ADC: round to the nearest code and saturate at the rails."""
    return np.clip(np.rint(values), -FULL_SCALE - 1, FULL_SCALE).astype(np.int16)
