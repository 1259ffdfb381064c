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
_STATIC_ADDRESSES = [0x100 + 4 * i for i in range(12)]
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
    asymmetry (ppm), blank start and length (bits), then optionally the
    first bit and the size (ppm) of a frequency step, the channel start
    before edge 0 (fs) and the 8T-8T pairs of the channel notes. Writes the
    channel files at base and returns the channel handle."""
    seed, rate_mbps, ppm, frames, snr_mdb, mark_ppm, amp_ppm, blank_start, blank_length = args[:9]
    step_bit, step_ppm, start_fs = (list(args[9:12]) + [0, 0, 0])[:3]
    pairs = [int(p) for p in args[12:]]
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
        step_bit=step_bit,
        step_ppm=step_ppm,
        start_fs=start_fs,
        defects=defects,
        pairs=pairs,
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


def fe_sample_fixed(args, text=""):
    """Channel handle, cycle count. Variant A front end: returns the packed
    ADC word sampled in every cycle from edge 0 of the channel, ADC sample
    j being taken at j * 625,000 fs."""
    handle, count = args[:2]
    frontend = _module("frontend")
    words = frontend.fixed_rate_words(_objects[handle], count)
    return [int(w) for w in _module("cond").pack_adc(words).reshape(-1)]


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
        self.variant = variant
        self.dco_latency = stream.LOOP_DELAY_A if variant == 1 else stream.OFFSET_DCO
        self.live = {}  # run: [first word, blocks of live rows]

    def keep_live(self, first, count):
        """Live coefficients, live levels and defect flag of pushed words."""
        model = self.model
        rows = np.concatenate(
            [
                model.live_coefficients(first, first + count),
                model.live_levels(first, first + count),
                model.word_defect(first, first + count).reshape(-1, 1),
            ],
            axis=1,
        )
        if rows.shape[0] != count:
            raise RuntimeError("model kept %d live rows for %d words" % (rows.shape[0], count))
        entry = self.live.setdefault(self.run, [first, []])
        entry[1].append(rows)


def model_open(args, text=""):
    """Variant. Returns the handle, the bit offset D (0, the testbench
    aligns on the data) and the edge offset of the DCO word (S) or the
    loop delay in cycles (A)."""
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
    static = payload[1 : 1 + len(_STATIC_ADDRESSES)]
    bank = payload[1 + len(_STATIC_ADDRESSES) :]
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
    [3:0], DEFECT [4], NOLOCK [5], COMMIT [6].

    In variant A a word item is the ADC word captured at one edge of the
    run, every edge from the first after adc_en rises to the clearing edge.
    Words of results are channel words, and a commit names the channel word
    it marks (COMMIT_WORD). The DCO result of a channel word then carries
    tr_nco_step [15:0], tr_nco_corr [31:16] and the run edge at which
    ag_cond captured the word [63:32]. Run edge 1 captures ADC word 0."""
    handle, count = args[:2]
    predictor = _objects[handle]
    model = predictor.model
    position = 2
    results = []
    words = []

    def push():
        if not words:
            return
        if predictor.variant == 1:
            out = model.push_cycles(np.asarray(words, dtype=np.int64))
            first = int(out["first_word"])
            predictor.keep_live(first, int(out["count"]))
            for offset, (step, corr, edge) in enumerate(
                zip(out["nco_step"].tolist(), out["nco_corr"].tolist(), out["word_edge"].tolist())
            ):
                value = (step & 0xFFFF) | ((corr & 0xFFFF) << 16) | (edge << 32)
                results.extend((_RESULT_DCO, predictor.run, first + offset, value))
            _pack_beats(out, predictor.run, results)
            words.clear()
            return
        out = model.push_words(np.asarray(words, dtype=np.int64))
        first = int(out["first_word"])
        predictor.keep_live(first, len(words))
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


def model_live(args, text=""):
    """Handle, run, first word, count. Returns the number of words the model
    has pushed from the first word on (at most count), then per word the 11
    live coefficients, the 16 live levels and the defect flag. Rows of
    earlier runs and of words before the first are released."""
    handle, run, first, count = args[:4]
    predictor = _objects[handle]
    for old in [key for key in predictor.live if key < run]:
        del predictor.live[old]
    entry = predictor.live.get(run)
    if entry is None:
        return [0]
    base, blocks = entry
    if first < base:
        raise ValueError("live rows of run %d word %d were already released" % (run, first))
    rows = np.concatenate(blocks)[first - base :]
    entry[:] = [first, [rows]]
    rows = rows[:count]
    return [rows.shape[0]] + rows.reshape(-1).tolist()


def model_rails(args, text=""):
    """Handle, first word and word count of the current run. Returns how
    many live coefficients and how many live levels sit at a limit of their
    range in every one of those words."""
    handle, first, count = args[:3]
    model = _objects[handle].model
    coef = model.live_coefficients(first, first + count)
    levels = model.live_levels(first, first + count)
    if coef.shape[0] != count or levels.shape[0] != count:
        raise ValueError("words %d to %d are not in the model's run" % (first, first + count - 1))
    coef_limit = 1 << 9
    coef_pinned = ((coef == coef_limit - 1) | (coef == -coef_limit)).all(axis=0)
    levels_pinned = ((levels == 127) | (levels == -128)).all(axis=0)
    return [int(coef_pinned.sum()), int(levels_pinned.sum())]


