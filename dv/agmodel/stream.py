"""Streaming transaction-level model of the core, the testbench predictor.

The model follows the ports. The testbench (directly or through the DPI-C
bridge) reports what it saw and the model answers with the expected beats,
the DCO word of every word and the register-visible state. Everything
crosses the interface as plain integers, lists or NumPy integer arrays.

Usage::

    m = StreamModel({"variant": 0})       # register reset values
    m.write(0x104, 15000)                 # mirror of a completed APB write
    m.start_run()                         # CTRL.ENABLE set
    out = m.push_words(adc_words)         # captured adc_data words, in order
    out["dco"]                            # DCO word of every pushed word
    out["beat_word"], out["tdata"], out["tuser"]   # beats that arrived
    m.commit(mask, word=n)                # COMMIT seen with its marked word
    m.stop_run()                          # CTRL.ENABLE cleared
    m.registers()                         # register values by name

Calls
-----

StreamModel(config)
    config holds "variant" (0 for S, 1 for A) and optional register values
    by name ("TARGET", "DCO_INIT", "COEF5", "LEVEL0", "LOOP_GAIN", ...),
    written as if by APB after reset. Shadow values given here are also
    committed. "output_policy": False stops the model from keeping the
    arrived beats for output_cycles() and present_sequence().
write(address, value, strobe=15), read(address)
    Mirror of one completed APB access, in its order with respect to the
    captured words. Returns pslverr (write) or (prdata, pslverr) (read).
    CTRL, COMMIT and CNT_CLEAR act on the model as on the block. An access
    other than to CTRL is performed at the access edge, the edge after the
    last pushed one. It is judged on the registers as they read between
    the two, and a read returns them. A counter write there is followed by
    that edge's increment, and a COMMIT marks the word captured at the
    edge after it (in variant A the first channel word captured later).
commit(mask, word=None, groups=None, after_edge=None)
    COMMIT with its mask. groups may give the committed values directly
    as {"coef": [11 ints], "level": [16 ints], "loop_gain": int, "adapt":
    int}, otherwise the mirrored shadow bank is used. While enabled, word
    is the index of the marked word (COMMIT_WORD, or the beat with COMMIT),
    by default the next pushed word. In variant A after_edge marks instead
    the first channel word captured after that run edge.
start_run(), stop_run()
    CTRL.ENABLE set and cleared. Push the word captured at the clearing
    edge before stop_run(). The last beat of the run is then the beat of
    word WORD_COUNT - 1 - AG_LAT_S, already returned by push_words(). When
    output_cycles() is used, call stop_run() after the cycle that starts at
    the clearing edge and before the next one, because ag_out clears its
    queue and gap state one edge after the clearing edge.
core_reset()
    rst_n. Every register returns to its reset value (the config values
    are not applied again), the presented beat and the run are cleared.
push_words_lists(words)
    push_words() with plain lists for a C caller: (beat_word, tdata,
    tuser, dco).
push_words(words)
    words are the 28-bit adc_data values captured in the run, in order.
    Returns a dict:

    - "first_word": index of words[0] in the run
    - "dco": (n,) DCO word loaded at the loop step of each pushed word
      (on dco_word from edge OFFSET_DCO = 8 after the word's capture edge
      in variant S)
    - "freq_lock", "phase_lock", "defect": (n,) state after each word
    - "clamp_min", "clamp_max": (n,) clamp flags of each loop step
    - "sync_miss": (n,) the sync tracker missed a sync in frequency lock
    - "beat_word": (k,) index of the word carried by each beat that
      arrived at ag_out during this call (in variant S beat n is presented
      AG_LAT_S cycles after the edge that captured word n)
    - "tdata": (k,) four NRZI bits per beat, bit 0 earliest
    - "tuser": (k,) DEFECT, NOLOCK and COMMIT of the beat, GAP and COUNT
      clear (the drop policy adds them)
    - "nrz": (k, 4) guarded NRZ decisions, "repair": (k,) repair flags

    A beat is returned once the words up to its presentation edge have
    been captured, so every returned beat arrives at ag_out. Each beat is
    returned once.
output_cycles(tready, arrive=None)
    Runs the drop policy of ag_out over a block of cycles. Index c gives
    the tready value during cycle c and whether a beat arrives at the edge
    that starts it (arrive, default: while arrived beats remain). Arriving
    beats are taken in order from those returned by push_words. Returns
    per cycle tvalid, tdata, tuser (with GAP, COUNT and moved COMMIT), tag
    (word index of the presented beat, -1 when idle), accepted and dropped,
    and counts the drops in CNT_DROP.
present_sequence(accepted)
    Variant S shortcut: applies the drop policy to the arrived beats, one
    per cycle, with accepted giving the handshake outcome of each cycle in
    which a beat is presented. Returns (word, tdata, tuser) per presented
    beat.
registers()
    Values of every register by name, as a read would return them.
live_coefficients(start=0, stop=None), live_levels(start=0, stop=None)
    Signed live coefficients c_i(n) (n, 11) that filter word n at the
    equalizer input, and signed live levels L_l(n) (n, 16) with which word
    n is detected, row 0 being word start. They cover every pushed word of
    the current or latest run.
error_power(start=0, stop=None), word_defect(start=0, stop=None)
    Per word m, the sum over its four lanes of (y(k) - v(k))^2 against the
    ideal level of the decided pattern, unquantized, and def(m).
    error_power covers the words decided so far, 0 to decided_words() - 1,
    which is every pushed word but the last twelve.

Variant A
---------

A variant A model is driven edge by edge, because the channel words depend
on the NCO and the NCO on the loop. Edge k of a run is the k-th edge after
the one that raised adc_en, so edge 1 captures ADC word 0 and the clearing
edge captures the last one. push_words() refuses a variant A model.

push_cycles(words, tready=None)
    words are the 28-bit adc_data values captured at the next edges of
    the run, one per edge (words[0] at edge "first_edge"). The model runs
    ag_interp, ag_cond, ag_tr, the back end and the arrival of beats at
    ag_out. With tready, index i giving m_axis_tready in the cycle after
    the edge of words[i], it also runs the drop policy over those cycles.
    Returns a dict:

    - "first_edge": run edge of words[0]
    - "first_word", "count": number of the first channel word that ag_cond
      captured in this call, and how many it captured
    - "word_edge": (n,) run edge at which ag_cond captured each new channel
      word (interp_valid is high in the cycle before it)
    - "nco_step", "nco_corr": (n,) tr_nco_step and tr_nco_corr loaded at
      the loop step of each new word, EDGE_LOOP_A edges after its capture
    - "freq_lock", "phase_lock", "defect", "clamp_min", "clamp_max",
      "sync_miss", "integrator": (n,) as for push_words()
    - "beat_word", "beat_edge", "tdata", "tuser", "nrz", "repair": beats
      that arrived at ag_out at the pushed edges, with their arrival edge
    - "axis" (with tready): the per-cycle result of output_cycles()

    The loop closes in LOOP_DELAY_A (13) cycles, from an NCO step to the
    first NCO step that uses the loop step of the word it completed.
output_cycles(tready)
    In variant A this runs the drop policy on the cycles that follow the
    last cycle it has run, index c being the cycle after the next edge.
    Beats arrive at the edges that push_cycles() reported, so within a run
    those edges must have been pushed. After the clearing edge, between
    runs and before the first run no beat arrives. push_cycles() with
    tready calls it for the pushed edges, so a run passes tready either on
    every push_cycles() call or to output_cycles() alone.
sample_positions(), rms_timing_error(first_word, stop_word, enable_edge,
period_fs=None, start_fs=0, channel=None)
    Q.14 position of every channel sample of the run from ADC sample 0 of
    the run, and the RMS timing error of the samples of words first_word
    to stop_word - 1 for a run that raised adc_en at front-end edge
    enable_edge. Given a channel, its own bit instants are used, with its
    frequency step.

In variant A the register-visible state after a call is that after the
last pushed edge. An event of the channel word that ag_cond captured at
run edge C is seen at edge C + 3 (STATUS.DEFECT), C + 7 (lock flags),
C + 8 (clamp flags and CNT_SYNC_MISS), and a repair at the edge at which
its beat arrives at ag_out, also when that is the edge after the clearing
edge and the beat is discarded. Interrupts, LOCK_WORDS, CNT_DEFECT and
CNT_LOCK_LOSS follow their flag one edge later, as in variant S.
QUAL_SUM loads OFFSET_QUAL_A edges after the capture of word m + 12 for the
last word m of a window. A SNAP_CTRL write after the last pushed edge w
is performed at edge w + 1, its word is the first whose capture edge C
has C + 3 >= w + 1, and it completes at edge C + 8. state_at(edge) takes
run edges (edge 1 captures ADC word 0), and snapshot_at(word) channel
words.

The register-visible state after a call is the state at the edge that
captured the last pushed word: an event of word n that happens at edge
t(n) + o is counted once word n + o has been pushed (o = 3 for STATUS.DEFECT,
7 for the lock flags, 8 for the clamp flags and CNT_SYNC_MISS, 26 for
repairs and commit completion, 31 for the quality window). The interrupts
of the defect and lock flags, CNT_DEFECT, CNT_LOCK_LOSS and LOCK_WORDS
follow their flag one edge later. stop_run() adds the edge that follows
the clearing edge, with its repair, sync miss and quality events and its
trace row, and the defect and lock flags fall there. Later events are
discarded. CNT_DROP counts only the drops of output_cycles() and
present_sequence().

A SNAP_CTRL write while enabled after the last pushed word w is performed
at edge w + 1, so its word is w - 2 (the word at the equalizer input in
the cycle after w + 1), and it completes once word w + 6 has been pushed.
Queries by edge number, edge e capturing word e of the run:

state_at(edge)
    Registers as read after that edge, by the names of TRACE_FIELDS, with
    EVENTS giving the interrupt bits set at the edge. The last 65,536
    edges of the run are kept.
snapshot_at(word)
    The copy that a snapshot of that word holds, by SNAP register name.
"""

