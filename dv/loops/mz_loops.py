#!/usr/bin/env python3
"""Test loop responses for the loop tests."""

import argparse
import os
import sys

import numpy as np
from scipy import linalg, signal

# Loop primary constants, 24 AWG polyethylene
R_0C = 174.55888  # ohm/km
A_C = 0.053073481  # ohm^4/(km^4 Hz^2)
L_0 = 617.295e-6  # H/km
L_INF = 478.971e-6  # H/km
B_EXP = 1.1529766
F_M = 553.760e3  # Hz
C_INF = 50e-9  # F/km
G_0 = 234.87476e-15  # S/km
G_E = 1.38

# Line interface
R_S = 135.0
Z_B = 135.0
F_TRANSFORMER = 10e3
F_LOWPASS = 1.5e6
ADC_GAIN = 2.0

# Timing and tables
SYMBOL_RATE = 2.0e6
T = 1.0 / SYMBOL_RATE
STEPS_PER_SYMBOL = 256
FFT_POINTS = 1 << 17
FFT_SYMBOLS = FFT_POINTS // STEPS_PER_SYMBOL
DELAY_SYMBOLS = 8
TABLE_SYMBOLS = 400
TAIL_SYMBOLS = 64
TAIL_LIMIT = 1e-7
TABLE_FRAC = 22
TABLE_BITS = 24
DAC_PER_SYMBOL = 4
DAC_STEP = STEPS_PER_SYMBOL // DAC_PER_SYMBOL

# Canceller and test shaper
EC_TAPS = 384
EC_SUM_LIMIT = 1.9
SHAPER_TAPS = 96
SHAPER_BETA = 6.0
SHAPER_FRAC = 14
# Largest sum of |h| over the 24 taps of a phase, so that x = -1.0 cannot clip
SHAPER_ABS_SUM_MAX = (1 << SHAPER_FRAC) - 1
SYMBOL_FULL_SCALE = 1 << 11
ADC_LSB = 2.0**-15
NOISE_RMS = ADC_LSB
ERLE_TARGET_DB = 55.0
FIFO_LATENCIES = range(2, 6)
TRAIN_SYMBOLS = 20000
TRAIN_SKIP = 1000
TRAIN_LFSR_BITS = 15
TRAIN_TAP = 14
SYMBOL_FRAC = 11
SHAPER_SHIFT = 10
NOISE_SEED = 1

LOOPS = {
    "short": {"km": 0.5, "loss_db": (7.2, 10.3), "rx_gain": 1.0},
    "medium": {"km": 1.5, "loss_db": (21.4, 30.7), "rx_gain": 1.0},
    "long": {"km": 3.0, "loss_db": (42.7, 61.3), "rx_gain": 2.0},
    "reach": {"km": 1.7, "loss_db": (24.3, 34.8), "rx_gain": 1.0},
}
LOSS_FREQS = (500e3, 1e6)
LOSS_TOLERANCE_DB = 0.1

# Back-to-back tables: NEXT of a four-pair end and the postcursor loop
PAIRS = 4
NEXT_POINTS = 64
NEXT_F_REF = 1e6
NEXT_BAND = (100e3, 1e6)
NEXT_PSD = 8.536e-15
NEXT_PSD_EXP = 1.5
POSTCURSOR_BASE = "short"
POSTCURSOR_GAIN = 0.5
B2B_DIR = "b2b"

# Link bound: receiver structure, data-mode symbols and the rates' needs
FFE_TAPS = 32
FFE_SPAN = FFE_TAPS // 2
DFE_TAPS = 64
DATA_POWER = 1.0 / 3.0
BOUND_PHASES = 32
BOUND_MARGIN_DB = 3.0
RATES = range(3, 7)
FREE_DISTANCE_SQUARED = 11
EVENT_Q = 4.7534  # Q(4.7534) = 1e-6
REACH_RATE = 3
REACH_STEP_KM = 0.05


