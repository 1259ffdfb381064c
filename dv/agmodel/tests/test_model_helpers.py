import numpy as np

from agmodel import constants as C


def rll_bits(count, rng, shortest=2, longest=8, first=0):
    """NRZ bits with runs of shortest to longest."""
    bits = []
    value = first
    while len(bits) < count:
        bits += [value] * int(rng.integers(shortest, longest + 1))
        value ^= 1
    return np.array(bits[:count], dtype=np.int64)


def pr_levels(bits, target=C.TARGET_RESET):
    """Ideal PR level of every bit k from a(k-4) to a(k), zeros before."""
    padded = np.concatenate([np.zeros(4, dtype=np.int64), bits])
    pattern = sum(padded[4 - i : 4 - i + len(bits)] << i for i in range(5))
    table = np.full(32, -999, dtype=np.int64)
    for index, value in enumerate(C.LEVEL_PATTERN):
        table[value] = C.ideal_levels(target)[index]
    levels = table[pattern]
    assert (levels != -999).all()
    return levels


class CheckFailure(AssertionError):
    """A failed check that a known issue can name by its test and check."""

    def __init__(self, name, message):
        super().__init__("check=%s: %s" % (name, message))
        self.name = name


def check(name, condition, message):
    __tracebackhide__ = True
    if not condition:
        raise CheckFailure(name, message)


def closed_loop_s(channel, init, enable, words):
    """The variant S stream model in closed loop with the DCO front end.
    Returns the model's output of every block, the channel position in bits
    of every sample of the words from the enable on, and the front end."""
    from agmodel import frontend as fe
    from agmodel.cond import pack_adc
    from agmodel.stream import OFFSET_DCO, StreamModel

    front = fe.SyncFrontEnd(channel, dco_reset=init)
    model = StreamModel({"DCO_INIT": init})
    model.start_run()
    outs = []

    def controller(samples):
        out = model.push_words(pack_adc(samples))
        outs.append(out)
        return out["dco"]

    fe.run_closed_loop(front, controller, words, enable_edge=enable, latency=OFFSET_DCO, dco_init=init)
    first_row = enable + 1 - fe.ADC_LATENCY
    return outs, front.sample_positions()[first_row : first_row + words], front