from collections import deque

import numpy as np

from . import constants as C
from .backend import BackEnd
from .cond import Conditioner, unpack_adc
from .interp_loop import (
    DECISION_LAG,
    EDGE_BEAT_A,
    EDGE_LOCK_A,
    EDGE_LOOP_A,
    LOOP_DELAY_A,
    InterpLoop,
    rms_timing_error,
)
from .output import NrziEncoder, OutputPolicy, pack_tdata, pack_tuser
from .regs import Registers, register_name, snapshot_copy
from .timing import EDGE_LOCK, EDGE_LOOP, NcoLoop, TimingLoop

# EDGE OFFSETS FROM THE CAPTURE EDGE, variant S
OFFSET_DEFECT = C.LAT_COND
# ag_tr samples cond_word_s3 one edge after ag_cond presents it
OFFSET_LOCK = C.LAT_COND + 1 + EDGE_LOCK
OFFSET_DCO = C.LAT_COND + 1 + EDGE_LOOP
OFFSET_BEAT = C.LAT_S
# NOLOCK of beat n is the phase lock in the cycle before its presentation
# edge, which shows word n + 18.
NOLOCK_WORD = C.LAT_S - 1 - OFFSET_LOCK
# Counters step one edge after the flag that they count.
OFFSET_SYNC_MISS = OFFSET_LOCK + 1
OFFSET_REPAIR = C.LAT_S
# QUAL_SUM loads 31 edges after the capture of the last word of a window,
# five edges after that word's error stage at t(m) + 26.
OFFSET_QUAL = C.LAT_S + 5
# A snapshot copies the registers of the cycle in which its word is at the
# equalizer input. The TAKE is performed at the edge that brings word n to
# that input, and the copy completes five edges later.
OFFSET_SNAP = C.LAT_COND
SNAP_DONE = OFFSET_SNAP + 5
# Variant A has no stated quality edge. The model keeps the delay that
# variant S has from the capture of word m + DECISION_LAG.
OFFSET_QUAL_A = EDGE_BEAT_A + OFFSET_QUAL - OFFSET_BEAT
TRACE_EDGES = 1 << 16
# Per-edge register values kept for queries, in this order
TRACE_FIELDS = C.COUNTERS + ("LOCK_WORDS", "QUAL_SUM", "QUAL_COUNT", "STATUS", "DCO", "INTEG", "EVENTS")