def primary_constants(f):
    """R, L, G and C per km of the G.996.1 parametric model."""
    r = (R_0C**4 + A_C * f**2) ** 0.25
    ratio = (f / F_M) ** B_EXP
    l = (L_0 + L_INF * ratio) / (1.0 + ratio)
    g = G_0 * f**G_E
    c = np.full_like(f, C_INF)
    return r, l, g, c


def abcd(f, km):
    """Chain matrix of a loop of the given length."""
    r, l, g, c = primary_constants(f)
    w = 2 * np.pi * f
    series = r + 1j * w * l
    shunt = g + 1j * w * c
    gamma = np.sqrt(series * shunt)
    z0 = np.sqrt(series / shunt)
    a = np.cosh(gamma * km)
    b = z0 * np.sinh(gamma * km)
    cc = np.sinh(gamma * km) / z0
    return a, b, cc, a


def echo_line(f, km):
    a, b, c, d = abcd(f, km)
    z_in = (a * R_S + b) / (c * R_S + d)
    return z_in / (z_in + R_S) - Z_B / (Z_B + R_S)


def channel_line(f, km):
    a, b, c, d = abcd(f, km)
    return R_S / (a * R_S + b + c * R_S**2 + d * R_S)


def interface(f):
    """Hold, both transformers, the low-pass and the ADC gain."""
    s = 1j * f
    hold = (T / DAC_PER_SYMBOL) * np.sinc(f * T / DAC_PER_SYMBOL)
    hold = hold * np.exp(-1j * np.pi * f * T / DAC_PER_SYMBOL)
    highpass = (s / F_TRANSFORMER) / (1.0 + s / F_TRANSFORMER)
    b, a = signal.butter(3, 2 * np.pi * F_LOWPASS, analog=True)
    _, lowpass = signal.freqs(b, a, worN=2 * np.pi * f)
    return hold * highpass**2 * lowpass * ADC_GAIN


