#!/usr/bin/env python3
"""Checks the DAC samples logged by tb_cal_gen against the test signal of the
bias calibration chapter, computed here with NumPy."""

import argparse
import sys

import numpy as np

SLOTS = 14
CODE_LEN = 511
AMPLITUDE = 36
TABLE = 256
EXPECTED_RUNS = 7
EXPECTED_FULL_RUNS = 2
START_WINDOW = 6
STOP_WINDOW = 6


def code_chips():
    """Chip values x(c) = 1 - 2 r[6] of the register stepped from all ones."""
    register = 0x1FF
    chips = np.empty(CODE_LEN, dtype=np.int64)
    for chip in range(CODE_LEN):
        chips[chip] = 1 - 2 * ((register >> 6) & 1)
        feedback = ((register >> 4) ^ (register >> 8)) & 1
        register = ((register << 1) & 0x1FF) | feedback
    return chips


def round_half_away(values):
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def tables():
    angles = 2.0 * np.pi * (np.arange(TABLE) + 0.5) / TABLE
    cos_table = round_half_away(AMPLITUDE * np.cos(angles)).astype(np.int64)
    sin_table = round_half_away(AMPLITUDE * np.sin(angles)).astype(np.int64)
    newman = np.array([((i * i) % (2 * SLOTS) * 2**32 + SLOTS) // (2 * SLOTS) % 2**32
                       for i in range(SLOTS)], dtype=np.int64)
    return cos_table, sin_table, newman


CHIPS = code_chips()
COS, SIN, NEWMAN = tables()


def run_end(config):
    """KEND, the last sample of a run that ends by itself."""
    rate, window, batches, _, _ = config
    total = batches * window * CODE_LEN << 32
    return (total + rate - 1) // rate - 1


def model(config, count):
    """I and Q of samples 0 to count - 1 of a run."""
    rate, window, _, batch, words = config
    k = np.arange(count, dtype=np.int64)
    total_i = np.zeros(count, dtype=np.int64)
    total_q = np.zeros(count, dtype=np.int64)
    for slot in range(SLOTS):
        offset = (slot * 2**32 + SLOTS // 2) // SLOTS
        chips_passed = (k * rate + offset) >> 32
        chip = chips_passed % CODE_LEN
        epoch = chips_passed // CODE_LEN
        sent = (epoch // window) == batch[slot]
        code = CHIPS[chip] * sent
        phase = (NEWMAN[slot] + k * words[slot]) % 2**32
        index = phase >> 24
        total_i += code * COS[index]
        total_q += code * SIN[index]
    return total_i, total_q


def parse(path):
    events = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "S" and len(fields) == 4:
                events.append(("S", int(fields[1]), int(fields[2]), int(fields[3])))
            elif fields[0] == "C" and len(fields) == 4 + 2 * SLOTS:
                values = [int(field) for field in fields[1:]]
                events.append(("C", (values[0], values[1], values[2], values[3::2], values[4::2])))
            elif fields[0] == "E" and len(fields) == 2:
                events.append(("E", int(fields[1])))
            elif fields[0] == "R" and len(fields) == 1:
                events.append(("R",))
            else:
                raise ValueError(f"{path}:{number}: cannot read '{line.strip()}'")
    return events


def check(events, expected_runs, expected_full_runs, expected_cut_runs):
    errors = []
    config = None
    enable = 0
    blocked = False
    low_since_reset = True
    since_enable = None
    since_disable = None
    runs = []
    full_runs = 0
    samples = None
    for event in events:
        kind = event[0]
        if kind == "C":
            config = event[1]
        elif kind == "E":
            # A start may follow a rising enable by a few samples, even when the
            # enable has fallen again meanwhile. After an ADC reset only an
            # enable that has been low first may start a run.
            enable = event[1]
            if enable:
                since_enable = 0
                since_disable = None
                blocked = blocked and not low_since_reset
            else:
                since_disable = 0
                low_since_reset = True
        elif kind == "R":
            low_since_reset = False
            if samples is not None:
                runs.append((True, config, samples))
                samples = None
            blocked = True
        else:
            _, value_i, value_q, flag = event
            if since_enable is not None:
                since_enable += 1
            if since_disable is not None:
                since_disable += 1
            if samples is None:
                if flag:
                    if blocked or since_enable is None:
                        errors.append("a run started without a fresh enable")
                    elif since_enable > START_WINDOW:
                        errors.append(f"run started {since_enable} samples after the enable")
                    samples = [(value_i, value_q)]
                    since_enable = None
                elif (value_i, value_q) != (0, 0):
                    errors.append(f"DAC {value_i}, {value_q} outside a run")
                elif enable and not blocked and since_enable is not None and \
                        since_enable > START_WINDOW:
                    errors.append("no run started after the enable")
                    since_enable = None
            else:
                samples.append((value_i, value_q))
                if flag:
                    full = len(samples) == run_end(config) + 1
                    if enable and not full:
                        errors.append(f"last marker at sample {len(samples) - 1} with the enable "
                                      f"high, not at KEND {run_end(config)}")
                    elif not enable and (since_disable is None or since_disable > STOP_WINDOW):
                        errors.append("last marker not right after the enable fell")
                    runs.append((False, config, samples))
                    full_runs += enable and full
                    samples = None
                    # A held enable starts nothing after a run that ended by itself
                    blocked = blocked or bool(enable)
                    low_since_reset = low_since_reset and not enable
                elif since_disable is not None and since_disable > STOP_WINDOW:
                    errors.append("run goes on after the enable fell")
                    runs.append((False, config, samples))
                    samples = None
    total = 0
    for index, (_, run_config, run_samples) in enumerate(runs, 1):
        got = np.array(run_samples, dtype=np.int64)
        want_i, want_q = model(run_config, len(run_samples))
        bad = np.nonzero((got[:, 0] != want_i) | (got[:, 1] != want_q))[0]
        total += len(run_samples)
        if len(bad):
            first = bad[0]
            errors.append(f"run {index}: {len(bad)} of {len(run_samples)} samples differ, first at "
                          f"sample {first}: DAC {got[first][0]}, {got[first][1]}, model "
                          f"{want_i[first]}, {want_q[first]}")
        if len(run_samples) < 2:
            errors.append(f"run {index} shorter than two samples")
    cut_runs = sum(1 for cut, _, _ in runs if cut)
    if cut_runs != expected_cut_runs:
        errors.append(f"{cut_runs} runs cut by an ADC reset, {expected_cut_runs} expected")
    if len(runs) != expected_runs:
        errors.append(f"{len(runs)} runs seen, {expected_runs} expected")
    if full_runs != expected_full_runs:
        errors.append(f"{full_runs} runs ended by themselves, {expected_full_runs} expected")
    return errors, len(runs), total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--runs", type=int, default=EXPECTED_RUNS)
    parser.add_argument("--full-runs", type=int, default=EXPECTED_FULL_RUNS)
    parser.add_argument("--cut-runs", type=int, default=1, help="runs cut by an ADC reset")
    args = parser.parse_args()
    errors, runs, total = check(parse(args.log), args.runs, args.full_runs, args.cut_runs)
    for error in errors[:20]:
        print("error:", error)
    print(f"{runs} runs, {total} DAC samples compared with the model")
    print("PASS" if not errors else f"FAIL: {len(errors)} errors")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