def model_status(args, text=""):
    """Register state of the model's current run. text "snapshot": handle,
    run, word; returns 1 and the snapshot copy of that word in the order of
    SNAP_NAMES, or 0. text "counters": handle, run; returns 1 and the
    counters in CNT_CLEAR bit order. text "trace": handle, run, first edge, last edge
    (edge e captures word e); returns the row count and per edge the values
    of TRACE_FIELDS. In variant A edge e of the testbench captures ADC word
    e, which is edge e + 1 of the model. text "input_word": handle, run,
    edge; returns 1 and the first word at the equalizer input in a cycle
    after that edge, or 0 if the model has not captured it yet. text
    "input_edge": handle, run, word; returns 1 and the edge after which that
    word is at the equalizer input, or 0."""
    handle, run = args[:2]
    predictor = _objects[handle]
    model = predictor.model
    stream = _module("stream")
    variant_a = model.variant == _module("constants").VARIANT_A
    shift = 1 if variant_a else 0
    if run != predictor.run:
        return [0]
    if text == "input_word":
        if not variant_a:
            return [1, args[2] - stream.OFFSET_SNAP]
        edges = model.word_edge + stream.OFFSET_SNAP
        word = int(np.searchsorted(edges, args[2] + shift, side="left"))
        return [1, word] if word < edges.size else [0]
    if text == "input_edge":
        if not variant_a:
            return [1, args[2] + stream.OFFSET_SNAP]
        if args[2] < 0 or args[2] >= model.word_edge.size:
            return [0]
        return [1, int(model.word_edge[args[2]]) + stream.OFFSET_SNAP - shift]
    if text == "snapshot":
        copy = model.snapshot_at(args[2])
        if copy is None:
            return [0]
        return [1] + [int(copy[name]) for name in _module("regs").SNAP_NAMES]
    if text == "counters":
        return [1] + [int(model.regs.counters[name]) for name in _module("constants").COUNTERS]
    if text == "trace":
        rows = []
        for edge in range(args[2], args[3] + 1):
            state = model.state_at(edge + shift)
            if state is None:
                break
            rows.append([int(state[name]) for name in stream.TRACE_FIELDS])
        return [len(rows)] + [value for row in rows for value in row]
    raise ValueError("unknown status query %r" % text)


# REGISTER MAP

_WORD_ADDRESSES = range(0, 0x1000, 4)


def reg_map(args, text=""):
    """Variant. Returns three values per mapped register in address order:
    the address, 1 if a write of zero with every strobe ends without an
    error after reset, and the mask of the data bits that each raise
    CTRL.ENABLE when written alone after reset. A run needs the data path,
    which the register model lacks, so the testbench keeps those bits low."""
    regs = _module("regs")
    result = []
    for address in _WORD_ADDRESSES:
        if regs.register_name(address) is None:
            continue
        writable = regs.Registers(args[0]).write(address, 0) == 0
        start_bits = 0
        for bit in range(32 if writable else 0):
            model = regs.Registers(args[0])
            if model.write(address, 1 << bit) == 0 and model.enable:
                start_bits |= 1 << bit
        result.extend((address, int(writable), start_bits))
    return result