def table(line, km, name):
    """Steps 1 to 3: response to one DAC sample of 1.0 at T/256, Q1.22."""
    step_rate = STEPS_PER_SYMBOL / T
    f = np.arange(FFT_POINTS // 2 + 1) * step_rate / FFT_POINTS
    spectrum = np.zeros(f.size, dtype=complex)
    spectrum[1:] = line(f[1:], km) * interface(f[1:])
    spectrum *= np.exp(-2j * np.pi * f * DELAY_SYMBOLS * T)

    # Inverse FFT scaled by the grid spacing
    response = np.fft.irfft(spectrum, FFT_POINTS) * step_rate
    energy = np.sum(response**2)
    tail = np.sum(response[-TAIL_SYMBOLS * STEPS_PER_SYMBOL :] ** 2) / energy
    if tail >= TAIL_LIMIT:
        sys.exit(f"mz_loops: {name}: tail holds {tail:.2e} of the energy, limit {TAIL_LIMIT}")

    # Keep 400 symbol periods in Q1.22
    kept = response[: TABLE_SYMBOLS * STEPS_PER_SYMBOL]
    fixed = np.round(kept * 2**TABLE_FRAC).astype(np.int64)
    limit = 1 << (TABLE_BITS - 1)
    if fixed.max() >= limit or fixed.min() < -limit:
        sys.exit(f"mz_loops: {name}: table out of the {TABLE_BITS}-bit range")
    return fixed, kept, tail


def insertion_loss(km):
    f = np.array(LOSS_FREQS)
    return 20 * np.log10(0.5 / np.abs(channel_line(f, km)))


def shaper_abs_sums(taps):
    return [int(np.abs(taps[p::DAC_PER_SYMBOL]).sum()) for p in range(DAC_PER_SYMBOL)]


def shaper_taps(unit_gain=False):
    """96-tap Kaiser-windowed sinc at T/4, the same DC gain for each phase, Q1.14.
    The taps are scaled so that no phase has a sum of |h| above SHAPER_ABS_SUM_MAX,
    or left at unit DC gain, which clips on the largest symbols."""
    j = np.arange(SHAPER_TAPS)
    centre = SHAPER_TAPS // 2
    taps = np.sinc((j - centre) / DAC_PER_SYMBOL) * np.kaiser(SHAPER_TAPS, SHAPER_BETA)
    for p in range(DAC_PER_SYMBOL):
        taps[p::DAC_PER_SYMBOL] /= np.sum(taps[p::DAC_PER_SYMBOL])
    if unit_gain:
        return np.round(taps * 2**SHAPER_FRAC).astype(np.int64)

    # Lower the scale until the rounded taps meet the limit
    worst = max(np.abs(taps[p::DAC_PER_SYMBOL]).sum() for p in range(DAC_PER_SYMBOL))
    scale = SHAPER_ABS_SUM_MAX
    while True:
        fixed = np.round(taps * scale / worst).astype(np.int64)
        if max(shaper_abs_sums(fixed)) <= SHAPER_ABS_SUM_MAX:
            return fixed
        scale -= 1


def shaper_peak(taps):
    """Largest DAC sample over every symbol sequence in [-1.0, 1.0), in full-scale units."""
    largest = 0
    for p in range(DAC_PER_SYMBOL):
        phase = taps[p::DAC_PER_SYMBOL]
        high = (SYMBOL_FULL_SCALE - 1) * phase[phase > 0].sum() - SYMBOL_FULL_SCALE * phase[phase < 0].sum()
        low = -SYMBOL_FULL_SCALE * phase[phase > 0].sum() + (SYMBOL_FULL_SCALE - 1) * phase[phase < 0].sum()
        largest = max(largest, abs(high), abs(low))
    return largest / 2.0 ** (SHAPER_SHIFT + 15)


def canceller_view(fixed, shaper, rx_gain):
    """Step 4: echo of x(n) at every table step, in echo coefficient units."""
    h = fixed / 2**TABLE_FRAC
    s = shaper / 2**SHAPER_FRAC
    spread = np.zeros(SHAPER_TAPS * DAC_STEP)
    spread[::DAC_STEP] = s
    return rx_gain * np.convolve(spread, h)


def echo_check(name, fixed, shaper, rx_gain):
    """Largest tap sum of a phase, and the least-squares ERLE of the canceller."""
    view = canceller_view(fixed, shaper, rx_gain)
    symbols = -(-view.size // STEPS_PER_SYMBOL)
    padded = np.zeros(symbols * STEPS_PER_SYMBOL)
    padded[: view.size] = view
    by_phase = padded.reshape(symbols, STEPS_PER_SYMBOL)

    # Sum of |c| over any 384 taps of one sampling phase
    sums = np.abs(by_phase).sum(axis=0)
    worst_sum = sums.max()
    if worst_sum >= EC_SUM_LIMIT:
        sys.exit(f"mz_loops: {name}: sum of |c| reaches {worst_sum:.3f}, limit {EC_SUM_LIMIT}")

    # Echo and noise at the canceller for 2-PAM symbols of power 1/4
    power_x = 0.25
    energy = (by_phase**2).sum(axis=0)
    noise = (NOISE_RMS**2 + ADC_LSB**2 / 12.0) * rx_gain**2
    echo_db = 10 * np.log10(energy.mean() * power_x / ADC_LSB**2 / rx_gain**2)

    # Taps k = 0 to 383 start a few symbols before the response starts,
    # by the latency of the converter FIFOs
    worst_erle = np.inf
    detail = []
    for latency in FIFO_LATENCIES:
        span = EC_TAPS - latency
        outside = (by_phase[span:] ** 2).sum(axis=0) * power_x
        inside = (by_phase[:span] ** 2).sum(axis=0) * power_x
        erle = 10 * np.log10((inside + outside) / (outside + noise))
        worst_erle = min(worst_erle, erle.min())
        detail.append(f"{latency}: {erle.min():.1f} dB")

    tail_energy = (by_phase[EC_TAPS - max(FIFO_LATENCIES) :] ** 2).sum() / (by_phase**2).sum()
    return worst_sum, echo_db, symbols, tail_energy, worst_erle, detail


def training_symbols(count):
    """Master training sequence, +0.5 and -0.5 in Q0.11."""
    history = (1 << TRAIN_LFSR_BITS) - 1
    out = np.empty(count, dtype=np.int64)
    for n in range(count):
        bit = ((history >> (TRAIN_TAP - 1)) ^ (history >> (TRAIN_LFSR_BITS - 1))) & 1
        history = ((history << 1) | bit) & ((1 << TRAIN_LFSR_BITS) - 1)
        out[n] = (1 if bit else -1) << (SYMBOL_FRAC - 1)
    return out


def dac_samples(x, shaper):
    """Shaper output as the datapath forms it, rounded and saturated."""
    spread = np.zeros(x.size * DAC_PER_SYMBOL, dtype=np.int64)
    spread[::DAC_PER_SYMBOL] = x
    acc = np.convolve(spread, shaper)[: spread.size]
    samples = (acc + (1 << (SHAPER_SHIFT - 1))) >> SHAPER_SHIFT
    return np.clip(samples, -(1 << 15), (1 << 15) - 1), acc / 2.0 ** (SHAPER_SHIFT + 15)


def training_erle(fixed, shaper):
    """Least-squares ERLE of a 384-tap canceller on the training sequence,
    with the DAC rounding and saturation, the ADC noise and rounding."""
    x = training_symbols(TRAIN_SYMBOLS)
    dac, ideal = dac_samples(x, shaper)
    clipped = np.mean(np.abs(ideal) >= 1.0)
    h = fixed[::DAC_STEP] / 2**TABLE_FRAC
    rng = np.random.default_rng(NOISE_SEED)
    received = np.convolve(dac / 2**15, h)[: dac.size]
    received += rng.normal(0.0, NOISE_RMS, received.size)
    adc = np.clip(np.floor(received / ADC_LSB + 0.5), -(1 << 15), (1 << 15) - 1) * ADC_LSB

    # Samples against x(n - k), k = 0 to 383, two symbols after x(n - 2) is
    # sent. The loop tests take d_0 at DAC phase 2 and d_1 at DAC phase 0.
    latency = FIFO_LATENCIES[0]
    rows = np.arange(TRAIN_SKIP + EC_TAPS, TRAIN_SYMBOLS)
    basis = np.stack([x[rows - k] for k in range(EC_TAPS)], axis=1) / 2**SYMBOL_FRAC
    erle = []
    for dac_phase in (2, 0):
        target = adc[DAC_PER_SYMBOL * (rows - latency) + dac_phase]
        coef, *_ = np.linalg.lstsq(basis, target, rcond=None)
        residual = target - basis @ coef
        erle.append(10 * np.log10(np.mean(target**2) / np.mean(residual**2)))
    return erle, clipped, np.abs(ideal).max()


def write_table(path, values, what):
    with open(path, "w") as out:
        out.write(f"# {what}\n")
        out.write("# Generated by dv/loops/mz_loops.py from the constants of the test loop\n")
        out.write("# specification. Do not edit; run the generator again instead.\n")
        for v in values:
            out.write(f"{int(v)}\n")


def propagation(f, km):
    """gamma(f) of the loop, per km."""
    r, l, g, c = primary_constants(f)
    w = 2 * np.pi * f
    return np.sqrt((r + 1j * w * l) * (g + 1j * w * c))


def next_coupling(f, km, pair, disturber):
    """Unscaled NEXT sum of one disturber into one pair, and its scale k."""
    rng = np.random.default_rng([pair, disturber])
    points = rng.uniform(0.0, km, NEXT_POINTS)
    signs = rng.choice([-1.0, 1.0], NEXT_POINTS)
    gamma = propagation(f, km)
    coupling = np.zeros(f.size, dtype=complex)
    for x, sign in zip(points, signs):
        coupling += sign * np.exp(-2.0 * gamma * x)
    coupling *= 1j * f / NEXT_F_REF

    # Match the mean of |H|^2 over the band to the one-disturber model
    band = (f >= NEXT_BAND[0]) & (f <= NEXT_BAND[1])
    target = np.mean(NEXT_PSD * f[band] ** NEXT_PSD_EXP)
    k = np.sqrt(target / np.mean(np.abs(coupling[band]) ** 2))
    return k * coupling


def next_line(pair, disturber):
    """NEXT on the disturber's matched line voltage, V_s / 2."""
    def line(f, km):
        return 0.5 * next_coupling(f, km, pair, disturber)
    return line


def postcursor_line(f, km):
    """Short loop channel plus a copy one symbol later at half its gain."""
    return channel_line(f, km) * (1.0 + POSTCURSOR_GAIN * np.exp(-2j * np.pi * f * T))


def write_full_table(path, fixed, what):
    with open(path, "w") as out:
        out.write(f"# {what}\n")
        out.write("# Generated by dv/loops/mz_loops.py from the constants of the test loop\n")
        out.write("# specification. Do not edit; run the generator again instead.\n")
        out.write("\n".join(str(int(v)) for v in fixed))
        out.write("\n")


def b2b_tables(out_dir):
    """T/256 tables of the back-to-back testbench: echo, channel and NEXT of
    each loop, and the postcursor loop's channel."""
    for name, loop in LOOPS.items():
        km = loop["km"]
        folder = os.path.join(out_dir, B2B_DIR, name)
        os.makedirs(folder, exist_ok=True)

        # Write the echo and channel at every table step
        for kind, line in (("echo", echo_line), ("channel", channel_line)):
            fixed, kept, _ = table(line, km, f"{kind} {name}")
            write_full_table(
                os.path.join(folder, f"{kind}.mem"),
                fixed,
                f"{kind.capitalize()} response of the {name} loop ({km} km) to one DAC sample, "
                f"{TABLE_SYMBOLS * STEPS_PER_SYMBOL} steps of T/{STEPS_PER_SYMBOL}, Q1.22",
            )
            print(f"mz_loops: b2b {name} {kind}: peak {np.abs(fixed).max()}")

        # Write the NEXT of each sibling pair q into pair p
        for pair in range(PAIRS):
            for disturber in range(PAIRS):
                if disturber == pair:
                    continue
                fixed, kept, _ = table(next_line(pair, disturber), km,
                                       f"next {name} {pair}{disturber}")
                write_full_table(
                    os.path.join(folder, f"next_{pair}{disturber}.mem"),
                    fixed,
                    f"NEXT of pair {disturber} into pair {pair}, {name} loop ({km} km), "
                    f"{TABLE_SYMBOLS * STEPS_PER_SYMBOL} steps of T/{STEPS_PER_SYMBOL}, Q1.22",
                )
                power = np.sum(kept**2) / np.sum(table(channel_line, km, "ref")[1] ** 2)
                print(f"mz_loops: b2b {name} NEXT {disturber} into {pair}: energy "
                      f"{10 * np.log10(power):.1f} dB against the channel")

    # Write the channel with a large first postcursor
    base = LOOPS[POSTCURSOR_BASE]
    folder = os.path.join(out_dir, B2B_DIR, "postcursor")
    os.makedirs(folder, exist_ok=True)
    fixed, kept, _ = table(postcursor_line, base["km"], "channel postcursor")
    write_full_table(
        os.path.join(folder, "channel.mem"),
        fixed,
        f"Channel of the {POSTCURSOR_BASE} loop plus {POSTCURSOR_GAIN} of it one symbol later, "
        f"{TABLE_SYMBOLS * STEPS_PER_SYMBOL} steps of T/{STEPS_PER_SYMBOL}, Q1.22",
    )
    peak = int(np.argmax(np.abs(kept)))
    cursor = kept[peak]
    after = kept[peak + STEPS_PER_SYMBOL]
    print(f"mz_loops: b2b postcursor: first postcursor {after / cursor:.3f} of the cursor "
          f"at the peak")


def symbol_response(line, km, shaper, name):
    """Response at the ADC to one symbol of 1.0 through the test shaper, at T/256."""
    _, kept, _ = table(line, km, name)
    spread = np.zeros(SHAPER_TAPS * DAC_STEP)
    spread[::DAC_STEP] = shaper / 2**SHAPER_FRAC
    return signal.fftconvolve(spread, kept)


def rate_need_db(bits):
    """DATA slicer error at which a free-distance event has a probability of 1e-6."""
    spacing = 2.0 ** -bits
    sigma = np.sqrt(FREE_DISTANCE_SQUARED) * spacing / (2.0 * EVENT_Q)
    return 10 * np.log10(sigma**2)


def sample_matrix(response, phase):
    """Rows: equalizer inputs u_j(n), at nT + phase - jT/2. Columns: x(n - k)."""
    symbols = (response.size + FFE_TAPS * STEPS_PER_SYMBOL // 2) // STEPS_PER_SYMBOL + 1
    k = np.arange(symbols)
    j = np.arange(FFE_TAPS)
    index = k[None, :] * STEPS_PER_SYMBOL + phase - j[:, None] * (STEPS_PER_SYMBOL // 2)
    valid = (index >= 0) & (index < response.size)
    return np.where(valid, response[np.clip(index, 0, response.size - 1)], 0.0)


def mmse_at_phase(channel, disturbers, phase):
    """Unbiased MMSE of the 32-tap T/2 FFE and 64-tap DFE at one sampling phase,
    over every decision delay that keeps the cursor inside the equalizer span."""
    h = sample_matrix(channel, phase)
    noise = np.eye(FFE_TAPS) * (NOISE_RMS**2 + ADC_LSB**2 / 12.0)
    for response in disturbers:
        g = sample_matrix(response, phase)
        noise += DATA_POWER * g @ g.T
    peak = int(np.argmax(np.abs(h).sum(axis=0)))
    best = np.inf
    for delay in range(max(peak - FFE_SPAN, 0), min(peak + FFE_SPAN, h.shape[1] - 1)):
        # Leave the postcursors that the DFE cancels out of the covariance
        rest = np.ones(h.shape[1], dtype=bool)
        rest[delay + 1 : delay + 1 + DFE_TAPS] = False
        covariance = DATA_POWER * h[:, rest] @ h[:, rest].T + noise
        weights = linalg.solve(covariance, DATA_POWER * h[:, delay], assume_a="pos")
        cursor = h[:, delay] @ weights
        mse = DATA_POWER * (1.0 - cursor) / cursor
        best = min(best, mse)
    return best


def link_bound(km, shaper):
    """Best-phase bound of the worst pair, its phase, and the bound of every pair."""
    channel = symbol_response(channel_line, km, shaper, f"bound channel {km}")
    per_pair = []
    for pair in range(PAIRS):
        disturbers = [
            symbol_response(next_line(pair, q), km, shaper, f"bound next {km} {pair}{q}")
            for q in range(PAIRS)
            if q != pair
        ]
        phases = np.arange(BOUND_PHASES) * (STEPS_PER_SYMBOL // BOUND_PHASES)
        mse = [mmse_at_phase(channel, disturbers, int(p)) for p in phases]
        best = int(np.argmin(mse))
        per_pair.append((10 * np.log10(mse[best]), int(phases[best])))
    worst = max(range(PAIRS), key=lambda p: per_pair[p][0])
    return per_pair[worst][0], worst, per_pair


def loop_rate(bound_db):
    """Highest rate whose need lies at least the margin above the bound, or None."""
    fitting = [b for b in RATES if rate_need_db(b) - bound_db >= BOUND_MARGIN_DB]
    return max(fitting) if fitting else None


def reach_length(shaper, short_km, long_km):
    """Longest length on the search grid whose bound carries the reach rate."""
    limit = rate_need_db(REACH_RATE) - BOUND_MARGIN_DB
    low = int(round(short_km / REACH_STEP_KM))
    high = int(round(long_km / REACH_STEP_KM))
    while high - low > 1:
        middle = (low + high) // 2
        bound_db, _, _ = link_bound(middle * REACH_STEP_KM, shaper)
        print(f"mz_loops: reach search: {middle * REACH_STEP_KM:.2f} km, bound {bound_db:.1f} dB")
        if bound_db <= limit:
            low = middle
        else:
            high = middle
    return low * REACH_STEP_KM


def main():
    parser = argparse.ArgumentParser(description="Writes the test loop tables.")
    parser.add_argument("--out", default=os.path.join("dv", "tests", "cases"))
    parser.add_argument(
        "--full", action="store_true", help="also write the T/256 tables (not committed)"
    )
    parser.add_argument(
        "--b2b", action="store_true", help="also write the back-to-back T/256 tables"
    )
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Write the test shaper and the clipping shaper
    shaper = shaper_taps()
    clipping = shaper_taps(unit_gain=True)
    write_table(
        os.path.join(args.out, "shaper_kaiser.mem"),
        shaper,
        "Test shaper, taps j = 0 to 95, Q1.14, no phase above 16383 in its sum of |h|",
    )
    write_table(
        os.path.join(args.out, "shaper_kaiser_clipping.mem"),
        clipping,
        "Clipping test shaper, taps j = 0 to 95, Q1.14, unit DC gain for each phase",
    )
    failed = False
    for name, taps in (("shaper", shaper), ("clipping shaper", clipping)):
        peak = shaper_peak(taps)
        print(f"mz_loops: {name}, phase sums {[int(taps[p::4].sum()) for p in range(4)]}, "
              f"sums of |h| {shaper_abs_sums(taps)}, largest sample for |x| up to 1.0 "
              f"{peak:.4f} of full scale")
    if shaper_peak(shaper) >= 1.0:
        print("mz_loops: shaper can clip the DAC")
        failed = True

    for name, loop in LOOPS.items():
        km = loop["km"]

        # Check the generator against the listed insertion losses
        loss = insertion_loss(km)
        for f, got, want in zip(LOSS_FREQS, loss, loop["loss_db"]):
            status = "ok" if abs(got - want) <= LOSS_TOLERANCE_DB else "MISMATCH"
            if status != "ok":
                failed = True
            print(f"mz_loops: {name}: insertion loss at {f / 1e3:.0f} kHz {got:.2f} dB, "
                  f"listed {want} dB, {status}")

        # Form the echo and channel tables
        for kind, line in (("echo", echo_line), ("channel", channel_line)):
            fixed, kept, tail = table(line, km, f"{kind} {name}")
            dac_rate = fixed[::DAC_STEP]
            write_table(
                os.path.join(args.out, f"{kind}_{name}.mem"),
                dac_rate,
                f"{kind.capitalize()} response of the {name} loop ({km} km) to one DAC sample, "
                f"{TABLE_SYMBOLS * DAC_PER_SYMBOL} taps at T/4, Q1.22, table phase 0",
            )
            if args.full:
                write_table(
                    os.path.join(args.out, f"{kind}_{name}_full.mem"),
                    fixed,
                    f"{kind.capitalize()} response of the {name} loop at T/256, Q1.22",
                )
            energy = np.sum(kept**2) * T / STEPS_PER_SYMBOL
            print(f"mz_loops: {name} {kind}: energy {energy:.4e} V^2 s, wrapped tail {tail:.1e}, "
                  f"peak tap {np.abs(dac_rate).max()}")

            if kind != "echo":
                continue
            worst_sum, echo_db, symbols, tail_energy, erle, detail = echo_check(
                name, fixed, shaper, loop["rx_gain"]
            )
            print(f"mz_loops: {name} echo: {symbols} symbols with the shaper against a span of "
                  f"{EC_TAPS}, energy beyond the span {10 * np.log10(tail_energy + 1e-300):.1f} dB")
            print(f"mz_loops: {name} echo: largest sum of |c| {worst_sum:.3f} (limit {EC_SUM_LIMIT}), "
                  f"echo {echo_db:.1f} dB above one ADC LSB")
            print(f"mz_loops: {name} echo: least-squares ERLE of a {EC_TAPS}-tap T/2 canceller "
                  f"with noise, worst phase, by FIFO latency in symbols: {', '.join(detail)}")
            train_erle, clipped, peak = training_erle(fixed, shaper)
            print(f"mz_loops: {name} echo: training sequence, shaper peak {peak:.3f} of full scale, "
                  f"{100 * clipped:.2f} % of DAC samples saturated, least-squares ERLE "
                  f"{train_erle[0]:.1f} dB at DAC phase 2 (d_0), {train_erle[1]:.1f} dB at DAC "
                  f"phase 0 (d_1)")
            clipped_erle, clipped, peak = training_erle(fixed, clipping)
            print(f"mz_loops: {name} echo: training sequence through the clipping shaper, peak "
                  f"{peak:.3f} of full scale, {100 * clipped:.2f} % of DAC samples saturated, "
                  f"least-squares ERLE {clipped_erle[0]:.1f} dB (d_0), {clipped_erle[1]:.1f} dB (d_1)")
            erle = min(erle, train_erle[0])
            verdict = "reachable" if erle >= ERLE_TARGET_DB else "NOT reachable"
            if erle < ERLE_TARGET_DB:
                failed = True
            print(f"mz_loops: {name} echo: {ERLE_TARGET_DB:.0f} dB target {verdict} "
                  f"(worst {erle:.1f} dB)")

    if args.b2b:
        b2b_tables(args.out)

    # Bound and rate of every loop
    print(f"mz_loops: DATA error needed per rate: "
          f"{', '.join(f'{b} bits {rate_need_db(b):.1f} dB' for b in RATES)}")
    rates = {}
    for name, loop in LOOPS.items():
        bound_db, worst, per_pair = link_bound(loop["km"], shaper)
        rates[name] = loop_rate(bound_db)
        detail = ", ".join(
            f"pair {p} {b:.1f} dB at {phase}/256" for p, (b, phase) in enumerate(per_pair)
        )
        carried = f"{rates[name]} bits" if rates[name] else "no rate"
        print(f"mz_loops: {name} bound: {detail}")
        print(f"mz_loops: {name} bound {bound_db:.1f} dB (pair {worst}), carries {carried}")

    # Check the reach loop against the search
    if rates["long"] is None:
        reach = reach_length(shaper, LOOPS["medium"]["km"], LOOPS["long"]["km"])
        listed = LOOPS["reach"]["km"]
        status = "ok" if abs(reach - listed) < REACH_STEP_KM / 2 else "MISMATCH"
        if status != "ok" or rates["reach"] != REACH_RATE:
            failed = True
        print(f"mz_loops: longest loop carrying {REACH_RATE} bits: {reach:.2f} km, "
              f"listed {listed} km, {status}")
    else:
        print("mz_loops: the long loop carries a rate, so the reach loop is not needed")
        failed = True

    if failed:
        print("mz_loops: FAILED")
        return 1
    print("mz_loops: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
