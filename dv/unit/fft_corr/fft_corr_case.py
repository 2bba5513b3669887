#!/usr/bin/env python3
"""Cases for the FFT correlator testbench and checks of its result table.

`gen NAME DIR` writes DIR/NAME.case for the testbench and DIR/NAME.json with
the scenario truth, the expected records of a floating-point model of the
correlator (the Acquisition chapter's rules with exact transforms), and the
bit-exact records of an integer model of the chapter on top of the FFT's own
bit-exact model. `check NAME DIR` compares the testbench dump with them.
"""

import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "rtl" / "gen"))
from fft_model import FftModel, bitrev  # noqa: E402
from gen_fft_corr_code import code_frame  # noqa: E402

N = 1024
CELLS = 2 * N
MS_RATE = 1.024e6
SLOTS = 14

# Relative tolerance on powers and row sums between the model and the design
POWER_TOL = 0.04


def power_slack(power, blocks):
    """Allowed difference of a cell power. The inverse FFT leaves about 1 LSB rms per part
    (FFT pipeline, Accuracy), which moves a power summed over B blocks by about 2 sqrt(B P),
    more than 4% for the weak entries of a mostly excised row."""
    return POWER_TOL * power + 2.0 * math.sqrt(blocks * power) + 4
# Requirement: 15 ms of core time at 333 MHz
BUDGET_CYCLES = 15 * 333000
# A CFAR margin closer than this to the threshold is not judged
CFAR_TOL = 0.06
# Clipped counts the front model hands over with the slots of a case, in turn
CLIPPED = (20480, 0, 8191, 8192, 1, 5000)
# Bin excision of the chapter
EXCISION_SHIFT = 3
EXCISION_CAP = 1 << 18


def ranging_chips():
    state = [1] * 9
    chips = []
    for _ in range(511):
        chips.append(state[6])
        feedback = state[4] ^ state[8]
        state = [feedback] + state[:8]
    return np.array(chips)


CHIPS = ranging_chips()


def code_at(times):
    """Chip values (+1 for bit 0) at sample times within the code period."""
    chip = np.floor(np.mod(times, N) * 511 / N).astype(int) % 511
    return np.where(CHIPS[chip] == 0, 1.0, -1.0)




def amplitude(cn0_dbhz, noise):
    """Signal amplitude for a C/N0 against complex noise of the given rms per part."""
    return math.sqrt(10.0 ** (cn0_dbhz / 10.0) * 2.0 * noise * noise / MS_RATE)


