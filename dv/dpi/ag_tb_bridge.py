"""Calls from the SystemVerilog testbench into the reference model.

Every function takes a list of integers and a text argument and returns a
sequence of integers, which is all the DPI-C bridge passes. Handles are
small integers that index the objects kept here.
"""

import importlib

import numpy as np

_objects = {}
_next_handle = [1]

# STATIC REGISTERS in the order the testbench sends them, from 0x100 on
_STATIC_ADDRESSES = [0x100 + 4 * i for i in range(11)]
_COEF0 = 0x200
_LEVEL0 = 0x240
_LOOP_GAIN = 0x280
_ADAPT = 0x284
_NTAP = 11
_NLEVEL = 16


def _keep(obj):
    handle = _next_handle[0]
    _next_handle[0] += 1
    _objects[handle] = obj
    return handle


def _module(name):
    return importlib.import_module("agmodel." + name)


# CHANNEL


def chan_write(args, base):
    """seed, rate (Mbit/s), ppm, frames, SNR (mdB), mark and amplitude
    asymmetry (ppm), blank start and length (bits). Writes the channel files
    at base and returns the channel handle."""
    seed, rate_mbps, ppm, frames, snr_mdb, mark_ppm, amp_ppm, blank_start, blank_length = args[:9]
    channel = _module("channel")
    defects = []
    if blank_length > 0:
        defects.append(channel.blank_burst(blank_start, blank_length))
    config = channel.ChannelConfig(
        frames=frames,
        seed=seed,
        snr_db=snr_mdb / 1000.0,
        mark_asymmetry=mark_ppm / 1e6,
        amplitude_asymmetry=amp_ppm / 1e6,
        rate=rate_mbps * 1_000_000,
        ppm=ppm,
        defects=defects,
    )
    chan = channel.Channel(config)
    folder, name = base.rsplit("/", 1)
    chan.write_files(folder, name)
    return [_keep(chan)]


def fe_sample(args, text=""):
    """Channel handle, cycle count, then the DCO code of each cycle from
    edge 0 of the channel. Returns the packed ADC word of every cycle."""
    handle, count = args[:2]
    codes = list(args[2 : 2 + count])
    frontend = _module("frontend")
    if count < 3 or codes[0] != codes[1]:
        raise ValueError("cycles 0 and 1 must share one code, the reset code of the front end")
    # code of cycle m is the dco_word of edge m - 2
    model = frontend.SyncFrontEnd(_objects[handle], dco_reset=codes[0])
    model.set_dco(codes[frontend.DCO_LATENCY :])
    model.capture(count + frontend.ADC_LATENCY)
    words = _module("cond").pack_adc(model.words()[:count])
    return [int(w) for w in np.asarray(words).reshape(-1)]


def mmse_coefficients(args, text=""):
    """Nominal rate (Mbit/s). Coefficients as 10-bit register values."""
    mmse = _module("mmse")
    _, integers, _ = mmse.coefficients(rate=args[0] * 1_000_000)
    return [int(c) & 0x3FF for c in integers]


# STREAMING MODEL

_ITEM_RUN = 1
_ITEM_COMMIT = 2
_ITEM_WORD = 3
_ITEM_STOP = 4
_ITEM_RESET = 5
_RESULT_DCO = 1
_RESULT_BEAT = 2


class _Predictor:
    def __init__(self, variant):
        stream = _module("stream")
        self.model = stream.StreamModel({"variant": variant})
        self.run = 0
        self.dco_latency = stream.OFFSET_DCO


def model_open(args, text=""):
    """Variant. Returns the handle, the bit offset D (0, the testbench
    aligns on the data) and the edge offset of the DCO word."""
    predictor = _Predictor(args[0])
    return [_keep(predictor), 0, int(predictor.dco_latency)]


def _groups(bank):
    return {
        "coef": [v & 0x3FF for v in bank[:_NTAP]],
        "level": [v & 0xFF for v in bank[_NTAP : _NTAP + _NLEVEL]],
        "loop_gain": bank[_NTAP + _NLEVEL],
        "adapt": bank[_NTAP + _NLEVEL + 1],
    }


