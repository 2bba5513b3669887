#!/usr/bin/env python3
"""C/N0 loss under a pulse train from the dump records of the blank_loss runs."""

import argparse
import math
import os
import sys

import numpy as np

EPOCH_SAMPLES = 20000
TARGET_DB = 0.5


def read_run(path):
    """Dumps by (channel, epoch) and the blanker line of one run."""
    dumps = {}
    blank = None
    with open(path, encoding="ascii") as text:
        for line in text:
            words = line.split()
            if words[0] == "dump":
                ch, epoch, sample, flagged, p_i, p_q, n_i, n_q = (int(w) for w in words[1:9])
                dumps[(ch, epoch)] = (sample, flagged, p_i * p_i + p_q * p_q, n_i * n_i + n_q * n_q)
            elif words[0] == "blank":
                enable, count, detections, index, first = (int(w) for w in words[1:6])
                blank = {"enable": enable, "count": count, "detections": detections,
                         "index": index, "first": first}
            else:
                raise ValueError(f"{path}: unknown line {line.strip()}")
    if blank is None:
        raise ValueError(f"{path}: no blanker line")
    return dumps, blank


def run_failed(directory, name):
    """Why a run does not count, or None: a nonzero exit, or no PASS line in its log."""
    status_path = os.path.join(directory, name + ".status")
    log_path = os.path.join(directory, name + ".log")
    if not os.path.exists(status_path) or not os.path.exists(log_path):
        return "did not run"
    with open(status_path, encoding="ascii") as text:
        status = text.read().strip()
    with open(log_path, encoding="ascii", errors="replace") as text:
        lines = text.read().splitlines()
    passed = any(line.startswith("PASS") for line in lines)
    errors = [line for line in lines if line.startswith("ERROR") or line.startswith("FAIL")]
    if status == "0" and passed and not errors:
        return None
    return f"exit {status}, " + (errors[0] if errors else "no PASS line")


def cn0(dumps, keys):
    """C/N0 in dB-Hz per channel, prompt power against the noise arm over 1 ms dumps."""
    result = {}
    for ch in sorted({key[0] for key in keys}):
        chosen = [dumps[key] for key in keys if key[0] == ch]
        prompt = sum(d[2] for d in chosen)
        noise = sum(d[3] for d in chosen)
        if prompt <= noise:
            result[ch] = math.nan
        else:
            result[ch] = 10.0 * math.log10((prompt - noise) / noise * 1000.0)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seeds", type=int, nargs="+", required=True)
    args = parser.parse_args()

    failures = []
    losses_on = []
    losses_off = []
    predictions = []
    print("seed  channels  dumps  blanked b   predicted dB  loss on dB  loss off dB")
    for seed in args.seeds:
        names = {run: f"{run}_{seed}" for run in ("clean", "on", "off")}
        problems = {run: run_failed(args.dir, name) for run, name in names.items()}
        for run, problem in problems.items():
            if problem:
                failures.append(f"seed {seed} {run}: {problem}")
        try:
            runs = {run: read_run(os.path.join(args.dir, name + ".txt"))
                    for run, name in names.items()}
        except (OSError, ValueError) as error:
            failures.append(f"seed {seed}: {error}")
            continue
        first = runs["on"][1]["first"]
        # Epochs wholly inside the train, present in all three runs
        keys = [key for key, dump in runs["clean"][0].items()
                if key[1] >= 2 and dump[0] >= first + EPOCH_SAMPLES
                and key in runs["on"][0] and key in runs["off"][0]]
        if not keys:
            failures.append(f"seed {seed}: no dump inside the pulse train")
            continue
        reference = cn0(runs["clean"][0], keys)
        with_blanker = cn0(runs["on"][0], keys)
        without = cn0(runs["off"][0], keys)
        on = [reference[ch] - with_blanker[ch] for ch in reference]
        off = [reference[ch] - without[ch] for ch in reference]
        blank = runs["on"][1]
        fraction = blank["count"] / (blank["index"] - first)
        predicted = 10.0 * math.log10(1.0 / (1.0 - fraction))
        for run, values in (("clean", reference), ("on", with_blanker), ("off", without)):
            lost = [ch for ch, value in values.items() if math.isnan(value)]
            if lost and run == "off":
                print(f"seed {seed}: without blanking, channels {lost} have no prompt power over "
                      "the noise arm and are left out of the mean")
            elif lost:
                failures.append(f"seed {seed} {run}: channels {lost} have no prompt power over "
                                "the noise arm")
        print(f"{seed:4d}  {len(reference):8d}  {len(keys):5d}  {fraction:9.4f}  "
              f"{predicted:12.2f}  {np.nanmean(on):10.2f}  {np.nanmean(off):11.2f}")
        losses_on += on
        losses_off += off
        predictions.append(predicted)

    if not predictions:
        print("FAIL blank_loss: no seed gave a figure")
        return 1
    mean_on = float(np.nanmean(losses_on))
    spread_on = float(np.nanstd(losses_on)) / math.sqrt(len(losses_on))
    mean_off = float(np.nanmean(losses_off))
    mean_predicted = float(np.mean(predictions))
    print(f"mean over {len(losses_on)} channels of {len(predictions)} seeds: loss {mean_on:.2f} dB "
          f"(standard error {spread_on:.2f}), predicted {mean_predicted:.2f} dB, "
          f"without blanking {mean_off:.2f} dB")
    for failure in failures:
        print(f"FAIL {failure}")
    if abs(mean_on - mean_predicted) > TARGET_DB:
        print(f"FAIL blank_loss: {mean_on - mean_predicted:+.2f} dB from the prediction, "
              f"target within {TARGET_DB} dB")
        return 1
    if failures:
        return 1
    print("PASS blank_loss")
    return 0


if __name__ == "__main__":
    sys.exit(main())
