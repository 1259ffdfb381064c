import argparse
import math
import sys
import time

import numpy as np

from . import constants as C
from . import mmse
from .channel import FRAME_BITS, SYNC_RUN, Channel, ChannelConfig
from .cond import pack_adc
from .frontend import DCO_RESET, FixedFrontEnd, SyncFrontEnd, dco_period_fs, run_closed_loop
from .interp import ONE
from .interp_loop import position_bits, timing_error

PREAMBLE_FRAMES = 32
TAIL_FRAMES = 2
ENABLE_EDGE = 1
SEARCH_FIRST = 64  # bits either side of the expected sync, first frame
SEARCH_NEXT = 16  # bits either side of the previous alignment
SYNC_MARGIN = 32  # bits compared either side of the sync
STOP_MARGIN_BITS = 512  # closed loop stops this far before the end of the stream
BLOCK_EDGES = 4096  # variant A edges per call
ADC_RATE = 1_600_000_000  # variant A samples per second
PRINTED = (
    "model",
    "variant",
    "rate",
    "timing",
    "snr_db",
    "ppm",
    "seed",
    "start",
    "adapt",
    "frames",
    "bits",
    "errors",
    "ber",
    "slips",
    "unaligned",
    "bits_left_out",
    "first_shift",
    "rms_timing_error",
    "seconds",
)