def reg_sequence(args, text=""):
    """Variant, then four values per APB access: write, address, data,
    strobe. Performs the accesses in order on a register model just out of
    reset with the block disabled, and returns prdata and pslverr of each.
    A write returns zero data. An access that would start a run is
    refused."""
    regs = _module("regs")
    fields = args[1:]
    if len(fields) % 4:
        raise ValueError("%d values do not make whole accesses" % len(fields))
    model = regs.Registers(args[0])
    result = []
    for index in range(0, len(fields), 4):
        write, address, data, strobe = fields[index : index + 4]
        if not write:
            result.extend(model.read(address))
            continue
        error = model.write(address, data & 0xFFFFFFFF, strobe & 0xF)
        if model.enable:
            raise ValueError(
                "access %d writes %08x to %03x and starts a run" % (index // 4, data, address)
            )
        result.extend((0, error))
    return result


# LEVEL TARGETS


def level_means(args, text=""):
    """Channel handle, first counted bit, ADAPT value, then the 11 committed
    coefficient fields. Runs the floating-point twin closed loop on the
    channel with those coefficients, pairs every equalized sample from the
    first counted bit on with the pattern of the recorded bits, and returns
    the mean equalized sample of each level in 1/256 code, then the sample
    count of each level. The bit offset between samples and patterns is the
    one that leaves the least variance within the patterns."""
    handle, first_bit, adapt = args[:3]
    constants = _module("constants")
    frontend_module = _module("frontend")
    ber = _module("ber")
    channel = _objects[handle]
    coefficients = np.array(
        [constants.to_signed(value, constants.COEF_W) for value in args[3 : 3 + _NTAP]], dtype=float
    ) / float(1 << constants.COEF_FRAC)

    runner = ber.TwinRunner(coefficients, {"ADAPT": adapt})
    frontend = frontend_module.SyncFrontEnd(channel, real=True)
    runner.start()
    stop_fs = channel.bit_start_fs(channel.nbits - ber.STOP_MARGIN_BITS)
    frontend_module.run_closed_loop(
        frontend,
        runner,
        stop_fs // (4 * 400000),
        enable_edge=ber.ENABLE_EDGE,
        latency=runner.latency,
        stop_fs=stop_fs,
    )
    y = np.asarray(runner.model.equalized(), dtype=float).reshape(-1)
    positions = frontend.sample_positions().reshape(-1)[: y.size]
    y = y[: positions.size]
    nearest = np.floor(positions).astype(np.int64)
    bits = np.asarray(channel.bits, dtype=np.int64)
    table = np.full(32, -1, dtype=np.int64)
    for pattern, index in constants.LEVEL_INDEX.items():
        table[pattern] = index

    margin = 64
    used = (nearest >= first_bit) & (nearest < bits.size - margin)
    best = None
    for shift in range(-margin // 2, margin // 2 + 1):
        newest = nearest[used] + shift
        pattern = np.zeros(newest.size, dtype=np.int64)
        for age in range(5):
            pattern += bits[newest - age] << age
        index = table[pattern]
        if (index < 0).any():
            continue
        count = np.bincount(index, minlength=_NLEVEL)
        total = np.bincount(index, weights=y[used], minlength=_NLEVEL)
        square = np.bincount(index, weights=y[used] ** 2, minlength=_NLEVEL)
        spread = float((square - total**2 / np.maximum(count, 1)).sum())
        if best is None or spread < best[0]:
            best = (spread, count, total)
    if best is None:
        raise RuntimeError("no bit offset pairs the samples with valid patterns")
    _, count, total = best
    means = np.rint(256.0 * total / np.maximum(count, 1)).astype(np.int64)
    return means.tolist() + count.astype(np.int64).tolist()


# BER


def ber_count(args, text="fixed"):
    """Channel handle, preamble frames, counted frames, sample index of the
    first detected bit, first sample at or after the first counted bit,
    ADAPT value of the run, bit count, then the detected NRZI bits. Counts
    them as the model's BER harness does, runs the floating-point twin on
    the same channel with the same ADAPT value and returns bits, errors,
    slips and unaligned frames of both. text "reset" starts the twin from
    the reset coefficients, "mmse" from the MMSE set."""
    handle, preamble, frames, detected_start, first_sample, adapt, count = args[:7]
    if text not in ("reset", "mmse"):
        raise ValueError("equalizer start is reset or mmse, not %r" % text)
    detected = np.asarray(args[7 : 7 + count], dtype=np.uint8)
    ber = _module("ber")
    mmse = _module("mmse")
    channel = _objects[handle]
    counted = range(preamble, preamble + frames)
    first_bit = counted[0] * _module("channel").FRAME_BITS
    guess = first_sample + mmse.TARGET_DELAY - first_bit
    report = ber.count_errors(detected_start, detected, channel.bits, counted, guess)

    runner, frontend = ber.run_model(
        "twin", channel, registers={"ADAPT": adapt}, from_reset=(text == "reset")
    )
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


def ber_count_a(args, text="reset"):
    """Variant A. Channel handle, preamble frames, counted frames, channel
    sample index of the first detected bit, ADAPT value of the run, nominal
    rate (Mbit/s), bit count, then the detected NRZI bits. The block's NCO
    positions are those of the bit-exact model, which is run on the same
    channel to find the first counted sample. Returns bits, errors, slips and
    unaligned frames of the detected bits, then of the floating-point twin.
    text "reset" or "mmse" picks the equalizer start as for ber_count."""
    handle, preamble, frames, detected_start, adapt, rate_mbps, count = args[:7]
    if text not in ("reset", "mmse"):
        raise ValueError("equalizer start is reset or mmse, not %r" % text)
    detected = np.asarray(args[7 : 7 + count], dtype=np.uint8)
    ber = _module("ber")
    mmse = _module("mmse")
    channel = _objects[handle]
    counted = range(preamble, preamble + frames)
    first_bit = counted[0] * _module("channel").FRAME_BITS
    registers = {"ADAPT": adapt, "NCO_INIT": ber.nominal_step(rate_mbps * 1_000_000)}
    from_reset = text == "reset"

    reports = []
    for kind, start, bits in (("exact", detected_start, detected), ("twin", None, None)):
        runner, _ = ber.run_model_a(kind, channel, registers, from_reset)
        positions = ber.sample_bits_a(runner, channel)
        sample = int(np.searchsorted(positions, first_bit))
        if kind == "twin":
            start, bits = runner.output()
        guess = sample + mmse.TARGET_DELAY - first_bit
        reports.append(ber.count_errors(start, bits, channel.bits, counted, guess))
    return [value for report in reports for value in
            (report["bits"], report["errors"], report["slips"], report["unaligned"])]
