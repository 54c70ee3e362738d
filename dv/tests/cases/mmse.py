#!/usr/bin/env python3
"""MMSE bound and timing S-curve of the 16/10-tap FFE/DFE."""

import argparse
import glob
import os

import numpy as np
import scipy.linalg

HERE = os.path.dirname(os.path.abspath(__file__))
FFE_TAPS = 16
FFE_CURSOR = 3
DFE_TAPS = 10
PHASES = 128
BETA_FRAC = 9
BETA_MAX = 2**10 - 1
ADC_LSB = 1.0 / 128.0
PGA_ZERO_DB = 12
PGA_MAX = 31
# AGC target mean |x| of 18 ADC codes, which leaves the ADC headroom for the
# droop of a 1,024-symbol run on a long cable
AGC_TARGET = 18.0 / 128.0
PRE_TAPS = 4

# Line noise of the standard test, 100 m at -24 dB, and of the fixed-tap tests
SIGMA_STD = 0.0155
SIGMA_QUIET = 0.001
QUIET_CABLES = ("cable_1m", "cable_10m")


def autocorrelation(lag):
    lag = np.abs(np.asarray(lag, dtype=float))
    return 0.5 * 2.0 ** (-lag / 2.0) * np.cos(np.pi * lag / 4.0)


def read_cable(path):
    with open(path) as source:
        lines = [line for line in source if not line.startswith("#")]
    oversample, count, t0 = (int(word) for word in lines[0].split()[1:4])
    points = np.array([float(line) for line in lines[1 : count + 1]])
    return points, oversample, t0


def channel(points, oversample, tau, post_taps):
    """Return h_j for j = -PRE_TAPS..post_taps, main sample at the peak minus T/2 plus tau."""
    peak = int(np.argmax(points))
    start = peak - oversample // 2 + tau * oversample // PHASES
    index = start + oversample * np.arange(-PRE_TAPS, post_taps + 1)
    inside = (index >= 0) & (index < len(points))
    h = np.zeros(len(index))
    h[inside] = points[index[inside]]
    return h


def statistics(h, noise_var):
    """Return the regressor covariance and its correlation with a(m)."""
    post_taps = len(h) - 1 - PRE_TAPS
    q_max = FFE_CURSOR + PRE_TAPS
    q_min = FFE_CURSOR - (FFE_TAPS - 1) - post_taps
    count = q_max - q_min + 1

    # map the symbol vector a(m+q), q = q_max..q_min, onto the regressors
    mixing = np.zeros((FFE_TAPS + DFE_TAPS, count))
    for tap in range(FFE_TAPS):
        for j, value in zip(range(-PRE_TAPS, post_taps + 1), h):
            mixing[tap, q_max - (FFE_CURSOR - tap - j)] = value
    for tap in range(1, DFE_TAPS + 1):
        mixing[FFE_TAPS + tap - 1, q_max + tap] = -1.0

    symbol_cov = scipy.linalg.toeplitz(autocorrelation(np.arange(count)))
    cov = mixing @ symbol_cov @ mixing.T
    cov[:FFE_TAPS, :FFE_TAPS] += noise_var * np.eye(FFE_TAPS)
    cross = mixing @ symbol_cov[:, q_max]
    return cov, cross


def solve(h, noise_var):
    """Return FFE taps, DFE taps and MSE for target a(m), with MLT-3 symbol statistics."""
    cov, cross = statistics(h, noise_var)
    weights = scipy.linalg.solve(cov, cross, assume_a="pos")
    mse = autocorrelation(0) - cross @ weights
    return weights[:FFE_TAPS], weights[FFE_TAPS:], mse


def fixed_tap_mse(h, noise_var, ffe, dfe):
    """Return the MSE of fixed taps, normalized to the level that fits them best."""
    cov, cross = statistics(h, noise_var)
    weights = np.concatenate((ffe, dfe))
    level = cross @ weights / autocorrelation(0)
    error = weights @ cov @ weights - level**2 * autocorrelation(0)
    return error / level**2