# Scenarios: signals as (code delay in samples, Doppler in Hz, amplitude)
CASES = {
    "found": dict(half_rows=10, centre=0, nc=2, alpha=2560, noise=6.0, seed=1,
                  slots=[(3, 3, [(300.0, 2000.0, 24.0)]), (9, 3, [(711.5, -1500.0, 24.0)])]),
    "between": dict(half_rows=10, centre=1, nc=2, alpha=2560, noise=6.0, seed=2,
                    slots=[(5, 2, [(200.25, 1250.0, 24.0)])]),
    "two": dict(half_rows=10, centre=0, nc=3, alpha=2560, noise=6.0, seed=3,
                slots=[(0, 3, [(400.0, 2750.0, 30.0), (900.5, -2000.0, 15.0)]),
                       (13, 3, [(100.0, 500.0, 30.0), (103.0, -3000.0, 20.0)])]),
    "apart": dict(half_rows=10, centre=0, nc=2, alpha=2560, noise=4.0, seed=10,
                  slots=[(2, 2, [(300.0, 1000.0, 30.0), (303.0, 1500.0, 24.0)]),
                         (6, 2, [(400.0, 0.0, 30.0), (400.5, 2000.0, 24.0)])]),
    "edges": dict(half_rows=80, centre=-128, nc=0, alpha=2560, noise=6.0, seed=11, base=0xFF_FFFF_FC00,
                  slots=[(0, 1, [(1000.25, -30000.0, 24.0)]), (13, 1, [(3.0, -60000.0, 24.0)])]),
    "stall": dict(half_rows=0, centre=2, nc=1, alpha=2560, noise=6.0, seed=12,
                  slots=[(s, 1, [(100.0 * s + 7.0, 1000.0, 24.0)]) for s in range(1, 7)]),
    "reset": dict(half_rows=10, centre=0, nc=3, alpha=2560, noise=6.0, seed=3,
                  slots=[(0, 3, [(400.0, 2750.0, 30.0), (900.5, -2000.0, 15.0)]),
                         (13, 3, [(100.0, 500.0, 30.0), (103.0, -3000.0, 20.0)])]),
    "reset_one": dict(half_rows=10, centre=0, nc=3, alpha=2560, noise=6.0, seed=3,
                      slots=[(0, 3, [(400.0, 2750.0, 30.0), (900.5, -2000.0, 15.0)]),
                             (13, 3, [(100.0, 500.0, 30.0), (103.0, -3000.0, 20.0)])]),
    "random_start": dict(half_rows=10, centre=3, nc=2, alpha=2560, noise=6.0, seed=9,
                         slots=[(11, 2, [(321.5, 3500.0, 24.0)]), (12, 2, [(5.0, 1000.0, 24.0)])]),
    "cfar_pass": dict(half_rows=10, centre=-2, nc=1, alpha=256, noise=20.0, seed=4,
                      slots=[(6, 1, []), (7, 1, [(512.0, -1000.0, 8.0)])]),
    "cfar_fail": dict(half_rows=10, centre=-2, nc=1, alpha=60000, noise=20.0, seed=4,
                      slots=[(6, 1, []), (7, 1, [(512.0, -1000.0, 8.0)])]),
    "layout": dict(half_rows=12, centre=5, nc=4, alpha=3000, noise=10.0, seed=5, base=0x12_3456_7855,
                   slots=[(1, 2, [(55.0, 3000.0, 20.0)]), (4, 5, [(1000.0, 5500.0, 20.0)]),
                          (12, 4, [])]),
    "noise_free": dict(half_rows=10, centre=-4, nc=1, alpha=2560, noise=0.0, seed=7,
                       slots=[(8, 1, [(777.0, -4000.0, 40.0)]), (10, 1, [(64.5, 1500.0, 40.0)])]),
    # A 60 dB-Hz satellite in one slot and a 39 dB-Hz one in the next, over 20 blocks
    "strong": dict(half_rows=4, centre=0, nc=20, alpha=1042, noise=32.0, seed=13,
                   slots=[(3, 20, [(321.5, 1500.0, amplitude(60.0, 32.0))]),
                          (4, 20, [(700.0, -1000.0, amplitude(39.0, 32.0))])]),
    # The largest block: a noise-free code at full scale in both parts, held for 20 blocks
    "full_scale": dict(half_rows=2, centre=0, nc=20, alpha=2560, noise=0.0, seed=14,
                       slots=[(5, 20, [(100.0, 0.0, 400.0)])]),
    "budget": dict(half_rows=10, centre=0, nc=10, alpha=3328, noise=20.0, seed=8,
                   slots=[(s, 10, [(37.0 * s + 5.0, 500.0 * (s - 7), 6.0)]) for s in range(SLOTS)]),
    # Pairs 4 cells apart in rows 0 and 2 (c - e of +4 and -4, each also across the wrap), then
    # pairs 5 cells apart. The lists are the chapter's merge worked by hand on the candidates.
    "near": dict(half_rows=1, centre=1, nc=1, alpha=2560, noise=0.0, seed=15,
                 slots=[(0, 1, [(300.0, 0.0, 30.0), (302.0, 1000.0, 20.0)]),
                        (1, 1, [(300.0, 0.0, 15.0), (298.0, 1000.0, 30.0)]),
                        (2, 1, [(1023.0, 0.0, 30.0), (1.0, 1000.0, 20.0)]),
                        (3, 1, [(0.5, 0.0, 30.0), (1022.5, 1000.0, 20.0)]),
                        (4, 1, [(300.0, 0.0, 30.0), (302.5, 1000.0, 20.0)]),
                        (5, 1, [(1.5, 0.0, 30.0), (1023.0, 1000.0, 20.0)])],
                 lists=[[(600, 0)], [(596, 2)], [(2046, 0)], [(1, 0)],
                        [(600, 0), (605, 2)], [(3, 0), (2046, 2)]]),
    "error": dict(half_rows=10, centre=0, nc=1, alpha=2560, noise=6.0, seed=6, error_burst=1,
                  slots=[(2, 1, [(10.0, 0.0, 24.0)]), (3, 1, [(20.0, 0.0, 24.0)]),
                         (4, 1, [(30.0, 0.0, 24.0)]), (5, 1, [(40.0, 0.0, 24.0)])]),
}


