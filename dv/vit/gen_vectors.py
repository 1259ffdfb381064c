"""Stimulus and expected bundles for the ag_vit unit testbench."""

import argparse
import pathlib

import numpy as np

from agmodel import constants as C
from agmodel.detector import Detector

# Bundle m leaves a fixed number of cycles after word m + 12 is presented,
# which with a word on every cycle adds up to LAT_VIT.
OUTPUT_DELAY = 12
EXIT_CYCLES = C.LAT_VIT - OUTPUT_DELAY
IDLE_TAIL = 12  # idle cycles after a run so that every bundle leaves


def rll_bits(rng, count, shortest=2, longest=8):
    runs = rng.integers(shortest, longest + 1, size=count // shortest + 2)
    value = np.arange(runs.size) % 2
    return np.repeat(value, runs)[:count].astype(np.int64)


def channel(rng, nwords, levels, noise):
    """Samples of RLL data through the level table plus white noise."""
    bits = rll_bits(rng, 4 * nwords + 4)
    pattern = bits[4:] + 2 * bits[3:-1] + 4 * bits[2:-2] + 8 * bits[1:-3] + 16 * bits[:-4]
    index = np.array([C.LEVEL_INDEX[int(p)] for p in pattern], dtype=np.int64)
    levels = np.asarray(levels, dtype=np.int64)
    if levels.ndim == 1:
        clean = levels[index]
    else:
        clean = levels[np.repeat(np.arange(nwords), 4), index]
    y = clean + np.rint(rng.normal(0.0, noise, size=clean.size)).astype(np.int64)
    return np.clip(y, -128, 127).reshape(nwords, 4)


def level_walk(rng, nwords, start, step):
    """Levels that drift by a random walk, one set per word."""
    drift = np.cumsum(rng.integers(-step, step + 1, size=(nwords, C.NLEVEL)), axis=0)
    return np.clip(np.asarray(start)[None, :] + drift, -128, 127)


def gaps(rng, nwords, share):
    """Cycle pattern with nwords valid cycles, valid with probability share."""
    if share >= 1.0:
        return np.ones(nwords, dtype=bool)
    pattern = []
    while sum(pattern) < nwords:
        pattern.append(bool(rng.random() < share))
    return np.array(pattern, dtype=bool)


class Case:
    """Cycle-accurate stimulus of one test with its expected bundles."""

    def __init__(self):
        self.lines = []
        self.expect = []
        self.repairs = 0
        self.rng_fill = np.random.default_rng(99)

    def cycle(self, reset=False, enable=False, valid=False, y=None, levels=None, flags=(0, 0)):
        if y is None:
            y = self.rng_fill.integers(-128, 128, size=4)
        if levels is None:
            levels = self.rng_fill.integers(-128, 128, size=C.NLEVEL)
        word = 0
        for lane in range(4):
            word |= (int(y[lane]) & 0xFF) << (8 * lane)
        level_bus = 0
        for index in range(C.NLEVEL):
            level_bus |= (int(levels[index]) & 0xFF) << (8 * index)
        self.lines.append(
            f"{0 if reset else 1} {int(enable)} {int(valid)} {word:08x} {level_bus:032x} "
            f"{flags[0]} {flags[1]}"
        )

    def idle(self, count, enable=False, reset=False):
        for _ in range(count):
            self.cycle(reset=reset, enable=enable)

    def run(self, y, levels, valid, stop="tail"):
        """One run. stop is 'tail' (idle until every bundle left),
        'disable' (enable drops right after the last word) or 'reset'."""
        rng = np.random.default_rng(len(self.lines))
        nwords = y.shape[0]
        levels = np.asarray(levels)
        per_word = levels if levels.ndim == 2 else np.broadcast_to(levels, (nwords, C.NLEVEL))
        defect = rng.integers(0, 2, size=nwords)
        marker = (rng.random(nwords) < 0.05).astype(np.int64)
        word_cycle = []
        word = 0
        for is_valid in valid:
            if is_valid:
                word_cycle.append(len(self.lines))
                self.cycle(
                    enable=True,
                    valid=True,
                    y=y[word],
                    levels=per_word[word],
                    flags=(defect[word], marker[word]),
                )
                word += 1
            else:
                self.cycle(enable=True)
        if stop == "tail":
            self.idle(IDLE_TAIL, enable=True)
            last_seen = len(self.lines) - 1
            self.idle(2)
        elif stop == "disable":
            last_seen = len(self.lines)
            self.idle(2)
        else:
            last_seen = len(self.lines) - 1
            self.idle(2, reset=True)
            self.idle(2)

        model = Detector()
        out = model.run(y, per_word, defect=defect, marker=marker)
        for row, m in enumerate(out["word"]):
            exit_cycle = word_cycle[m + OUTPUT_DELAY] + EXIT_CYCLES
            if exit_cycle > last_seen:
                break
            bits = sum(int(out["bits"][row][j]) << j for j in range(4))
            self.expect.append(
                f"{exit_cycle} {bits:x} {int(out['repair'][row])} "
                f"{int(out['defect'][row])} {int(out['marker'][row])}"
            )
            self.repairs += int(out["repair"][row])
        assert out["flips_elsewhere"] == 0

    def write(self, folder, name):
        folder.mkdir(parents=True, exist_ok=True)
        (folder / f"{name}.stim").write_text("\n".join(self.lines) + "\n")
        (folder / f"{name}.exp").write_text("\n".join(self.expect) + "\n")
        return len(self.expect), self.repairs


def build(name):
    rng = np.random.default_rng(sum(map(ord, name)))
    ideal = np.array(C.LEVEL_RESET, dtype=np.int64)
    case = Case()
    case.idle(3, reset=True)
    case.idle(3)

    if name == "clean":
        y = channel(rng, 2000, ideal, 0.0)
        case.run(y, ideal, gaps(rng, 2000, 1.0))
    elif name == "noisy":
        for noise in (6.0, 12.8, 20.0):
            y = channel(rng, 3000, ideal, noise)
            case.run(y, ideal, gaps(rng, 3000, 1.0))
    elif name == "random":
        levels = rng.integers(-128, 128, size=C.NLEVEL)
        y = rng.integers(-128, 128, size=(3000, 4))
        case.run(y, levels, gaps(rng, 3000, 0.7))
        y = rng.integers(-128, 128, size=(3000, 4))
        case.run(y, level_walk(rng, 3000, levels, 6), gaps(rng, 3000, 0.5))
    elif name == "extreme":
        wide = np.clip(ideal * 2, -128, 127)
        y = channel(rng, 3000, wide, 25.0)
        case.run(y, wide, gaps(rng, 3000, 0.9))
        flat = np.full(C.NLEVEL, -128)
        flat[8:] = 127
        y = rng.integers(-128, 128, size=(2000, 4))
        case.run(y, flat, gaps(rng, 2000, 0.97))
        equal = np.zeros(C.NLEVEL, dtype=np.int64)
        y = channel(rng, 1000, ideal, 10.0)
        case.run(y, equal, gaps(rng, 1000, 0.8))
    elif name == "asymmetric":
        skew = ideal + np.where(ideal > 0, 24, -4)
        skew = np.clip(skew, -128, 127)
        y = channel(rng, 3000, skew, 12.8)
        case.run(y, ideal, gaps(rng, 3000, 0.75))
        walk = level_walk(rng, 3000, skew, 2)
        y = channel(rng, 3000, walk, 12.8)
        case.run(y, walk, gaps(rng, 3000, 0.95))
    elif name == "junction":
        # Random levels and small samples keep several survivors apart, so
        # the best state often changes and the guard has to repair.
        for _ in range(8):
            levels = rng.integers(-128, 128, size=C.NLEVEL)
            y = rng.integers(-20, 20, size=(1500, 4))
            case.run(y, levels, gaps(rng, 1500, 0.85))
    elif name == "ties":
        # Zero samples make the all-zero path and the four phases of the
        # periodic 0011 path tie for best with different survivors, so the
        # tie rule of the best-state search decides the output. Every other
        # level sits far away.
        split = np.full(C.NLEVEL, 127)
        for pattern, level in ((0, -40), (6, 40), (12, -40), (19, 40), (25, -40)):
            split[C.LEVEL_INDEX[pattern]] = level
        y = np.zeros((300, 4), dtype=np.int64)
        case.run(y, split, gaps(rng, 300, 0.9))
        # The same between the all-zero and all-one paths.
        rails = np.full(C.NLEVEL, 127)
        rails[0] = -40
        rails[C.NLEVEL - 1] = 40
        case.run(y, rails, gaps(rng, 300, 0.9))
        y = np.concatenate([channel(rng, 200, ideal, 8.0), np.zeros((200, 4), dtype=np.int64)])
        levels = np.concatenate([np.tile(ideal, (200, 1)), np.tile(split, (200, 1))])
        case.run(y, levels, gaps(rng, 400, 1.0))
    elif name == "wrap":
        y = channel(rng, 40000, ideal, 16.0)
        case.run(y, ideal, gaps(rng, 40000, 1.0))
    elif name == "restart":
        for stop in ("disable", "reset", "disable", "tail"):
            nwords = int(rng.integers(20, 400))
            y = channel(rng, nwords, ideal, 14.0)
            case.run(y, ideal, gaps(rng, nwords, 0.8), stop=stop)
            case.idle(int(rng.integers(1, 4)))
        y = channel(rng, 12, ideal, 14.0)
        case.run(y, ideal, gaps(rng, 12, 1.0))
        y = channel(rng, 13, ideal, 14.0)
        case.run(y, ideal, gaps(rng, 13, 1.0))
    else:
        raise ValueError(name)
    return case


CASES = (
    "clean",
    "noisy",
    "random",
    "extreme",
    "asymmetric",
    "junction",
    "ties",
    "wrap",
    "restart",
)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("cases", nargs="*", default=CASES)
    args = parser.parse_args()
    folder = pathlib.Path(args.out)
    for name in args.cases:
        count, repairs = build(name).write(folder, name)
        print(f"{name}: {count} bundles, {repairs} repairs")


if __name__ == "__main__":
    main()
