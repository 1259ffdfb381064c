from collections import deque

import numpy as np

from . import constants as C


class NrziEncoder:
    """NRZ decisions to NRZI bits, carrying the previous decision across calls.

    The decision before the first of a run is zero.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.previous = 0

    def encode(self, nrz):
        nrz = np.asarray(nrz, dtype=np.uint8).reshape(-1, C.NLANE)
        if nrz.shape[0] == 0:
            return nrz.copy()
        flat = nrz.reshape(-1)
        shifted = np.empty_like(flat)
        shifted[0] = self.previous
        shifted[1:] = flat[:-1]
        self.previous = int(flat[-1])
        return (flat ^ shifted).reshape(-1, C.NLANE)


def pack_tdata(nrzi):
    """Four NRZI bits per beat to tdata, bit 0 earliest."""
    nrzi = np.asarray(nrzi, dtype=np.int64).reshape(-1, C.NLANE)
    weights = 1 << np.arange(C.NLANE, dtype=np.int64)
    return (nrzi * weights).sum(axis=1)


def pack_tuser(defect, nolock, commit, gap=None, count=None):
    """Sideband fields to tuser words."""
    defect = np.asarray(defect, dtype=np.int64)
    tuser = (defect & 1) << C.TU_DEFECT
    tuser |= (np.asarray(nolock, dtype=np.int64) & 1) << C.TU_NOLOCK
    tuser |= (np.asarray(commit, dtype=np.int64) & 1) << C.TU_COMMIT
    if gap is not None:
        tuser |= (np.asarray(gap, dtype=np.int64) & 1) << C.TU_GAP
    if count is not None:
        count = np.minimum(np.asarray(count, dtype=np.int64), C.GAP_COUNT_MAX)
        tuser |= count << C.TU_COUNT
    return tuser


def unpack_tuser(tuser):
    tuser = int(tuser)
    return {
        "defect": (tuser >> C.TU_DEFECT) & 1,
        "nolock": (tuser >> C.TU_NOLOCK) & 1,
        "gap": (tuser >> C.TU_GAP) & 1,
        "commit": (tuser >> C.TU_COMMIT) & 1,
        "count": (tuser >> C.TU_COUNT) & 0xFF,
    }


def run_length_violations(tdata, tuser=None):
    """Indices of beats that break the run-length rule.

    A beat is reported when it holds NRZI 11 inside itself or across the
    previous beat, unless it carries GAP (the rule restarts at a gap).
    """
    tdata = np.asarray(tdata, dtype=np.int64)
    bad = []
    previous = 0
    for index, word in enumerate(tdata):
        bits = [(int(word) >> i) & 1 for i in range(C.NLANE)]
        gap = tuser is not None and (int(tuser[index]) >> C.TU_GAP) & 1
        last = 0 if gap else previous
        for bit in bits:
            if bit and last:
                bad.append(index)
                break
            last = bit
        previous = bits[-1]
    return bad


class OutputPolicy:
    """Cycle model of ag_out behind the beat source.

    A queue of `depth` beats sits behind the presented beat (0 in variant S,
    AG_OUT_FIFO_DEPTH in variant A). At each edge the presented beat leaves
    if it was accepted in the cycle before, the queue advances, and then the
    arriving beat is queued or presented. A beat that finds no room is
    dropped. GAP, COUNT and a dropped COMMIT flag attach to the next beat
    that is kept, which is the next beat presented in variant S.

    Beats are tuples (tdata, tuser, tag) with GAP and COUNT still clear. The
    tag (normally the word index) is carried along unchanged.
    """

    def __init__(self, depth):
        self.depth = depth
        self.reset()

    def reset(self):
        """Core reset: tvalid drops, nothing pending."""
        self.presented = None
        self.queue = deque()
        self.pending_count = 0
        self.pending_commit = 0
        self.drops = 0
        self.presentations = 0
        self.accepted_last = False

    def disable(self):
        """Synchronous clear at a disable edge.

        The presented beat stays until accepted. Queued beats and the gap
        state of the ending run are discarded. This reading of the gap
        state across a disable is an open question.
        """
        self.queue.clear()
        self.pending_count = 0
        self.pending_commit = 0

    def _keep(self, beat):
        tdata, tuser, tag = beat
        tuser = int(tuser)
        if self.pending_count:
            count = min(self.pending_count, C.GAP_COUNT_MAX)
            tuser |= (1 << C.TU_GAP) | (count << C.TU_COUNT)
        if self.pending_commit:
            tuser |= 1 << C.TU_COMMIT
        self.pending_count = 0
        self.pending_commit = 0
        return (int(tdata), tuser, tag)

    def _present(self, beat):
        self.presented = beat
        if beat is not None:
            self.presentations += 1

    def edge(self, accepted_before, arriving):
        """One clock edge.

        accepted_before is the handshake of the cycle before this edge,
        arriving is None or the (tdata, tuser, tag) reaching ag_out at this
        edge. Returns True when the arriving beat was dropped.
        """
        if accepted_before and self.presented is not None:
            self._present(self.queue.popleft() if self.queue else None)
        dropped = False
        if arriving is not None:
            if self.presented is None:
                self._present(self._keep(arriving))
            elif len(self.queue) < self.depth:
                self.queue.append(self._keep(arriving))
            else:
                dropped = True
                self.drops += 1
                self.pending_count += 1
                if (int(arriving[1]) >> C.TU_COMMIT) & 1:
                    self.pending_commit = 1
        return dropped

    def run(self, arrive_valid, arrive_tdata, arrive_tuser, tready, arrive_tag=None):
        """Cycle by cycle over a block of cycles.

        Index c of the inputs describes the beat arriving at edge c and the
        tready value during cycle c (the cycle after edge c). Returns arrays
        per cycle: tvalid, tdata, tuser, tag (-1 when idle), accepted and
        dropped. State carries over to the next call, so blocks chain.
        """
        arrive_valid = np.asarray(arrive_valid, dtype=bool)
        ncycle = arrive_valid.shape[0]
        out = {
            name: np.zeros(ncycle, dtype=np.int64)
            for name in ("tvalid", "tdata", "tuser", "accepted", "dropped")
        }
        out["tag"] = np.full(ncycle, -1, dtype=np.int64)
        for c in range(ncycle):
            arriving = None
            if arrive_valid[c]:
                tag = c if arrive_tag is None else int(arrive_tag[c])
                arriving = (int(arrive_tdata[c]), int(arrive_tuser[c]), tag)
            out["dropped"][c] = self.edge(self.accepted_last, arriving)
            accepted = False
            if self.presented is not None:
                out["tvalid"][c] = 1
                out["tdata"][c], out["tuser"][c], out["tag"][c] = self.presented
                accepted = bool(tready[c])
            out["accepted"][c] = accepted
            self.accepted_last = accepted
        return out


def presented_sequence(tdata, tuser, accepted, depth=0, policy=None):
    """Expected sequence of presented beats, one arriving beat per cycle.

    tdata and tuser hold the beats of consecutive words, arriving in
    consecutive cycles as in variant S. accepted gives the handshake
    outcome (tvalid and tready) of every cycle in which a beat is presented,
    in order; cycles past its end accept. Returns the list of presented beats as (word index, tdata,
    tuser) and the number of dropped beats. Pass a policy object to chain
    blocks.
    """
    if policy is None:
        policy = OutputPolicy(depth)
    pattern = iter(accepted)
    beats = []
    for index in range(len(tdata)):
        before = policy.presentations
        policy.edge(policy.accepted_last, (int(tdata[index]), int(tuser[index]), index))
        if policy.presentations != before:
            beats.append((policy.presented[2], policy.presented[0], policy.presented[1]))
        if policy.presented is not None:
            policy.accepted_last = bool(next(pattern, True))
        else:
            policy.accepted_last = False
    return beats, policy.drops