def quantize(values):
    return np.clip(np.floor(values + 0.5), -128, 127).astype(int)


def make_slot(rng, blocks, signals, noise):
    m = np.arange(blocks * N)
    x = noise * (rng.standard_normal(m.size) + 1j * rng.standard_normal(m.size))
    for delay, doppler, amplitude in signals:
        phase = 2 * math.pi * doppler * m / MS_RATE + rng.uniform(0, 2 * math.pi)
        x = x + amplitude * code_at(m - delay) * np.exp(1j * phase)
    rotated = x * np.exp(-2j * math.pi * 500.0 * m / MS_RATE)
    plain = (quantize(x.real), quantize(x.imag))
    turned = (quantize(rotated.real), quantize(rotated.imag))
    return plain, turned


CODE_SAMPLES = code_frame()
CODE_SPECTRUM = np.fft.fft(np.array(CODE_SAMPLES, dtype=float)) / N
signed_k = np.where(np.arange(N) < N // 2, np.arange(N), np.arange(N) - N)
HALF_PHASE = np.exp(1j * math.pi * signed_k / N)


def row_cells(block):
    spectrum = np.fft.fft(block * 128.0) / N
    return spectrum


def search_slot(plain, turned, blocks, cfg):
    """Rows of final sums and the slot list, by the chapter's rules."""
    use = max(1, min(cfg["nc"], blocks))
    rows = []
    for r in range(2 * cfg["half_rows"] + 1):
        d = cfg["centre"] + r - cfg["half_rows"]
        shift = d >> 1
        source = turned if d & 1 else plain
        acc = np.zeros(CELLS)
        masks = excised_bins(source, use)
        for b in range(use):
            x = source[0][b * N:(b + 1) * N] + 1j * source[1][b * N:(b + 1) * N]
            spectrum = row_cells(x)
            spectrum[masks[b]] = 0
            product = spectrum * np.conj(np.roll(CODE_SPECTRUM, shift)) / 64.0
            even = np.fft.ifft(product)
            odd = np.fft.ifft(product * HALF_PHASE)
            power = np.empty(CELLS)
            power[0::2] = np.abs(even) ** 2
            power[1::2] = np.abs(odd) ** 2
            acc += power
        rows.append((d, acc))
    return rows


def row_candidates(acc, alpha):
    left = np.roll(acc, 1)
    right = np.roll(acc, -1)
    maxima = np.nonzero((acc > left) & (acc >= right))[0]
    order = sorted(maxima, key=lambda c: (-acc[c], c))[:4]
    total = acc.sum()
    return [(int(c), float(acc[c]), 2048 * acc[c] / total * 256) for c in order], float(total)


def near(a, b):
    distance = (a["cell"] - b["cell"]) % CELLS
    return min(distance, CELLS - distance) <= 4 and abs(a["d"] - b["d"]) <= 2


def merge(entries, cand):
    if any(near(cand, e) and e["power"] >= cand["power"] for e in entries):
        return entries
    kept = [e for e in entries if not near(cand, e)]
    stronger = [e for e in kept if e["power"] >= cand["power"]]
    weaker = [e for e in kept if e["power"] < cand["power"]]
    return (stronger + [cand] + weaker)[:4]


def expected_slot(rows, alpha):
    entries = []
    margins = []
    for d, acc in rows:
        cands, total = row_candidates(acc, alpha)
        for cell, power, ratio in cands:
            margins.append(ratio / alpha)
            if ratio > alpha:
                entries = merge(entries, dict(cell=cell, d=d, power=power, row_sum=total))
    return entries, margins


# Integer model of the chapter's arithmetic

def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def clamp(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def half_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


PHASE = []
for k in range(N):
    angle = math.pi * (k if k < N // 2 else k - N) / N
    PHASE.append((clamp(half_away(32768 * math.cos(angle)), 16), clamp(half_away(32768 * math.sin(angle)), 16)))

FORWARD = FftModel(False, strict=True)
INVERSE = FftModel(True, strict=True)
CODE_FRAME = [(value, 0) for value in CODE_SAMPLES]
CODE_BINS = [None] * N
for position, value in enumerate(FORWARD.run(CODE_FRAME)):
    CODE_BINS[bitrev(position)] = value


SPECTRA = {}


def block_spectrum(source, b):
    """Bit-exact forward FFT of block b of a buffer half, kept for the other rows."""
    key = (id(source), b)
    if key not in SPECTRA:
        frame = [(128 * int(source[0][b * N + m]), 128 * int(source[1][b * N + m])) for m in range(N)]
        SPECTRA[key] = (source, FORWARD.run(frame))
    return SPECTRA[key][1]


def excised_bins(source, blocks):
    """Bins excised in each block of a row (natural order), from the bit-exact spectra, which
    the floating-point model takes too so that a power near the threshold cannot split them."""
    masks = []
    loud_before = np.zeros(N, dtype=bool)
    for b in range(blocks):
        energy = sum(int(source[0][b * N + m]) ** 2 + int(source[1][b * N + m]) ** 2 for m in range(N))
        limit = min(energy >> EXCISION_SHIFT, EXCISION_CAP)
        power = np.zeros(N, dtype=np.int64)
        for position, (xr, xi) in enumerate(block_spectrum(source, b)):
            power[bitrev(position)] = xr * xr + xi * xi
        loud = power > limit >> 1
        masks.append((power > limit) | (loud & loud_before))
        loud_before = loud
    return masks


def exact_row(source, blocks, shift):
    acc = [0] * CELLS
    masks = excised_bins(source, blocks)
    for b in range(blocks):
        products = []
        phased = []
        for position, (xr, xi) in enumerate(block_spectrum(source, b)):
            k = bitrev(position)
            if masks[b][k]:
                xr, xi = 0, 0
            cr, ci = CODE_BINS[(k - shift) % N]
            pr = round_shift(xr * cr + xi * ci, 6)
            pi = round_shift(xi * cr - xr * ci, 6)
            hc, hs = PHASE[k]
            products.append((pr, pi))
            phased.append((clamp(round_shift(pr * hc - pi * hs, 15), 16), clamp(round_shift(pr * hs + pi * hc, 15), 16)))
        for n, (even, odd) in enumerate(zip(INVERSE.run(products), INVERSE.run(phased))):
            for cell, (re, im) in ((2 * n, even), (2 * n + 1, odd)):
                acc[cell] = min(acc[cell] + re * re + im * im, (1 << 32) - 1) if b else re * re + im * im
    return acc


def exact_record(plain, turned, blocks, spec, slot, clipped):
    use = max(1, min(spec["nc"], blocks))
    entries = []
    for r in range(2 * spec["half_rows"] + 1):
        d = spec["centre"] + r - spec["half_rows"]
        acc = exact_row(turned if d & 1 else plain, use, d >> 1)
        total = sum(acc)
        maxima = [c for c in range(CELLS) if acc[c] > acc[c - 1] and acc[c] >= acc[(c + 1) % CELLS]]
        for cell in sorted(maxima, key=lambda c: (-acc[c], c))[:4]:
            if acc[cell] << 19 > spec["alpha"] * total:
                entries = merge(entries, dict(cell=cell, d=d, power=acc[cell], row_sum=total))
    words = [0] * 8
    for e in range(4):
        if e < len(entries):
            entry = entries[e]
            words[2 * e] = entry["power"] | entry["cell"] << 32 | 1 << 47 | (entry["d"] & 0xFFFF) << 48
            words[2 * e + 1] = entry["row_sum"]
        words[2 * e + 1] |= slot << 43 | len(entries) << 48 | min(clipped, 8191) << 51
    return words


def gen(name, folder):
    spec = CASES[name]
    rng = np.random.default_rng(spec["seed"])
    base = spec.get("base", 0x40_0000_1000)
    cfg = dict(half_rows=spec["half_rows"], centre=spec["centre"], nc=spec["nc"])
    lines = [f"cfg {spec['half_rows']} {spec['centre']} {spec['nc']} {spec['alpha']} {base:x} {len(spec['slots'])}"]
    # Records sit at the base with its low six bits cleared
    expect = dict(base=base & ~0x3F, error_burst=spec.get("error_burst", -1), slots=[])
    if name == "budget":
        expect["budget"] = sum(max(1, min(spec["nc"], blocks)) for _, blocks, _ in spec["slots"]) * \
            (2 * spec["half_rows"] + 1) * N
    for position, (slot, blocks, signals) in enumerate(spec["slots"]):
        plain, turned = make_slot(rng, blocks, signals, spec["noise"])
        clipped = CLIPPED[position % len(CLIPPED)]
        lines.append(f"slot {slot} {blocks} {clipped}")
        for m in range(blocks * N):
            lines.append(f"{plain[0][m]} {plain[1][m]} {turned[0][m]} {turned[1][m]}")
        rows = search_slot(plain, turned, blocks, cfg)
        entries, margins = expected_slot(rows, spec["alpha"])
        truth = [dict(cell=int(round(2 * delay)) % CELLS, d=int(round(doppler / 500.0)))
                 for delay, doppler, _ in signals]
        # A signal merged into a stronger one is not in the record
        listed = spec["lists"][position] if "lists" in spec else None
        if listed is not None:
            truth = [t for t in truth if (t["cell"], t["d"]) in listed]
        exact = None if name == "budget" else exact_record(plain, turned, blocks, spec, slot, clipped)
        expect["slots"].append(dict(slot=slot, clipped=clipped, blocks=max(1, min(spec["nc"], blocks)),
                                    entries=entries, truth=truth, exact=exact, listed=listed,
                                    ambiguous=any(abs(m - 1) < CFAR_TOL for m in margins)))
    with open(f"{folder}/{name}.case", "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    with open(f"{folder}/{name}.json", "w", encoding="ascii") as out:
        json.dump(expect, out, indent=1)


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def check(name, folder):
    with open(f"{folder}/{name}.json", encoding="ascii") as src:
        expect = json.load(src)
    words = {}
    status = {}
    with open(f"{folder}/{name}.dump", encoding="ascii") as src:
        for line in src:
            parts = line.split()
            if parts[0] == "end":
                status = dict(p.split("=") for p in parts[1:])
            elif parts[0] == "word":
                words[int(parts[1], 16)] = int(parts[2], 16)
    failures = []
    base = expect["base"]
    error_case = expect["error_burst"] >= 0
    if not status:
        failures.append("no end line in the dump")
    elif error_case:
        if status["done"] != "0" or status["error"] != "1":
            failures.append(f"error case ended with done={status['done']} error={status['error']}")
    elif status["done"] != "1" or status["error"] != "0":
        failures.append(f"search ended with done={status['done']} error={status['error']}")

    written = sorted({(a - base) // 64 for a in words})
    record_slots = [s["slot"] for s in expect["slots"]]
    if error_case:
        # Records up to and including the failing burst are written, none after
        allowed = record_slots[:expect["error_burst"] + 1]
        if any(s not in allowed for s in written):
            failures.append(f"records written after the error: {written}")
        if int(status.get("bursts", -1)) != expect["error_burst"] + 1:
            failures.append(f"{status.get('bursts')} bursts, expected {expect['error_burst'] + 1}")
        checked = [s for s in expect["slots"] if s["slot"] in written]
    else:
        if written != sorted(record_slots):
            failures.append(f"records at slots {written}, expected {sorted(record_slots)}")
        checked = expect["slots"]
    if any((a - base) % 8 or not 0 <= a - base < SLOTS * 64 for a in words):
        failures.append("a word written outside the table")

    for slot in checked:
        s = slot["slot"]
        record = [words.get(base + 64 * s + 8 * w) for w in range(8)]
        if None in record:
            failures.append(f"slot {s}: record incomplete")
            continue
        if slot["exact"] is not None:
            for w in range(8):
                if record[w] != slot["exact"][w]:
                    failures.append(f"slot {s} word {w}: {record[w]:016x}, bit-exact model {slot['exact'][w]:016x}")
        count = field(record[1], 50, 48)
        got = []
        for e in range(4):
            even, odd = record[2 * e], record[2 * e + 1]
            if field(odd, 46, 43) != s or field(odd, 50, 48) != count:
                failures.append(f"slot {s} entry {e}: slot or count field wrong")
            if field(odd, 63, 51) != min(slot["clipped"], 8191):
                failures.append(f"slot {s} entry {e}: clipped field {field(odd, 63, 51)}, "
                                f"handed over {slot['clipped']}")
            if field(odd, 47, 47):
                failures.append(f"slot {s} entry {e}: reserved bit set in word {2 * e + 1}")
            if even & (0x7 << 44 | 0xF << 43 & (1 << 43)):
                failures.append(f"slot {s} entry {e}: reserved bits set in word {2 * e}")
            valid = field(even, 47, 47)
            if valid != (e < count):
                failures.append(f"slot {s} entry {e}: valid bit {valid} with count {count}")
            if e >= count:
                if even != 0 or field(odd, 42, 0) != 0:
                    failures.append(f"slot {s} entry {e}: invalid entry not cleared")
                continue
            got.append(dict(power=field(even, 31, 0), cell=field(even, 42, 32),
                            d=signed(field(even, 63, 48), 16), row_sum=field(odd, 42, 0)))
        if any(got[i]["power"] < got[i + 1]["power"] for i in range(len(got) - 1)):
            failures.append(f"slot {s}: entries not in power order")
        want = slot["entries"]
        if not slot["ambiguous"] and count != len(want):
            failures.append(f"slot {s}: count {count}, model {len(want)}")
        for w in want:
            if w["power"] < 0.2 * want[0]["power"] and slot["ambiguous"]:
                continue
            match = [g for g in got if g["cell"] == w["cell"] and g["d"] == w["d"]]
            # A full list cuts between entries of nearly equal power, which the floating-point
            # model cannot order; the bit-exact model above still judges every word
            at_cut = len(got) == 4 and got and abs(w["power"] - got[-1]["power"]) <= POWER_TOL * w["power"]
            if not match and at_cut and slot["exact"] is not None:
                print(f"slot {s}: model entry cell {w['cell']} row {w['d']} ties the last entry, not judged")
                continue
            if not match:
                failures.append(f"slot {s}: model entry cell {w['cell']} row {w['d']} missing, got "
                                f"{[(g['cell'], g['d']) for g in got]}")
                continue
            g = match[0]
            if abs(g["power"] - w["power"]) > power_slack(w["power"], slot["blocks"]):
                failures.append(f"slot {s}: cell {w['cell']} power {g['power']}, model {w['power']:.0f}")
            if abs(g["row_sum"] - w["row_sum"]) > POWER_TOL * w["row_sum"]:
                failures.append(f"slot {s}: cell {w['cell']} row sum {g['row_sum']}, model {w['row_sum']:.0f}")
        if slot.get("listed") is not None and [[g["cell"], g["d"]] for g in got] != slot["listed"]:
            failures.append(f"slot {s}: entries {[(g['cell'], g['d']) for g in got]}, "
                            f"by the merge procedure {[tuple(e) for e in slot['listed']]}")
        for t in slot["truth"]:
            hits = [g for g in got if min((g["cell"] - t["cell"]) % CELLS, (t["cell"] - g["cell"]) % CELLS) <= 1
                    and abs(g["d"] - t["d"]) <= 1]
            if slot["entries"] and not hits and not error_case and name != "cfar_fail":
                failures.append(f"slot {s}: signal at cell {t['cell']} row {t['d']} not found")
        print(f"slot {s}: count {count}, entries {[(g['cell'], g['d'], g['power']) for g in got]}")
    print(f"{name}: {status.get('cycles')} cycles")
    if "budget" in expect and status:
        cycles = int(status["cycles"])
        print(f"search time {cycles / 333e3:.3f} ms at 333 MHz, blocks alone {expect['budget'] / 333e3:.3f} ms")
        if cycles > BUDGET_CYCLES:
            failures.append(f"search took {cycles} cycles, budget {BUDGET_CYCLES}")
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print(f"PASS {name}")
    return 1 if failures else 0


def main():
    command, name, folder = sys.argv[1:4]
    if command == "gen":
        gen(name, folder)
        return 0
    return check(name, folder)


if __name__ == "__main__":
    sys.exit(main())