def nrzi(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ np.concatenate([[0], bits[:-1]]).astype(np.uint8)


def frames_for(bits, preamble=PREAMBLE_FRAMES):
    return preamble + math.ceil(bits / FRAME_BITS) + TAIL_FRAMES


# MODELS IN CLOSED LOOP
class ExactRunner:
    """The bit-exact stream model with the MMSE coefficients committed."""

    real = False

    def __init__(self, coefficients, registers=None):
        from .stream import OFFSET_DCO, StreamModel

        config = {"variant": C.VARIANT_S}
        config.update(mmse.register_values(coefficients))
        config.update(registers or {})
        self.model = StreamModel(config)
        self.latency = OFFSET_DCO
        self.words = []
        self.bits = []
        self.phase_lock = []

    def start(self):
        self.model.start_run()

    def __call__(self, samples):
        out = self.model.push_words(pack_adc(samples))
        self.words.append(out["beat_word"])
        self.bits.append(out["tdata"])
        self.phase_lock.append(out["phase_lock"])
        return out["dco"]

    def output(self):
        """NRZI bits by run word, bit 4n + j from word n."""
        words = np.concatenate(self.words)
        tdata = np.concatenate(self.bits)
        if words.size and not np.array_equal(words, np.arange(words[0], words[0] + words.size)):
            raise RuntimeError("beats of the bit-exact model are not consecutive")
        first = int(words[0]) if words.size else 0
        bits = ((tdata[:, None] >> np.arange(4)[None, :]) & 1).astype(np.uint8).reshape(-1)
        return first * 4, bits

    def lock_trace(self):
        return np.concatenate(self.phase_lock)


class TwinRunner:
    """The floating-point twin with the real-valued MMSE coefficients."""

    real = True

    def __init__(self, coefficients, registers=None):
        from .twin import Twin

        self.model = Twin(coefficients, registers)
        self.latency = self.model.dco_latency

    def start(self):
        self.model.start_run()

    def __call__(self, samples):
        return self.model.push_words(samples)

    def output(self):
        return self.model.output()

    def lock_trace(self):
        return self.model.lock_trace()


def nominal_step(rate):
    """NCO_INIT of a nominal channel rate, Q2.14 ADC samples per bit."""
    return (2 * ONE * ADC_RATE + rate) // (2 * rate)


class ExactRunnerA(ExactRunner):
    """The bit-exact stream model of variant A, fed one ADC word per edge."""

    def __init__(self, coefficients, registers=None):
        from .stream import StreamModel

        config = {"variant": C.VARIANT_A}
        config.update(mmse.register_values(coefficients))
        config.update(registers or {})
        self.model = StreamModel(config)
        self.words = []
        self.bits = []
        self.phase_lock = []

    def __call__(self, samples):
        out = self.model.push_cycles(pack_adc(samples))
        self.words.append(out["beat_word"])
        self.bits.append(out["tdata"])
        self.phase_lock.append(out["phase_lock"])

    def sample_positions(self):
        return self.model.sample_positions()


class TwinRunnerA(TwinRunner):
    def __init__(self, coefficients, registers=None):
        from .twin import TwinA

        self.model = TwinA(coefficients, registers)

    def __call__(self, samples):
        self.model.push_cycles(samples)

    def sample_positions(self):
        return self.model.sample_positions()


def run_model_a(kind, channel, registers=None, from_reset=False):
    """Variant A closed loop over the whole channel. Returns (runner, None).

    CTRL.ENABLE is set at edge ENABLE_EDGE and NCO_INIT defaults to the
    nominal step of the channel rate.
    """
    if from_reset:
        real, integers = reset_coefficients()
    else:
        real, integers, _ = mmse.coefficients(channel)
    values = {"NCO_INIT": nominal_step(channel.config.rate)}
    values.update(registers or {})
    if kind == "twin":
        runner = TwinRunnerA(real, values)
    elif kind == "exact":
        runner = ExactRunnerA(integers, values)
    else:
        raise ValueError("model is twin or exact")
    frontend = FixedFrontEnd(channel)
    frontend.capture(ENABLE_EDGE + 1)
    runner.start()
    left = frontend.edges_left(STOP_MARGIN_BITS)
    while left > 0:
        count = min(left, BLOCK_EDGES)
        runner(frontend.capture(count))
        left -= count
    return runner, None


def sample_bits_a(runner, channel):
    """Channel position in bits of every channel sample of a variant A run."""
    return position_bits(runner.sample_positions(), ENABLE_EDGE, channel)


def reset_coefficients():
    """Centre tap only, as real values and as 10-bit integers."""
    integers = np.array(C.COEF_RESET, dtype=np.int64)
    return integers / float(1 << C.COEF_FRAC), integers


def run_model(kind, channel, registers=None, genie=False, from_reset=False):
    """Closed-loop run of one model over the whole channel. Returns (runner, front end).

    With genie set the DCO words of the model are ignored and the DCO stays
    at its reset code, which samples a 1.6 Gbit/s channel at 0 ppm exactly
    at the bit centres when the channel starts half a bit early. With
    from_reset the equalizer starts from the reset coefficients instead of
    the MMSE set.
    """
    if from_reset:
        real, integers = reset_coefficients()
    else:
        real, integers, _ = mmse.coefficients(channel)
    if kind == "twin":
        runner = TwinRunner(real, registers)
    elif kind == "exact":
        runner = ExactRunner(integers, registers)
    else:
        raise ValueError("model is twin or exact")
    frontend = SyncFrontEnd(channel, real=runner.real)
    runner.start()
    stop_fs = channel.bit_start_fs(channel.nbits - STOP_MARGIN_BITS)
    words = stop_fs // (4 * 400000)
    controller = runner
    if genie:
        periods = {channel.bit_period_fs, channel.step_period_fs}
        if periods != {dco_period_fs(DCO_RESET)}:
            raise ValueError("genie timing needs the channel at the reset DCO period")

        def controller(samples):
            runner(samples)
            return np.full(len(samples), DCO_RESET)

    run_closed_loop(
        frontend,
        controller,
        words,
        enable_edge=ENABLE_EDGE,
        latency=runner.latency,
        stop_fs=stop_fs,
    )
    return runner, frontend


# ALIGNMENT AND COUNTING
def _mismatches(detected, first_detected, truth, first_truth, length):
    if first_detected < 0 or first_detected + length > detected.size:
        return None
    found = detected[first_detected : first_detected + length]
    return int(np.count_nonzero(found != truth[first_truth : first_truth + length]))


def align_frames(detected, detected_start, truth, frames, expected, first_search=SEARCH_FIRST):
    """Alignment (detected index minus channel bit) of the sync of each frame.

    Returns a list with the shift and its mismatch count per frame, None
    where the frame's sync lies outside the detected bits.
    """
    result = []
    previous = expected
    search = first_search
    length = 2 * SYNC_RUN + 2 * SYNC_MARGIN
    for frame in frames:
        first_truth = frame * FRAME_BITS - SYNC_MARGIN
        best = None
        # ties go to the shift nearest the previous alignment
        shifts = range(previous - search, previous + search + 1)
        shifts = sorted(shifts, key=lambda shift: abs(shift - previous))
        for shift in shifts:
            first_detected = first_truth + shift - detected_start
            count = _mismatches(detected, first_detected, truth, first_truth, length)
            if count is not None and (best is None or count < best[1]):
                best = (shift, count)
        result.append(best)
        if best is not None:
            previous = best[0]
            search = SEARCH_NEXT
    return result


def count_errors(detected_start, detected, channel_bits, counted_frames, expected_shift):
    """Errors of the counted frames, bit slips reported apart."""
    truth = nrzi(channel_bits)
    frames = list(counted_frames) + [counted_frames[-1] + 1]
    alignment = align_frames(detected, detected_start, truth, frames, expected_shift)
    report = {"frames": 0, "bits": 0, "errors": 0, "slips": 0, "bits_left_out": 0, "unaligned": 0}
    for index, frame in enumerate(counted_frames):
        here = alignment[index]
        after = alignment[index + 1]
        if here is None or after is None:
            report["unaligned"] += 1
            report["bits_left_out"] += FRAME_BITS
            continue
        if here[0] != after[0]:
            report["slips"] += 1
            report["bits_left_out"] += FRAME_BITS
            continue
        first = frame * FRAME_BITS
        start = first + here[0] - detected_start
        found = detected[start : start + FRAME_BITS]
        errors = int(np.count_nonzero(found != truth[first : first + FRAME_BITS]))
        report["frames"] += 1
        report["bits"] += FRAME_BITS
        report["errors"] += errors
    report["ber"] = report["errors"] / report["bits"] if report["bits"] else float("nan")
    report["first_shift"] = alignment[0][0] if alignment[0] else None
    return report


def measure(
    kind="twin",
    bits=1_000_000,
    snr_db=20.0,
    seed=1,
    channel_config=None,
    registers=None,
    genie=False,
    preamble=PREAMBLE_FRAMES,
    from_reset=False,
    variant=C.VARIANT_S,
):
    config = channel_config or ChannelConfig()
    config.frames = frames_for(bits, preamble)
    config.seed = seed
    config.snr_db = snr_db
    if genie:
        config.start_fs = config.start_fs or dco_period_fs(DCO_RESET) // 2
    started = time.time()
    channel = Channel(config)
    if variant == C.VARIANT_A:
        if genie:
            raise ValueError("no genie timing in variant A")
        runner, frontend = run_model_a(kind, channel, registers, from_reset)
        positions = sample_bits_a(runner, channel)
    else:
        runner, frontend = run_model(kind, channel, registers, genie, from_reset)
        positions = frontend.sample_positions().reshape(-1)
    detected_start, detected = runner.output()

    # The detector decision of sample index k belongs to the channel bit
    # sampled TARGET_DELAY samples earlier, which fixes the first search.
    counted = range(preamble, preamble + math.ceil(bits / FRAME_BITS))
    first_bit = counted[0] * FRAME_BITS
    sample = int(np.searchsorted(positions, first_bit))
    guess = sample + mmse.TARGET_DELAY - first_bit
    report = count_errors(detected_start, detected, channel.bits, counted, guess)

    if variant == C.VARIANT_A:
        nco = runner.sample_positions()
        timing = timing_error(nco, ENABLE_EDGE, channel=channel)
    else:
        timing = frontend.timing_error().reshape(-1)
    settled = timing[sample:]
    rms = np.sqrt(np.mean(settled * settled)) if settled.size else np.nan
    report["rms_timing_error"] = float(rms)
    report["model"] = kind
    report["variant"] = "A" if variant == C.VARIANT_A else "S"
    report["rate"] = config.rate
    report["timing"] = "genie" if genie else "loop"
    report["snr_db"] = snr_db
    report["ppm"] = config.ppm
    report["seed"] = seed
    report["start"] = "reset" if from_reset else "mmse"
    report["adapt"] = (registers or {}).get("ADAPT", C.ADAPT_RESET)
    report["seconds"] = time.time() - started
    return report


def main(argv=None):
    parser = argparse.ArgumentParser(description="BER of a model closed loop on the channel.")
    parser.add_argument("--model", choices=("twin", "exact"), default="twin")
    parser.add_argument("--bits", type=int, default=1_000_000)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ppm", type=int, default=0, help="channel rate offset")
    parser.add_argument("--variant", choices=("s", "a"), default="s")
    parser.add_argument(
        "--rate", type=int, default=1_600_000_000, help="nominal channel rate in bit/s"
    )
    parser.add_argument(
        "--genie",
        action="store_true",
        help="hold the DCO at the bit rate, samples at the bit centres",
    )
    parser.add_argument(
        "--from-reset",
        action="store_true",
        help="start the equalizer from the reset coefficients instead of the MMSE set",
    )
    parser.add_argument(
        "--adapt",
        type=lambda text: int(text, 0),
        default=C.ADAPT_RESET,
        help="ADAPT register value (default: reset value, both loops on)",
    )
    args = parser.parse_args(argv)
    report = measure(
        args.model,
        args.bits,
        args.snr,
        args.seed,
        channel_config=ChannelConfig(ppm=args.ppm, rate=args.rate),
        registers={"ADAPT": args.adapt},
        genie=args.genie,
        from_reset=args.from_reset,
        variant=C.VARIANT_A if args.variant == "a" else C.VARIANT_S,
    )
    for key in PRINTED:
        value = report[key]
        if key == "adapt":
            text = "0x%03X" % value
        elif key == "ber":
            text = "%.3e" % value
        elif isinstance(value, float):
            text = "%.4f" % value
        else:
            text = str(value)
        print("%-16s %s" % (key, text))
    return 0 if report["slips"] == 0 and report["unaligned"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
