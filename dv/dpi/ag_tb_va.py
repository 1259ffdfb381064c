"""Variant A queries of the testbench on the model objects of ag_tb_bridge.

Called through the DPI-C bridge as "ag_tb_va.NAME", with the same list of
integers in and sequence of integers out.
"""

import numpy as np

import ag_tb_bridge


def model_positions(args, text=""):
    """Predictor handle, run, first channel sample, count. Returns the
    number of positions found, then the Q.14 NCO position of each sample
    from ADC sample 0 of the run."""
    handle, run, first, count = args[:4]
    predictor = ag_tb_bridge._objects[handle]
    if run != predictor.run:
        return [0]
    positions = predictor.model.sample_positions()[first : first + count]
    return [len(positions)] + [int(p) for p in positions]


def ber_count_a(args, text="reset"):
    """Channel handle, predictor handle, run, enable edge (the edge that
    raised adc_en, from channel edge 0), preamble frames, counted frames,
    ADAPT value, bit count, then the detected NRZI bits of the run from
    channel sample 0 on. Counts them as the model's BER harness does, with
    the first search placed by the model's NCO positions, then runs the
    variant A floating-point twin on the same channel and returns bits,
    errors, slips and unaligned frames of both. text "reset" starts the twin
    from the reset coefficients, "mmse" from the MMSE set."""
    chan_handle, handle, run, enable_edge, preamble, frames, adapt, count = args[:8]
    if text not in ("reset", "mmse"):
        raise ValueError("equalizer start is reset or mmse, not %r" % text)
    detected = np.asarray(args[8 : 8 + count], dtype=np.uint8)
    ber = ag_tb_bridge._module("ber")
    mmse = ag_tb_bridge._module("mmse")
    interp_loop = ag_tb_bridge._module("interp_loop")
    channel = ag_tb_bridge._objects[chan_handle]
    predictor = ag_tb_bridge._objects[handle]
    if run != predictor.run:
        raise ValueError("run %d is not the model's latest run" % run)
    counted = range(preamble, preamble + frames)
    first_bit = counted[0] * ag_tb_bridge._module("channel").FRAME_BITS

    bits = interp_loop.position_bits(predictor.model.sample_positions(), enable_edge, channel)
    sample = int(np.searchsorted(bits, first_bit))
    report = ber.count_errors(
        0, detected, channel.bits, counted, sample + mmse.TARGET_DELAY - first_bit
    )

    runner, _ = ber.run_model_a(
        "twin", channel, registers={"ADAPT": adapt}, from_reset=(text == "reset")
    )
    twin_start, twin_detected = runner.output()
    sample = int(np.searchsorted(ber.sample_bits_a(runner, channel), first_bit))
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


def beat_arrivals(args, text=""):
    """Predictor handle, run, first channel word, count. Returns the number
    of words found, then the run edge at which the beat of each word reaches
    ag_out, for the words whose arrival the model has placed."""
    handle, run, first, count = args[:4]
    predictor = ag_tb_bridge._objects[handle]
    if run != predictor.run:
        return [0]
    interp_loop = ag_tb_bridge._module("interp_loop")
    word_edge = predictor.model.word_edge
    stop = min(first + count, word_edge.size - interp_loop.DECISION_LAG)
    if stop <= first:
        return [0]
    edges = word_edge[first + interp_loop.DECISION_LAG : stop + interp_loop.DECISION_LAG]
    edges = edges + interp_loop.EDGE_BEAT_A
    return [int(edges.size)] + [int(e) for e in edges]


def input_words(args, text=""):
    """Predictor handle, run, first edge, count, lag. A probe sampled at
    run edge e (edge 0 capturing ADC word 0) shows the channel word that
    reached the equalizer input lag edges earlier. Returns the number of
    edges the model has placed, then per edge that word or -1 in a gap."""
    handle, run, first, count, lag = args[:5]
    predictor = ag_tb_bridge._objects[handle]
    if run != predictor.run:
        return [0]
    model = predictor.model
    offset = ag_tb_bridge._module("stream").OFFSET_SNAP
    # word_edge counts model edges, which run one ahead of the testbench's
    inputs = model.word_edge + offset - 1
    pushed = model.interp.edge_count - 1 if model.interp is not None else -1
    edges = np.arange(first, first + count, dtype=np.int64)
    edges = edges[edges - lag - offset <= pushed]
    index = np.searchsorted(inputs, edges - lag, side="left")
    inside = index < inputs.size
    found = np.zeros(edges.size, dtype=bool)
    found[inside] = inputs[index[inside]] == edges[inside] - lag
    words = np.where(found, index, -1)
    return [int(edges.size)] + [int(w) for w in words]
