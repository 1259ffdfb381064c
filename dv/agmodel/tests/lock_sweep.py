"""Lock sweep of the bit-exact model from random start points (make lock-sweep).

Prints, per set, the runs that lock late (both flags settle after bit 8,000
or never) and the runs that slip a channel bit at a sampling instant while
the reported phase lock is set, then a summary line per set. The sets that
end in -frac start the channel at any point of its frame, to the
femtosecond, at one rate, and mix plain runs, runs with the first sync
after the enable wiped out (4 in 12) and runs with the extreme asymmetry
of either sign (3 in 12); their summary splits by kind.
"""

import os
import sys
from multiprocessing import Pool

import numpy as np

import test_model_lock_cases as L
from agmodel import channel as ch

RUN_BITS = 16000
RATES = {"S": (800, 1200, 1600), "A": (800, 1200, 1550)}
SETS = {  # name: (variant, runs, first channel seed, wiped, extreme asymmetry)
    "S-random": ("S", 300, 111000, False, False),
    "S-wiped": ("S", 150, 127000, True, False),
    "S-asym": ("S", 90, 132000, False, True),
    "A-random": ("A", 150, 111000, False, False),
    "A-wiped": ("A", 150, 127000, True, False),
    "A-asym": ("A", 90, 132000, False, True),
}
FRAC_SETS = {  # name: (variant, rate in Mbit/s, runs, draw seed)
    "S-800-frac": ("S", 800, 3000, 2),
    "A-1550-frac": ("A", 1550, 3000, 2),
}


def wipe_first_sync(case, variant):
    """Blank the first sync after the enable, from the channel position of the enable edge."""
    rate = case["rate"]
    period = ch.bit_period_fs(rate * 1_000_000, case["ppm"])
    if variant == "A":
        edge_fs = L.CORE_PERIOD_FS
    else:
        edge_fs = 4 * ch.bit_period_fs(rate * 1_000_000, 0)
    enable_bit = case["start_bit"] + case["enable"] * edge_fs / period
    first_sync = (int(enable_bit) // L.FRAME_BITS + 1) * L.FRAME_BITS
    case["defects"] = [ch.blank_burst(first_sync - 6, 30)]


def plan_frac(name):
    variant, rate, runs, draw_seed = FRAC_SETS[name]
    draw = np.random.default_rng(draw_seed)
    cases = []
    for index in range(runs):
        ppm = -40000 if draw.integers(0, 2) == 0 else 40000
        start = float(draw.uniform(0, L.FRAME_BITS))
        enable = int(draw.integers(25, 51))
        kind = int(draw.integers(0, 12))
        seed = draw_seed * 1000 + index
        case = {"name": "%s-%d" % (name, seed), "rate": rate, "seed": seed, "ppm": ppm,
                "start_bit": start, "enable": enable, "deadline": L.LOCK_BITS, "bits": RUN_BITS,
                "defects": [], "kind": "wiped" if kind < 4 else "asym" if kind < 7 else "plain"}
        if case["kind"] == "asym":
            sign = 1.0 if draw.integers(0, 2) else -1.0
            case["mark_asymmetry"], case["amplitude_asymmetry"] = sign * L.EXTREME[0], sign * L.EXTREME[1]
        if variant == "A" and rate == 1550 and ppm > 0:
            case["testbench_nco"] = True
        if case["kind"] == "wiped":
            wipe_first_sync(case, variant)
        cases.append((variant, case))
    return cases


def plan(name):
    variant, runs, first_seed, wiped, asym = SETS[name]
    draw = np.random.default_rng(first_seed)
    cases = []
    for index in range(runs):
        rate = RATES[variant][index % 3]
        ppm = -40000 if (index // 3) % 2 == 0 else 40000
        start = int(draw.integers(0, L.FRAME_BITS))
        enable = int(draw.integers(25, 51))
        case = {"name": "%s-%d" % (name, first_seed + index), "rate": rate, "seed": first_seed + index,
                "ppm": ppm, "start_bit": start, "enable": enable, "deadline": L.LOCK_BITS,
                "bits": RUN_BITS, "defects": []}
        if asym:
            case["mark_asymmetry"], case["amplitude_asymmetry"] = L.EXTREME
        if variant == "A" and rate == 1550 and ppm > 0:
            case["testbench_nco"] = True
        if wiped:
            wipe_first_sync(case, variant)
        cases.append((variant, case))
    return cases


def run(job):
    variant, case = job
    if variant == "S":
        lock, position = L.lock_trace_s(case)
    else:
        lock, position = L.lock_trace_a(case)
    lock = np.asarray(lock)
    # Channel bits count from the channel's own bit 0, which a fractional start moves
    position = position + (case["start_bit"] - np.floor(case["start_bit"]))
    settled = L._settled(lock, position[::4])
    bits = np.floor(position).astype(np.int64)
    step = np.diff(bits) != 1
    under = np.repeat(lock, 4)[1 : len(bits)].astype(bool)
    count = min(len(step), len(under))
    slips = int(np.count_nonzero(step[:count] & under[:count]))
    return case, settled, slips


def main():
    names = sys.argv[1:] or list(SETS)
    unknown = [name for name in names if name not in SETS and name not in FRAC_SETS]
    if unknown:
        sys.exit("unknown set: %s" % " ".join(unknown))
    jobs = int(os.environ.get("JOBS", "2"))
    failed = False
    with Pool(jobs) as pool:
        for name in names:
            late = slipping = never = 0
            kinds = {}
            results = pool.map(run, plan(name) if name in SETS else plan_frac(name))
            for case, settled, slips in results:
                where = "%s %s %d Mbit/s %+d ppm start bit %r enable edge %d" % (
                    case["name"], case.get("kind", ""), case["rate"], case["ppm"], case["start_bit"],
                    case["enable"])
                tally = kinds.setdefault(case.get("kind"), [0, 0, 0])
                tally[0] += 1
                if settled is None:
                    never += 1
                if settled is None or settled > L.LOCK_BITS:
                    late += 1
                    tally[1] += 1
                    print("LATE %s: both flags settle at %s" % (where, settled))
                if slips:
                    slipping += 1
                    tally[2] += 1
                    print("SLIP %s: %d slips under the reported phase lock" % (where, slips))
            print("SET %s: %d runs, %d late (%d never locked), %d slipping" % (
                name, len(results), late, never, slipping))
            if name in FRAC_SETS:
                for kind, (runs, kind_late, kind_slipping) in sorted(kinds.items()):
                    print("KIND %s %s: %d runs, %d late, %d slipping" % (
                        name, kind, runs, kind_late, kind_slipping))
            failed |= bool(slipping)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