class StreamModel:
    def __init__(self, config=None):
        config = dict(config or {})
        self.variant = int(config.pop("variant", C.VARIANT_S))
        self.keep_beats = bool(config.pop("output_policy", True))
        self.regs = Registers(self.variant)
        self.policy = OutputPolicy(0 if self.variant == C.VARIANT_S else C.OUT_FIFO_DEPTH)
        self.core_reset()
        for name, value in config.items():
            if self.regs.write(self._address(name), int(value)):
                raise ValueError("config register %s not writable" % name)
        self.regs.committed = {
            key: list(value) if isinstance(value, list) else value
            for key, value in self.regs.shadow.items()
        }

    # CONFIGURATION AND REGISTERS
    def core_reset(self):
        """rst_n: registers to reset values, tvalid drops, run cleared."""
        self.regs.reset()
        self.policy.reset()
        self.arrived = deque()
        self._clear_run()
        self.back_end = BackEnd(self.regs.committed, self.regs.static["TARGET"])

    @staticmethod
    def _address(name):
        for prefix in ("SNAP_COEF", "SNAP_LEVEL"):
            if name.startswith(prefix):
                return C.REG[prefix + "0"] + 4 * int(name[len(prefix) :])
        if name.startswith("COEF") and name != "COEF0":
            return C.REG["COEF0"] + 4 * int(name[4:])
        if name.startswith("LEVEL") and name != "LEVEL0":
            return C.REG["LEVEL0"] + 4 * int(name[5:])
        return C.REG[name]

    def registers(self):
        names = list(C.REG)
        for prefix, count in C.REG_ARRAY.items():
            names += ["%s%d" % (prefix, i) for i in range(1, count)]
        return {name: self.regs.peek(name) for name in names}

    def read(self, address):
        return self.regs.read(address)

    def write(self, address, value, strobe=0xF):
        name = register_name(address)
        if name == "CTRL" and self.regs.core_ready and (strobe & 1):
            if (value & 1) and not self.regs.enable:
                self.start_run()
                return 0
            if not (value & 1) and self.regs.enable:
                self.stop_run()
                return 0
            return 0
        if name == "COMMIT" and self.regs.core_ready and not self.regs.pending:
            if strobe & 1 and self.variant == C.VARIANT_A:
                edge = self.interp.edge_count + 1 if self.interp else 0
                self.commit(value & 0xF, after_edge=edge)
            elif strobe & 1:
                self.commit(value & 0xF, word=self.words + 1)
            return 0
        error = self.regs.write(address, value, strobe)
        if name == "SNAP_CTRL" and not error and self.regs.snap_request:
            self.regs.snap_request = 0
            if self.variant == C.VARIANT_A:
                # The word is the first to reach the equalizer input from
                # the access edge on, which ag_cond may not have captured yet.
                self.snap_edge = self.interp.edge_count + 1
            else:
                # The word captured three edges before the access edge
                # reaches the equalizer input at that edge.
                self.snap_word = max(self.words - OFFSET_SNAP, 0)
        return error

    # RUN CONTROL
    def _clear_run(self):
        self.words = 0
        self.beats_out = 0
        self.status_done = {"defect": 0, "lock": 0, "clamp": 0}
        self.history = {
            name: np.zeros(0, dtype=np.int64)
            for name in (
                "defect",
                "freq_lock",
                "phase_lock",
                "clamp_min",
                "clamp_max",
                "sync_miss",
                "dco",
                "integrator",
            )
        }
        self.history_base = 0
        self.bundles = {
            "word": np.zeros(0, dtype=np.int64),
            "nrz": np.zeros((0, C.NLANE), dtype=np.uint8),
            "repair": np.zeros(0, dtype=np.uint8),
            "defect": np.zeros(0, dtype=np.uint8),
            "marker": np.zeros(0, dtype=np.uint8),
        }
        self.markers = {}
        self.marker_edge = None  # variant A, COMMIT edge and mask
        self.marked_words = []
        self.edges = 0
        self.repairs = []
        self.snap_word = None
        self.snap_edge = None
        self.trace = []
        self.trace_base = 1 if self.variant == C.VARIANT_A else 0
        self.qual_done = 0
        self.interp = None
        self.word_edge = np.zeros(0, dtype=np.int64)
        self.word_plock = np.zeros(0, dtype=np.int64)
        self.fresh = []
        self.arrival_edges = deque()
        self.clamp_done = 0
        self.policy_edge = 0
        self.status_edge_done = 0
        self.repair_edges = deque()

    def _build_units(self):
        static = self.regs.static
        committed = self.regs.committed
        self.cond = Conditioner(
            committed["loop_gain"], static["DEFECT_LEVEL"], static["DEFECT_TIME"]
        )
        if self.variant == C.VARIANT_A:
            self.timing = NcoLoop(
                committed["loop_gain"],
                static["LOCK_CFG"],
                static["LOCK_TIME"],
                static["NCO_INIT"],
                static["NCO_MAX"],
                static["PREFILTER"],
            )
            self.interp = InterpLoop(self._channel_word, static["NCO_INIT"], static["NCO_MAX"])
        else:
            self.timing = TimingLoop(
                committed["loop_gain"],
                static["LOCK_CFG"],
                static["LOCK_TIME"],
                static["DCO_INIT"],
                static["DCO_MIN"],
                static["DCO_MAX"],
                static["PREFILTER"],
            )
        self.back_end = BackEnd(committed, static["TARGET"])
        self.nrzi = NrziEncoder()

    def start_run(self):
        self.regs.start_run()
        self._clear_run()
        self._build_units()
        if self.variant == C.VARIANT_A:
            self.arrived = deque()

    def stop_run(self):
        """CTRL.ENABLE cleared, after the word of the clearing edge was pushed."""
        regs = self.regs
        if not regs.enable:
            regs.stop_run()
        elif self.variant == C.VARIANT_A:
            regs.end_run()
            self._last_edge_a()
            regs.status_edge(0, 0, 0)
            regs.status_edge(0, 0, 0)
        else:
            regs.end_run()
            self._last_edge()
            regs.status_edge(0, 0, 0)
        self.snap_word = None
        self.snap_edge = None
        self.policy.disable()

    def _last_edge(self):
        """Edge E + 1 after the clearing edge E, variant S. The stages that
        were loaded at E still step their counters and the quality window,
        and the edge gets its own trace row."""
        regs = self.regs
        edge = self.edges
        before = regs.int_status
        regs.int_status = 0

        word = edge - OFFSET_SYNC_MISS
        if word >= self.history_base and self._history("sync_miss", word, word + 1).any():
            regs.count("CNT_SYNC_MISS")
        word = edge - OFFSET_REPAIR
        if 0 <= word < len(self.repairs) and self.repairs[word]:
            regs.count("CNT_REPAIR")
        word = edge - OFFSET_QUAL
        if 0 <= word < self.back_end.decided and not self.back_end.word_defect(word, word + 1)[0]:
            regs.quality_word(self.back_end.error_power(word, word + 1)[0])

        regs.status_edge(0, 0, 0)
        dco_init = regs.static["DCO_INIT"]
        self.trace.append(
            tuple(regs.counters[name] for name in C.COUNTERS)
            + (regs.lock_words, regs.qual_sum, regs.qual_count, 0, dco_init, dco_init << 16,
               regs.int_status)
        )
        regs.int_status |= before
        self.edges = edge + 1

    def _last_edge_a(self):
        """Variant A: a repaired bundle that ag_vit presents in the cycle
        after the clearing edge is counted, although its beat is discarded."""
        available = self.bundles["word"]
        if available.size == 0:
            return
        lagged = available + DECISION_LAG
        known = lagged < self.word_edge.size
        arrival = self.word_edge[lagged[known]] + EDGE_BEAT_A
        late = (arrival == self.interp.edge_count + 1) & (self.bundles["repair"][known] > 0)
        self.regs.count("CNT_REPAIR", int(late.sum()))

    def commit(self, mask, word=None, groups=None, after_edge=None):
        """COMMIT with its mask, see the module notes."""
        mask &= 0xF
        if groups is not None:
            for key, value in groups.items():
                self.regs.shadow[key] = list(value) if isinstance(value, (list, tuple)) else value
        enabled = self.regs.enable
        self.regs.commit(mask)
        if not enabled:
            return
        committed = self.regs.committed
        self.cond.load_committed(committed["loop_gain"])
        self.timing.load_committed(committed["loop_gain"])
        self.back_end.load_committed(committed)
        if after_edge is not None:
            self.marker_edge = (after_edge, mask)
            return
        target = self.words if word is None else int(word)
        if target < self.words:
            raise ValueError("marked word %d already pushed" % target)
        self.markers[target] = mask

    # DATA PATH
    def push_words(self, words):
        if not self.regs.enable:
            raise RuntimeError("push_words outside a run")
        if self.variant != C.VARIANT_S:
            raise NotImplementedError("variant A data path is not modelled")
        samples = unpack_adc(words)
        nwords = samples.shape[0]
        first = self.words
        marker = np.zeros(nwords, dtype=np.uint8)
        mask = np.zeros(nwords, dtype=np.int64)
        for word, value in list(self.markers.items()):
            if first <= word < first + nwords:
                marker[word - first] = 1
                mask[word - first] = value
                self.regs.commit_word = word & 0xFFFFFFFF
                self.regs.marker_request = 0
                self.marked_words.append(word)
                del self.markers[word]
        self.words += nwords
        self.regs.word_count = self.words & 0xFFFFFFFF

        cond = self.cond.run(samples, marker, mask)
        timing = self.timing.run(cond["y"], cond["defect"], marker, mask)
        bundles = self.back_end.run(cond["y"], cond["defect"], marker, mask, timing["phase_lock"])

        self._append_history(cond["defect"], timing)
        for key in self.bundles:
            source = bundles["bits"] if key == "nrz" else bundles[key]
            self.bundles[key] = np.concatenate([self.bundles[key], source])
        self.repairs.extend(bundles["repair"].tolist())
        self._apply_status()

        out = self._release_beats(self.words - 1 - OFFSET_BEAT)
        out["first_word"] = first
        out["dco"] = timing["dco"]
        out["freq_lock"] = timing["freq_lock"]
        out["phase_lock"] = timing["phase_lock"]
        out["defect"] = cond["defect"].astype(np.int64)
        out["clamp_min"] = timing["clamp_min"]
        out["clamp_max"] = timing["clamp_max"]
        out["sync_miss"] = timing["sync_miss"]
        return out

    def push_cycles(self, words, tready=None):
        """Variant A, see the module notes."""
        if not self.regs.enable:
            raise RuntimeError("push_cycles outside a run")
        if self.variant != C.VARIANT_A:
            raise ValueError("push_cycles drives a variant A model, use push_words")
        rows = unpack_adc(words).tolist()
        if tready is not None and len(tready) != len(rows):
            raise ValueError("%d tready values for %d edges" % (len(tready), len(rows)))
        first_edge = self.interp.edge_count + 1
        first = self.words
        self.fresh = []
        for row in rows:
            self.interp.edge(row)
        last_edge = self.interp.edge_count
        fresh = self.fresh
        count = len(fresh)

        # Back end on the new channel words
        y = np.array([item["y"] for item in fresh], dtype=np.int64).reshape(-1, C.NLANE)
        defect = np.array([item["defect"] for item in fresh], dtype=np.uint8)
        marker = np.array([item["marker"] for item in fresh], dtype=np.uint8)
        mask = np.array([item["mask"] for item in fresh], dtype=np.int64)
        lock = np.array([item["phase_lock"] for item in fresh], dtype=np.uint8)
        bundles = self.back_end.run(y, defect, marker, mask, lock)
        for key in self.bundles:
            source = bundles["bits"] if key == "nrz" else bundles[key]
            self.bundles[key] = np.concatenate([self.bundles[key], source])

        names = ("nco_step", "nco_corr", "freq_lock", "phase_lock", "clamp_min", "clamp_max",
                 "sync_miss", "integrator")
        out = {name: np.array([item[name] for item in fresh], dtype=np.int64) for name in names}
        out["defect"] = defect.astype(np.int64)
        out["word_edge"] = np.array([item["edge"] for item in fresh], dtype=np.int64)
        self.word_edge = np.concatenate([self.word_edge, out["word_edge"]])
        self.word_plock = np.concatenate([self.word_plock, out["phase_lock"]])
        self._append_history(defect, {name: out[name] for name in names if name in self.history}
                             | {"dco": out["nco_step"]})
        self.repairs.extend(bundles["repair"].tolist())

        # Clamp flags of the loop steps taken up to the last edge
        loaded = int(np.searchsorted(self.word_edge + EDGE_LOOP_A, last_edge, side="right"))
        if loaded > self.clamp_done:
            self.regs.clamp(
                self._history("clamp_min", self.clamp_done, loaded).any(),
                self._history("clamp_max", self.clamp_done, loaded).any(),
            )
            self.clamp_done = loaded
        self.regs.word_count = self.words & 0xFFFFFFFF

        out.update(self._release_beats_a(last_edge))
        self._status_edges_a(last_edge)
        out["first_edge"] = first_edge
        out["first_word"] = first
        out["count"] = count
        if tready is not None:
            out["axis"] = self.output_cycles(tready)
        return out

    def _channel_word(self, samples, edge):
        """ag_cond captures channel word n at run edge edge."""
        n = self.words
        marker = 0
        mask = 0
        if self.marker_edge is not None and edge > self.marker_edge[0]:
            self.markers[n] = self.marker_edge[1]
            self.marker_edge = None
        if n in self.markers:
            marker = 1
            mask = self.markers.pop(n)
            self.regs.commit_word = n & 0xFFFFFFFF
            self.regs.marker_request = 0
            self.marked_words.append(n)
        cond = self.cond.run([samples], np.array([marker], dtype=np.uint8), mask)
        y = cond["y"][0].tolist()
        defect = int(cond["defect"][0])
        result = self.timing.step(y, defect, marker, mask)
        self.words += 1
        result.update({"y": y, "defect": defect, "marker": marker, "mask": mask, "edge": edge})
        self.fresh.append(result)
        return result["nco_step"], result["nco_corr"]

    def _release_beats_a(self, last_edge):
        """Beats whose bundle reaches ag_out at run edges up to last_edge."""
        available = self.bundles["word"]
        if available.size == 0:
            beats = self._empty_beats()
            beats["beat_edge"] = np.zeros(0, dtype=np.int64)
            return beats
        arrival = self.word_edge[available + DECISION_LAG] + EDGE_BEAT_A
        count = int(np.searchsorted(arrival, last_edge, side="right"))
        taken = {key: value[:count] for key, value in self.bundles.items()}
        self.bundles = {key: value[count:] for key, value in self.bundles.items()}
        arrival = arrival[:count]
        words = taken["word"]

        # NOLOCK is tr_phase_lock in the cycle before the arrival edge
        shown = np.searchsorted(self.word_edge + EDGE_LOCK_A, arrival - 1, side="right") - 1
        plock = np.where(shown >= 0, self.word_plock[np.maximum(shown, 0)], 0)
        nrzi = self.nrzi.encode(taken["nrz"])
        tdata = pack_tdata(nrzi)
        tuser = pack_tuser(taken["defect"], 1 - plock, taken["marker"])
        if count:
            self.beats_out = int(words[-1]) + 1
        if taken["marker"].any():
            self.regs.marker_done()
        self.repair_edges.extend(arrival[taken["repair"] > 0].tolist())
        if self.keep_beats:
            for word, data, user, edge in zip(
                words.tolist(), tdata.tolist(), tuser.tolist(), arrival.tolist()
            ):
                self.arrived.append((data, user, word))
                self.arrival_edges.append(edge)
        return {
            "beat_word": words,
            "beat_edge": arrival,
            "tdata": tdata,
            "tuser": tuser,
            "nrz": taken["nrz"],
            "repair": taken["repair"],
        }

    def _status_edges_a(self, last_edge):
        """Status flags, counters, quality and snapshot of run edges up to
        last_edge, with one trace row per edge."""
        first = self.status_edge_done + 1
        if last_edge < first:
            return
        regs = self.regs
        edges = np.arange(first, last_edge + 1)
        captured = self.word_edge
        defect_word = np.searchsorted(captured + OFFSET_DEFECT, edges, side="right") - 1
        lock_word = np.searchsorted(captured + EDGE_LOCK_A, edges, side="right") - 1
        loop_word = np.searchsorted(captured + EDGE_LOOP_A, edges, side="right") - 1
        count_before = np.searchsorted(captured, edges, side="left")
        defect = self.history["defect"]
        freq = self.history["freq_lock"]
        phase = self.history["phase_lock"]
        rate = self.history["dco"]
        integrator = self.history["integrator"]
        miss_edges = set((captured[self.history["sync_miss"] > 0] + EDGE_LOOP_A).tolist())
        rate_init = regs.static["NCO_INIT"]

        # Quality words whose window step falls in these edges
        qual_stop = max(min(self.back_end.decided, captured.size - DECISION_LAG), self.qual_done)
        qual_edge = captured[self.qual_done + DECISION_LAG : qual_stop + DECISION_LAG] + OFFSET_QUAL_A
        power = self.back_end.error_power(self.qual_done, qual_stop).tolist()
        power_defect = self.back_end.word_defect(self.qual_done, qual_stop).tolist()
        qual_index = 0

        for index, edge in enumerate(edges.tolist()):
            before = regs.int_status
            regs.int_status = 0
            word = int(defect_word[index])
            flag_defect = int(defect[word]) if word >= 0 else 0
            word = int(lock_word[index])
            flags = (int(freq[word]), int(phase[word])) if word >= 0 else (0, 0)
            regs.status_edge(flag_defect, flags[0], flags[1], word_count=int(count_before[index]))
            if edge in miss_edges:
                regs.count("CNT_SYNC_MISS")
            while self.repair_edges and self.repair_edges[0] <= edge:
                self.repair_edges.popleft()
                regs.count("CNT_REPAIR")
            while qual_index < len(power) and qual_edge[qual_index] <= edge:
                if not power_defect[qual_index]:
                    regs.quality_word(power[qual_index])
                qual_index += 1

            if self.snap_edge is not None and self.snap_word is None:
                pending = int(np.searchsorted(captured + OFFSET_SNAP, self.snap_edge, side="left"))
                if pending < captured.size:
                    self.snap_word = pending
                    self.snap_edge = None
            if self.snap_word is not None and edge == captured[self.snap_word] + SNAP_DONE:
                regs.complete_snapshot(self.snapshot_at(self.snap_word))
                self.snap_word = None

            word = int(loop_word[index])
            self.trace.append(
                tuple(regs.counters[name] for name in C.COUNTERS)
                + (
                    regs.lock_words,
                    regs.qual_sum,
                    regs.qual_count,
                    regs.freq_lock | (regs.phase_lock << 1) | (regs.defect << 2),
                    int(rate[word]) if word >= 0 else rate_init,
                    int(integrator[word]) if word >= 0 else rate_init << 16,
                    regs.int_status,
                )
            )
            regs.int_status |= before

        self.qual_done += qual_index
        self.status_edge_done = last_edge
        if len(self.trace) > TRACE_EDGES + 4096:
            drop = len(self.trace) - TRACE_EDGES
            del self.trace[:drop]
            self.trace_base += drop

    def sample_positions(self):
        """Q.14 position of every channel sample of the run (variant A)."""
        return np.asarray(self.interp.positions, dtype=np.int64)

    def rms_timing_error(
        self, first_word, stop_word, enable_edge, period_fs=None, start_fs=0, channel=None
    ):
        return rms_timing_error(
            self.interp.positions, first_word, stop_word, enable_edge, period_fs, start_fs, channel
        )

    def push_words_lists(self, words):
        out = self.push_words(words)
        return (
            out["beat_word"].tolist(),
            out["tdata"].tolist(),
            out["tuser"].tolist(),
            out["dco"].tolist(),
        )

    def _append_history(self, defect, timing):
        new = {
            "defect": defect.astype(np.int64),
            "freq_lock": timing["freq_lock"],
            "phase_lock": timing["phase_lock"],
            "clamp_min": timing["clamp_min"],
            "clamp_max": timing["clamp_max"],
            "sync_miss": timing["sync_miss"],
            "dco": timing["dco"],
            "integrator": timing["integrator"],
        }
        for key, value in new.items():
            self.history[key] = np.concatenate([self.history[key], value])

    def _history(self, key, start, stop):
        base = self.history_base
        return self.history[key][start - base : stop - base]

    def _apply_status(self):
        """Status, sticky and interrupt events that are due."""
        regs = self.regs

        # Status flags, counters, quality and snapshot, edge by edge
        self._status_edges()

        # Clamp flags, from edge t(n) + 8
        start = self.status_done["clamp"]
        stop = max(self.words - OFFSET_DCO, start)
        if stop > start:
            regs.clamp(
                self._history("clamp_min", start, stop).any(),
                self._history("clamp_max", start, stop).any(),
            )
            self.status_done["clamp"] = stop

        # Keep only the history still needed for NOLOCK and status
        keep_from = min(
            self.status_done["defect"], self.status_done["lock"], self.status_done["clamp"],
            self.beats_out + NOLOCK_WORD,
        )
        drop = keep_from - self.history_base
        if drop > 4096:
            for key in self.history:
                self.history[key] = self.history[key][drop:]
            self.history_base = keep_from

    def _status_edges(self):
        """Edges up to the capture of the last pushed word. Edge e captures word e."""
        regs = self.regs
        first = self.edges
        stop = self.words
        if stop <= first:
            return
        base = max(first - OFFSET_SYNC_MISS, 0)
        defect = self._history("defect", base, stop).tolist()
        freq = self._history("freq_lock", base, stop).tolist()
        phase = self._history("phase_lock", base, stop).tolist()
        miss = self._history("sync_miss", base, stop).tolist()
        dco = self._history("dco", base, stop).tolist()
        integrator = self._history("integrator", base, stop).tolist()
        qual_first = max(first - OFFSET_QUAL, 0)
        qual_stop = max(stop - OFFSET_QUAL, 0)
        power = self.back_end.error_power(qual_first, qual_stop).tolist()
        power_defect = self.back_end.word_defect(qual_first, qual_stop).tolist()
        dco_init = regs.static["DCO_INIT"]

        for edge in range(first, stop):
            before = regs.int_status
            regs.int_status = 0

            word = edge - OFFSET_DEFECT
            flags = [defect[word - base] if word >= 0 else 0, 0, 0]
            word = edge - OFFSET_LOCK
            if word >= 0:
                flags[1] = freq[word - base]
                flags[2] = phase[word - base]
            regs.status_edge(flags[0], flags[1], flags[2], word_count=edge)

            word = edge - OFFSET_SYNC_MISS
            if word >= 0 and miss[word - base]:
                regs.count("CNT_SYNC_MISS")
            word = edge - OFFSET_REPAIR
            if word >= 0 and self.repairs[word]:
                regs.count("CNT_REPAIR")
            word = edge - OFFSET_QUAL
            if word >= 0 and not power_defect[word - qual_first]:
                regs.quality_word(power[word - qual_first])

            if self.snap_word is not None and edge == self.snap_word + SNAP_DONE:
                regs.complete_snapshot(self.snapshot_at(self.snap_word))
                self.snap_word = None

            word = edge - OFFSET_DCO
            self.trace.append(
                tuple(regs.counters[name] for name in C.COUNTERS)
                + (
                    regs.lock_words,
                    regs.qual_sum,
                    regs.qual_count,
                    regs.freq_lock | (regs.phase_lock << 1) | (regs.defect << 2),
                    dco[word - base] if word >= 0 else dco_init,
                    integrator[word - base] if word >= 0 else dco_init << 16,
                    regs.int_status,
                )
            )
            regs.int_status |= before

        self.edges = stop
        if len(self.trace) > TRACE_EDGES + 4096:
            drop = len(self.trace) - TRACE_EDGES
            del self.trace[:drop]
            self.trace_base += drop
        self.status_done["defect"] = max(stop - OFFSET_SYNC_MISS, 0)
        self.status_done["lock"] = self.status_done["defect"]

    # QUERIES BY EDGE AND WORD
    def state_at(self, edge):
        """Register values as read in the cycle after edge (edge e captures
        word e of the run), by TRACE_FIELDS name. EVENTS holds the interrupt
        bits set at that edge. CNT_DROP is not modelled here."""
        index = edge - self.trace_base
        if edge < 0 or index < 0 or index >= len(self.trace):
            return None
        return dict(zip(TRACE_FIELDS, self.trace[index]))

    def snapshot_at(self, word):
        """Copy that a snapshot of word n holds, by SNAP register name."""
        edge = word + OFFSET_SNAP
        if self.variant == C.VARIANT_A:
            if word < 0 or word >= self.word_edge.size:
                return None
            edge = int(self.word_edge[word]) + OFFSET_SNAP
        state = self.state_at(edge)
        if state is None:
            return None
        coef = self.back_end.live_coefficients(word, word + 1)[0]
        levels = self.back_end.live_levels(word, word + 1)[0]
        lock = [(state["STATUS"] >> bit) & 1 for bit in range(3)]
        scalars = [state[name] for name in C.SNAP_SCALARS]
        return snapshot_copy(
            word, coef, levels, state["DCO"], state["INTEG"], lock, scalars, self.regs.rate_bits
        )

    def _empty_beats(self):
        return {
            "beat_word": np.zeros(0, dtype=np.int64),
            "tdata": np.zeros(0, dtype=np.int64),
            "tuser": np.zeros(0, dtype=np.int64),
            "nrz": np.zeros((0, C.NLANE), dtype=np.uint8),
            "repair": np.zeros(0, dtype=np.uint8),
        }

    def _release_beats(self, last_word):
        """Beats of words up to last_word, in order, each released once."""
        available = self.bundles["word"]
        count = int(np.searchsorted(available, last_word, side="right"))
        if count == 0:
            return self._empty_beats()
        taken = {key: value[:count] for key, value in self.bundles.items()}
        self.bundles = {key: value[count:] for key, value in self.bundles.items()}
        words = taken["word"]
        lock_words = words + NOLOCK_WORD
        nolock = 1 - self.history["phase_lock"][lock_words - self.history_base]
        nrzi = self.nrzi.encode(taken["nrz"])
        tdata = pack_tdata(nrzi)
        tuser = pack_tuser(taken["defect"], nolock, taken["marker"])
        self.beats_out = int(words[-1]) + 1
        if taken["marker"].any():
            self.regs.marker_done()
        if self.keep_beats:
            for word, data, user in zip(words.tolist(), tdata.tolist(), tuser.tolist()):
                self.arrived.append((data, user, word))
        return {
            "beat_word": words,
            "tdata": tdata,
            "tuser": tuser,
            "nrz": taken["nrz"],
            "repair": taken["repair"],
        }

    # ADAPTATION RECORDS
    def live_coefficients(self, start=0, stop=None):
        """(n, 11) live coefficients c_i(n) that filter words start to stop - 1."""
        return self.back_end.live_coefficients(start, stop)

    def live_levels(self, start=0, stop=None):
        """(n, 16) live levels L_l(n) with which words start to stop - 1 are detected."""
        return self.back_end.live_levels(start, stop)

    def error_power(self, start=0, stop=None):
        """(n,) sum over the lanes of (y - v)^2 of the decided words from start on."""
        return self.back_end.error_power(start, stop)

    def word_defect(self, start=0, stop=None):
        """(n,) defect flag of the pushed words from start on."""
        return self.back_end.word_defect(start, stop)

    def decided_words(self):
        """Words whose decisions have reached the adaptation, 0 to n - 1."""
        return self.back_end.decided

    # OUTPUT POLICY
    def output_cycles(self, tready, arrive=None):
        tready = np.asarray(tready, dtype=bool)
        ncycle = tready.shape[0]
        out = {
            name: np.zeros(ncycle, dtype=np.int64)
            for name in ("tvalid", "tdata", "tuser", "accepted", "dropped")
        }
        out["tag"] = np.full(ncycle, -1, dtype=np.int64)
        by_edge = self.variant == C.VARIANT_A and arrive is None
        for c in range(ncycle):
            arriving = None
            if by_edge:
                self.policy_edge += 1
                wanted = bool(self.arrival_edges) and self.arrival_edges[0] == self.policy_edge
                if self.arrival_edges and self.arrival_edges[0] < self.policy_edge:
                    raise RuntimeError("beat of edge %d missed" % self.arrival_edges[0])
                if wanted:
                    self.arrival_edges.popleft()
                elif self.regs.enable and self.interp is not None and (
                    self.policy_edge > self.interp.edge_count
                ):
                    raise RuntimeError("edge %d of the run is not pushed yet" % self.policy_edge)
            else:
                wanted = bool(self.arrived) if arrive is None else bool(arrive[c])
            if wanted:
                if not self.arrived:
                    raise RuntimeError("beat arrives before the model has produced it")
                arriving = self.arrived.popleft()
            dropped = self.policy.edge(self.policy.accepted_last, arriving)
            out["dropped"][c] = dropped
            if dropped:
                self.regs.add_drops(1)
            accepted = False
            if self.policy.presented is not None:
                out["tvalid"][c] = 1
                out["tdata"][c], out["tuser"][c], out["tag"][c] = self.policy.presented
                accepted = bool(tready[c])
            out["accepted"][c] = accepted
            self.policy.accepted_last = accepted
        return out

    def present_sequence(self, accepted):
        pattern = iter(accepted)
        beats = []
        while self.arrived:
            arriving = self.arrived.popleft()
            before = self.policy.presentations
            if self.policy.edge(self.policy.accepted_last, arriving):
                self.regs.add_drops(1)
            if self.policy.presentations != before:
                tdata, tuser, word = self.policy.presented
                beats.append((word, tdata, tuser))
            if self.policy.presented is not None:
                self.policy.accepted_last = bool(next(pattern, True))
            else:
                self.policy.accepted_last = False
        return beats