def detector_terms(h):
    """Return E[z] and E[x a] of the Mueller-Mueller detector on the pre-FFE samples."""
    lags = np.arange(-PRE_TAPS, len(h) - PRE_TAPS)
    expect_z = h @ (autocorrelation(lags - 1) - autocorrelation(lags + 1))
    expect_xa = h @ autocorrelation(lags)
    return expect_z, expect_xa


def mlt3_symbols(count, seed=1):
    bits = np.random.default_rng(seed).integers(0, 2, count)
    states = np.array([0, 1, 0, -1])
    return states[np.cumsum(bits) % 4]


def mean_abs(h, count=2**17):
    """Return the mean |x| of the noise-free MLT-3 signal on channel h."""
    symbols = mlt3_symbols(count)
    signal = np.convolve(symbols, h, mode="valid")
    return float(np.mean(np.abs(signal)))


def pga_code(gain):
    code = int(round(20.0 * np.log10(gain))) + PGA_ZERO_DB
    return min(max(code, 0), PGA_MAX)


def adc_noise_var(pga):
    gain = 10.0 ** ((pga - PGA_ZERO_DB) / 20.0)
    return (ADC_LSB / gain) ** 2 / 12.0


def equilibrium(curve, near):
    """Return the stable zero of the S-curve (falling with tau) closest to near."""
    falling = np.nonzero((curve[:-1] > 0) & (curve[1:] <= 0))[0]
    if len(falling) == 0:
        return None
    crossing = falling[np.argmin(np.abs(falling - near))]
    if abs(curve[crossing + 1]) < abs(curve[crossing]):
        return int(crossing + 1)
    return int(crossing)


def analyse(points, oversample, sigma, pga=None):
    post_taps = (len(points) - int(np.argmax(points))) // oversample + 1
    channels = [channel(points, oversample, tau, post_taps) for tau in range(PHASES)]
    noise_var = sigma**2
    if pga is not None:
        noise_var += adc_noise_var(pga)

    # solve every phase and place the detector zero
    solutions = [solve(h, noise_var) for h in channels]
    mse = np.array([solution[2] for solution in solutions])
    terms = np.array([detector_terms(h) for h in channels])
    best = int(np.argmin(mse))

    beta = terms[best, 0] / terms[best, 1]
    beta_q = min(max(int(round(beta * 2**BETA_FRAC)), 0), BETA_MAX)
    curve = terms[:, 0] - beta_q / 2**BETA_FRAC * terms[:, 1]
    eq_phase = equilibrium(curve, best)
    if eq_phase is None:
        eq_phase = best

    return {
        "sigma": sigma,
        "noise_var": noise_var,
        "pga": pga,
        "best_phase": best,
        "best_mse_db": 10.0 * np.log10(mse[best]),
        "beta": beta,
        "beta_q": beta_q,
        "eq_phase": eq_phase,
        "eq_mse_db": 10.0 * np.log10(mse[eq_phase]),
        "ffe": solutions[eq_phase][0],
        "dfe": solutions[eq_phase][1],
        "mse_db": 10.0 * np.log10(mse),
        "scurve": curve,
        "channel": channels[eq_phase],
    }


