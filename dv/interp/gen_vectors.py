import argparse
import pathlib

import numpy as np

from agmodel import constants as C
from agmodel.interp import ONE, Interpolator

CORR_MIN = -(1 << 15)
CORR_MAX = (1 << 15) - 1
STEP_LIMIT = 2 * ONE


class Case:
    """Per-cycle inputs of one test. The model runs once over all of them."""

    def __init__(self, rng):
        self.rng = rng
        self.rst_n = []
        self.enable = []
        self.adc = []
        self.step = []
        self.corr = []
        self.nco_max = C.NCO_MAX_RESET
        self.limit = []
        self.stops = []

    def __len__(self):
        return len(self.enable)

    def cycles(self, count, enable=False, rst_n=True):
        """Idle or reset cycles. Step, correction and data are random
        because the unit must ignore them."""
        for _ in range(count):
            self.rst_n.append(rst_n)
            self.enable.append(enable)
            self.adc.append(int(self.rng.integers(0, 1 << C.WORD_W)))
            self.step.append(int(self.rng.integers(0, 1 << 16)))
            self.corr.append(int(self.rng.integers(CORR_MIN, CORR_MAX + 1)))
            self.limit.append(self.nco_max)

    def samples(self, count):
        """ADC samples of one run: full-scale noise, a square wave at the
        rails (the largest overshoot) or a noisy band-limited wave."""
        style = self.rng.random()
        if style < 0.35:
            return self.rng.integers(-64, 64, size=count)
        if style < 0.45:
            run = int(self.rng.integers(1, 5))
            return np.where((np.arange(count) // run) % 2 == 1, 63, -64)
        t = np.arange(count)
        wave = np.zeros(count)
        for _ in range(3):
            period = self.rng.uniform(3.0, 40.0)
            phase = self.rng.uniform(0.0, 2 * np.pi)
            wave += self.rng.uniform(10, 40) * np.sin(2 * np.pi * t / period + phase)
        wave += self.rng.normal(0.0, 4.0, size=count)
        return np.clip(np.rint(wave), -64, 63).astype(np.int64)

    def run(self, step, corr, stop="disable", off=2):
        """One run with per-word step and correction. Word c takes its NCO
        step with the inputs of the run's cycle c + 1, so the arrays are
        placed one cycle into the run. stop is 'disable', 'reset',
        'reset_enabled' (regs_enable stays high through the reset) or
        'reset_through' (regs_enable stays high through the reset and after
        it, so the next run starts in the first cycle after the reset)."""
        nword = len(step)
        ncycle = nword + 1
        words = self.samples(4 * ncycle).reshape(ncycle, 4)
        for offset in range(ncycle):
            self.rst_n.append(True)
            self.enable.append(True)
            self.adc.append(sum((int(words[offset][j]) & 0x7F) << (7 * j) for j in range(4)))
            if offset == 0:
                self.step.append(int(self.rng.integers(0, 1 << 16)))
                self.corr.append(int(self.rng.integers(CORR_MIN, CORR_MAX + 1)))
            else:
                self.step.append(int(step[offset - 1]))
                self.corr.append(int(corr[offset - 1]))
            self.limit.append(self.nco_max)
        # Cycle whose regrouper fill the stop discards
        self.stops.append(len(self) if stop == "disable" else len(self) - 1)
        if stop == "disable":
            self.cycles(off)
        elif stop == "reset":
            self.cycles(off, rst_n=False)
            self.cycles(1)
        elif stop == "reset_enabled":
            self.cycles(off, enable=True, rst_n=False)
            self.cycles(1)
        else:
            self.cycles(off, enable=True, rst_n=False)

    def build(self):
        inputs = (
            np.array(self.adc, dtype=np.int64),
            np.array(self.step, dtype=np.int64),
            np.array(self.corr, dtype=np.int64),
            np.array(self.limit, dtype=np.int64),
            np.array(self.enable, dtype=bool),
            np.array(self.rst_n, dtype=bool),
        )
        out = Interpolator().run(*inputs)
        return inputs, out

    def write(self, folder, name):
        inputs, out = self.build()
        adc, step, corr, limit, enable, rst_n = inputs
        folder.mkdir(parents=True, exist_ok=True)
        lines = [
            f"{int(rst_n[n])} {int(enable[n])} {adc[n]:07x} {step[n]:04x} "
            f"{corr[n] & 0xFFFF:04x} {limit[n]:04x}"
            for n in range(len(self))
        ]
        (folder / f"{name}.stim").write_text("\n".join(lines) + "\n")
        expect = [f"{out['valid'][n]} {out['word'][n]:07x}" for n in range(len(self))]
        (folder / f"{name}.exp").write_text("\n".join(expect) + "\n")

        # Coverage of the stimulus, from the model
        held_at_stop = [int(out["held"][cycle]) for cycle in self.stops]
        counts = np.bincount(out["count"], minlength=5)[1:]
        return {
            "cycles": len(self),
            "words": int(out["valid"].sum()),
            "samples per clock 1..4": counts.tolist(),
            "held at stops 0..3": np.bincount(held_at_stop, minlength=4).tolist(),
        }


def random_corr(rng, count):
    """Small corrections, zeros and corrections far outside the clamp."""
    kind = rng.random(count)
    corr = rng.integers(-2500, 2501, size=count)
    corr[kind < 0.2] = 0
    wide = kind > 0.8
    corr[wide] = rng.integers(CORR_MIN, CORR_MAX + 1, size=int(wide.sum()))
    return corr


def sweep(case, rng):
    for nco_max in (C.NCO_MAX_RESET, 0x4000, 0xFFFF, int(rng.integers(0x4000, 0x10000)), 0x2000):
        case.nco_max = nco_max
        case.cycles(2)
        nword = 3000
        ramp = np.linspace(ONE, STEP_LIMIT, nword).astype(np.int64)
        case.run(ramp, random_corr(rng, nword))
        walk = np.clip(
            int(rng.integers(ONE, STEP_LIMIT + 1)) + np.cumsum(rng.integers(-40, 41, size=nword)),
            ONE,
            STEP_LIMIT,
        )
        case.run(walk, random_corr(rng, nword), off=int(rng.integers(1, 4)))
        for step in (ONE, STEP_LIMIT, int(rng.integers(ONE, STEP_LIMIT + 1))):
            case.run(np.full(800, step), random_corr(rng, 800))
    case.nco_max = C.NCO_MAX_RESET
    nword = 4000
    case.run(rng.integers(ONE, STEP_LIMIT + 1, size=nword), random_corr(rng, nword))

    # The sum of step and correction is exact over the full input ranges
    for nco_max in (C.NCO_MAX_RESET, 0xFFFF):
        case.nco_max = nco_max
        step = rng.integers(0, 1 << 16, size=nword)
        corr = rng.integers(CORR_MIN, CORR_MAX + 1, size=nword)
        case.run(step, corr)
        edges = rng.choice([0, 0xFFFF, 0x8000, 0x7FFF], size=(2, nword))
        case.run(edges[0], np.where(edges[1] >= 0x8000, edges[1] - 0x10000, edges[1]))


def boundary(case, rng):
    """Step 1.25 with the correction switched to an extreme at each clock of
    the five-clock pattern, for 1 to 13 clocks, and back. Every switch gets
    a run of its own, so it meets the pattern's own regrouper fill."""
    case.nco_max = C.NCO_MAX_RESET
    case.cycles(2)
    for extreme in (CORR_MIN, CORR_MAX):
        for length in (1, 2, 3, 4, 5, 8, 13):
            for lead in range(10, 15):
                step = [0x5000] * (lead + length + 12)
                corr = [0] * lead + [extreme] * length + [0] * 12
                case.run(step, corr, off=1)
    for lead in range(5):
        case.run([0x5000] * (lead + 20), [0] * lead + [CORR_MIN] * 4 + [0] * 16, off=1)


def dense(case, rng):
    """Four samples on every clock for long stretches."""
    case.nco_max = C.NCO_MAX_RESET
    case.cycles(3)
    case.run(np.full(20000, ONE), np.full(20000, CORR_MIN))
    case.run(np.full(3000, ONE), np.zeros(3000, dtype=np.int64))
    step = rng.integers(ONE, STEP_LIMIT + 1, size=5000)
    case.run(step, np.full(5000, CORR_MIN), stop="reset")
    case.run(np.full(3000, ONE), np.full(3000, CORR_MIN), off=1)


def sparse(case, rng):
    """The upper clamp with the most positive correction."""
    for nco_max in (C.NCO_MAX_RESET, 0x8000, 0xFFFF, 0xC000, int(rng.integers(0x4000, 0x10000))):
        case.nco_max = nco_max
        case.cycles(2)
        step = rng.integers(ONE, STEP_LIMIT + 1, size=4000)
        case.run(step, np.full(4000, CORR_MAX))
        case.run(np.full(1000, STEP_LIMIT), np.full(1000, CORR_MAX), stop="reset")


def stops(case, rng, kind):
    """Runs cut at every phase of the step 1.25 pattern, so the stop meets
    every fill of the regrouper, then at random points with random steps."""
    case.nco_max = C.NCO_MAX_RESET
    case.cycles(2)
    reset_kinds = ("reset", "reset_enabled", "reset_through")
    for length in range(1, 12):
        chosen = kind if kind == "disable" else reset_kinds[length % 3]
        case.run([0x5000] * length, [0] * length, stop=chosen, off=1 + (length // 3) % 3)
    for length in range(40, 50):
        chosen = kind if kind == "disable" else reset_kinds[length % 3]
        case.run([0x5000] * length, [0] * length, stop=chosen, off=1 + (length // 3) % 3)
    for _ in range(60):
        length = int(rng.integers(1, 400))
        chosen = kind if kind == "disable" else reset_kinds[int(rng.integers(0, 3))]
        step = rng.integers(ONE, STEP_LIMIT + 1, size=length)
        case.run(step, random_corr(rng, length), stop=chosen, off=int(rng.integers(1, 4)))
    case.run(rng.integers(ONE, STEP_LIMIT + 1, size=500), random_corr(rng, 500))


def mixed(case, rng):
    """Random runs, stops, clamps and step patterns."""
    limits = (C.NCO_MAX_RESET, 0x4000, 0x8000, 0xFFFF, 0x3000)
    kinds = ("disable", "reset", "reset_enabled", "reset_through")
    for _ in range(150):
        case.nco_max = int(limits[int(rng.integers(0, len(limits)))])
        if rng.random() < 0.3:
            case.nco_max = int(rng.integers(0x4000, 0x10000))
        nword = int(rng.integers(1, 1500))
        pattern = rng.integers(0, 4)
        if pattern == 0:
            step = np.full(nword, int(rng.integers(ONE, STEP_LIMIT + 1)))
        elif pattern == 1:
            ends = rng.integers(ONE, STEP_LIMIT + 1, size=2)
            step = np.linspace(ends[0], ends[1], nword)
        elif pattern == 2:
            step = rng.integers(ONE, STEP_LIMIT + 1, size=nword)
        else:
            step = rng.integers(0, 1 << 16, size=nword)
        stop = kinds[int(rng.integers(0, len(kinds)))]
        off = int(rng.integers(1, 4))
        case.run(step.astype(np.int64), random_corr(rng, nword), stop=stop, off=off)
        if rng.random() < 0.3:
            case.cycles(int(rng.integers(1, 6)))


def build(name):
    rng = np.random.default_rng(sum(map(ord, name)))
    case = Case(rng)
    case.cycles(3, rst_n=False)
    case.cycles(3)
    if name == "sweep":
        sweep(case, rng)
    elif name == "boundary":
        boundary(case, rng)
    elif name == "dense":
        dense(case, rng)
    elif name == "sparse":
        sparse(case, rng)
    elif name == "disable":
        stops(case, rng, "disable")
    elif name == "reset":
        stops(case, rng, "reset")
    elif name == "mixed":
        mixed(case, rng)
    else:
        raise ValueError(name)
    case.cycles(8)
    return case


CASES = ("sweep", "boundary", "dense", "sparse", "disable", "reset", "mixed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("cases", nargs="*", default=CASES)
    args = parser.parse_args()
    folder = pathlib.Path(args.out)
    for name in args.cases:
        summary = build(name).write(folder, name)
        print(f"{name}: " + ", ".join(f"{key} {value}" for key, value in summary.items()))


if __name__ == "__main__":
    main()