def _start_run(predictor, payload):
    model = predictor.model
    if model.regs.enable:
        model.stop_run()
    predictor.run = payload[0]
    static = payload[1:12]
    bank = payload[12:]
    for address, value in zip(_STATIC_ADDRESSES, static):
        if model.write(address, value):
            raise ValueError("model refused static register %03x" % address)
    model.commit(0xF, groups=_groups(bank))
    model.start_run()


def _pack_beats(out, run, results):
    for word, tdata, tuser in zip(
        out["beat_word"].tolist(), out["tdata"].tolist(), out["tuser"].tolist()
    ):
        # DEFECT [4], NOLOCK [5], COMMIT [6]
        value = (tdata & 0xF) | ((tuser & 1) << 4) | (((tuser >> 1) & 1) << 5) | (((tuser >> 3) & 1) << 6)
        results.extend((_RESULT_BEAT, run, word, value))


def model_feed(args, text=""):
    """Handle, item count, then items of kind, payload length, payload.
    Returns groups of four: result kind, run, word, value. A DCO result
    gives the DCO word of a word, a beat result the packed beat: NRZI bits
    [3:0], DEFECT [4], NOLOCK [5], COMMIT [6]."""
    handle, count = args[:2]
    predictor = _objects[handle]
    model = predictor.model
    position = 2
    results = []
    words = []

    def push():
        if not words:
            return
        out = model.push_words(np.asarray(words, dtype=np.int64))
        first = int(out["first_word"])
        for offset, dco in enumerate(np.asarray(out["dco"]).tolist()):
            results.extend((_RESULT_DCO, predictor.run, first + offset, int(dco)))
        _pack_beats(out, predictor.run, results)
        words.clear()

    for _ in range(count):
        kind, length = args[position], args[position + 1]
        payload = args[position + 2 : position + 2 + length]
        position += 2 + length
        if kind == _ITEM_WORD:
            words.append(payload[0])
            continue
        push()
        if kind == _ITEM_RUN:
            _start_run(predictor, payload)
        elif kind == _ITEM_COMMIT:
            model.commit(payload[1], word=payload[0], groups=_groups(payload[2:]))
        elif kind == _ITEM_STOP:
            if model.regs.enable:
                extra = model.stop_run()
                if extra is not None:
                    _pack_beats(extra, predictor.run, results)
        elif kind == _ITEM_RESET:
            model.core_reset()
        else:
            raise ValueError("unknown item kind %d" % kind)
    push()
    return results


# BER


def ber_count(args, text=""):
    """Channel handle, preamble frames, counted frames, sample index of the
    first detected bit, first sample at or after the first counted bit,
    bit count, then the detected NRZI bits. Counts them as the model's BER
    harness does, runs the floating-point twin on the same channel and
    returns bits, errors, slips and unaligned frames of both."""
    handle, preamble, frames, detected_start, first_sample, count = args[:6]
    detected = np.asarray(args[6 : 6 + count], dtype=np.uint8)
    ber = _module("ber")
    mmse = _module("mmse")
    channel = _objects[handle]
    counted = range(preamble, preamble + frames)
    first_bit = counted[0] * _module("channel").FRAME_BITS
    guess = first_sample + mmse.TARGET_DELAY - first_bit
    report = ber.count_errors(detected_start, detected, channel.bits, counted, guess)

    runner, frontend = ber.run_model("twin", channel)
    twin_start, twin_detected = runner.output()
    positions = frontend.sample_positions().reshape(-1)
    sample = int(np.searchsorted(positions, first_bit))
    twin = ber.count_errors(
        twin_start, twin_detected, channel.bits, counted, sample + mmse.TARGET_DELAY - first_bit
    )
    return [
        report["bits"],
        report["errors"],
        report["slips"],
        report["unaligned"],
        twin["bits"],
        twin["errors"],
        twin["slips"],
        twin["unaligned"],
    ]