def agc_pga(points, oversample):
    """Return the PGA code that the AGC settles at, from the channel at the pulse peak."""
    post_taps = (len(points) - int(np.argmax(points))) // oversample + 1
    h = channel(points, oversample, PHASES // 2, post_taps)
    return pga_code(AGC_TARGET / mean_abs(h))


def noise_tag(sigma):
    if sigma == SIGMA_STD:
        return "std"
    if sigma == SIGMA_QUIET:
        return "quiet"
    return "s" + f"{sigma:g}".replace(".", "p")


def joined(values, form=".6g"):
    return " ".join(f"{value:{form}}" for value in values)


def write_result(path, cable, result):
    with open(path, "w") as out:
        out.write(f"# {cable}: 16/10-tap FFE/DFE MMSE, generated by mmse.py\n")
        out.write(f"# FFE cursor at tap {FFE_CURSOR}, MLT-3 symbols, target a(m) with A=1\n")
        out.write("# noise_var is sigma^2 plus the ADC quantization at pga, if given\n")
        out.write("# taps at eq_phase for x in line volts at 0 dB, scurve per unit line amplitude\n")
        out.write(f"sigma {result['sigma']:.6g}\n")
        if result["pga"] is not None:
            out.write(f"pga {result['pga']}\n")
        out.write(f"noise_var {result['noise_var']:.6g}\n")
        out.write(f"best_phase {result['best_phase']}\n")
        out.write(f"best_mse_db {result['best_mse_db']:.3f}\n")
        out.write(f"beta {result['beta']:.6g}\n")
        out.write(f"beta_q {result['beta_q']}\n")
        out.write(f"eq_phase {result['eq_phase']}\n")
        out.write(f"eq_mse_db {result['eq_mse_db']:.3f}\n")
        out.write(f"ffe {joined(result['ffe'])}\n")
        out.write(f"dfe {joined(result['dfe'])}\n")
        out.write(f"mse_db_by_phase {joined(result['mse_db'], '.3f')}\n")
        out.write(f"scurve {joined(result['scurve'])}\n")


def run(path, sigma, pga, adc, directory):
    cable = os.path.splitext(os.path.basename(path))[0]
    points, oversample, _ = read_cable(path)
    tag = noise_tag(sigma)
    if not adc:
        pga = None
        tag += "_noadc"
    elif pga is None:
        pga = agc_pga(points, oversample)
    else:
        tag += f"_pga{pga}"
    result = analyse(points, oversample, sigma, pga)
    out = os.path.join(directory, f"mmse_{cable.removeprefix('cable_')}_{tag}.txt")
    write_result(out, cable, result)
    return cable, tag, result


def main():
    parser = argparse.ArgumentParser(description="FFE/DFE MMSE bound per sampling phase")
    parser.add_argument("cable", nargs="?", help="cable pulse file")
    parser.add_argument("sigma", nargs="?", type=float, help="line noise sigma in volts")
    parser.add_argument("pga", nargs="?", type=int,
                        help="PGA code for the ADC quantization noise (default: the AGC's)")
    parser.add_argument("--all", action="store_true", help="regenerate every committed output")
    parser.add_argument("--no-adc", dest="adc", action="store_false",
                        help="leave out the ADC quantization noise")
    parser.add_argument("--out", default=HERE, help="output folder")
    args = parser.parse_args()

    # collect the runs
    jobs = []
    if args.all:
        for path in sorted(glob.glob(os.path.join(HERE, "cable_*.txt"))):
            name = os.path.splitext(os.path.basename(path))[0]
            jobs.append((path, SIGMA_STD, None))
            if name in QUIET_CABLES:
                jobs.append((path, SIGMA_QUIET, None))
    elif args.cable and args.sigma is not None:
        jobs.append((args.cable, args.sigma, args.pga))
    else:
        parser.error("give a cable file and sigma, or --all")

    print(f"{'cable':22s} {'noise':10s} {'pga':>3s} {'best':>4s} {'mse':>7s}"
          f" {'beta':>6s} {'code':>4s} {'eq':>3s} {'eq_mse':>7s}")
    for path, sigma, pga in jobs:
        cable, tag, result = run(path, sigma, pga, args.adc, args.out)
        pga_text = "-" if result["pga"] is None else str(result["pga"])
        print(f"{cable:22s} {tag:10s} {pga_text:>3s} {result['best_phase']:4d}"
              f" {result['best_mse_db']:7.2f} {result['beta']:6.3f} {result['beta_q']:4d}"
              f" {result['eq_phase']:3d} {result['eq_mse_db']:7.2f}")


if __name__ == "__main__":
    main()
