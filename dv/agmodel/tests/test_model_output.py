import numpy as np

from agmodel import constants as C
from agmodel.output import (
    NrziEncoder,
    OutputPolicy,
    pack_tdata,
    presented_sequence,
    run_length_violations,
    unpack_tuser,
)

COMMIT = 1 << C.TU_COMMIT
DEFECT = 1 << C.TU_DEFECT


def _beats(count, tuser=None):
    tdata = np.arange(count) & 0xF
    tuser = np.zeros(count, dtype=np.int64) if tuser is None else np.asarray(tuser)
    return tdata, tuser


def test_nrzi_across_calls():
    encoder = NrziEncoder()
    first = encoder.encode([[0, 0, 1, 1], [1, 1, 0, 0]])
    second = encoder.encode([[0, 1, 1, 0]])
    assert first.tolist() == [[0, 0, 1, 0], [0, 0, 1, 0]]
    assert second.tolist() == [[0, 1, 0, 1]]
    assert pack_tdata([[1, 0, 0, 0], [0, 0, 0, 1]]).tolist() == [1, 8]
    encoder.reset()
    assert encoder.encode([[1, 1, 1, 1]]).tolist() == [[1, 0, 0, 0]]


def test_s_no_backpressure_every_beat_on_schedule():
    tdata, tuser = _beats(20)
    out = OutputPolicy(0).run(np.ones(20), tdata, tuser, np.ones(20))
    assert out["tvalid"].all()
    assert out["tag"].tolist() == list(range(20))
    assert out["dropped"].sum() == 0
    assert ((out["tuser"] >> C.TU_GAP) & 1).sum() == 0


def test_s_stall_drops_and_gap_on_schedule():
    tdata, tuser = _beats(12)
    tready = np.ones(12)
    tready[3:6] = 0  # beat 3 is held for cycles 3 to 5, accepted in cycle 6
    out = OutputPolicy(0).run(np.ones(12), tdata, tuser, tready)
    assert out["tag"].tolist() == [0, 1, 2, 3, 3, 3, 3, 7, 8, 9, 10, 11]
    assert out["dropped"].tolist() == [0, 0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0]
    fields = unpack_tuser(out["tuser"][7])
    assert fields["gap"] == 1 and fields["count"] == 3
    assert unpack_tuser(out["tuser"][8])["gap"] == 0
    # The held beat never changes while it waits
    assert len(set(out["tuser"][3:7].tolist())) == 1
    assert len(set(out["tdata"][3:7].tolist())) == 1


def test_s_dropped_commit_moves_to_next_presented_beat():
    tdata, tuser = _beats(10, [0, 0, 0, 0, COMMIT, 0, 0, 0, 0, 0])
    tuser = tuser | DEFECT * (np.arange(10) == 5)
    tready = np.ones(10)
    tready[3:6] = 0
    out = OutputPolicy(0).run(np.ones(10), tdata, tuser, tready)
    assert out["tag"][7] == 7
    fields = unpack_tuser(out["tuser"][7])
    assert fields["commit"] == 1 and fields["gap"] == 1 and fields["count"] == 3
    # DEFECT of the dropped beat 5 is lost
    assert fields["defect"] == 0
    assert sum(unpack_tuser(u)["commit"] for u in out["tuser"][out["accepted"] == 1]) == 1


def test_gap_count_saturates():
    count = 300
    tdata, tuser = _beats(count + 3)
    tready = np.zeros(count + 3)
    tready[0] = 1
    tready[count + 1 :] = 1
    out = OutputPolicy(0).run(np.ones(count + 3), tdata, tuser, tready)
    fields = unpack_tuser(out["tuser"][count + 2])
    assert out["dropped"].sum() == count
    assert fields["gap"] == 1 and fields["count"] == 255


def test_a_fifo_absorbs_four_then_drops():
    tdata, tuser = _beats(12)
    tready = np.ones(12)
    tready[2:9] = 0  # beat 2 held in cycles 2 to 8, accepted in cycle 9
    out = OutputPolicy(C.OUT_FIFO_DEPTH).run(np.ones(12), tdata, tuser, tready)
    # Beats 3 to 6 queue, beats 7 to 9 find the queue full
    assert out["dropped"].tolist() == [0] * 7 + [1, 1, 1] + [0] * 2
    assert out["tag"].tolist() == [0, 1] + [2] * 8 + [3, 4]
    assert out["tvalid"].all()


def test_a_gap_on_next_kept_beat():
    policy = OutputPolicy(C.OUT_FIFO_DEPTH)
    tdata, tuser = _beats(16)
    tready = np.ones(16)
    tready[0:8] = 0  # beat 0 accepted in cycle 8
    out = policy.run(np.ones(16), tdata, tuser, tready)
    more = policy.run(np.zeros(10), np.zeros(10), np.zeros(10), np.ones(10))
    tags = np.concatenate([out["tag"], more["tag"]])
    users = np.concatenate([out["tuser"], more["tuser"]])
    accepted = np.concatenate([out["accepted"], more["accepted"]])
    seen = [(int(t), int(u)) for t, u, a in zip(tags, users, accepted) if a]
    # Beats 1 to 4 queue, 5 to 8 are dropped, and the next kept beat (9)
    # carries the gap although 1 to 4 are presented after the drops
    assert [t for t, _ in seen] == [0, 1, 2, 3, 4] + list(range(9, 16))
    assert dict(seen)[9] >> C.TU_COUNT == 4
    assert (dict(seen)[9] >> C.TU_GAP) & 1
    assert all(not (dict(seen)[t] >> C.TU_GAP) & 1 for t in (1, 2, 3, 4, 10))


def test_disable_keeps_held_beat_and_clears_gap_state():
    policy = OutputPolicy(0)
    tdata, tuser = _beats(6, [0, 0, 0, 0, COMMIT, 0])
    tready = np.array([1, 1, 0, 0, 0, 0])
    first = policy.run(np.ones(6), tdata, tuser, tready)
    assert first["dropped"].sum() == 3
    policy.disable()
    # Idle cycles between runs, beat 2 still held
    idle = policy.run(np.zeros(3), np.zeros(3), np.zeros(3), np.zeros(3))
    assert idle["tvalid"].all() and (idle["tag"] == 2).all()
    # New run: its first beat arrives while beat 2 is still held
    tdata2 = np.array([9, 10, 11])
    second = policy.run(np.ones(3), tdata2, np.zeros(3), np.array([1, 1, 1]), [100, 101, 102])
    assert second["tag"].tolist() == [2, 101, 102]
    fields = unpack_tuser(second["tuser"][1])
    # Only the drop of the new run is counted, the moved COMMIT of the old
    # run is gone with the gap state
    assert fields["gap"] == 1 and fields["count"] == 1 and fields["commit"] == 0


def test_presented_sequence_matches_cycle_model():
    rng = np.random.default_rng(3)
    tdata = rng.integers(0, 16, size=200)
    tuser = rng.integers(0, 2, size=200) << C.TU_COMMIT
    pattern = rng.random(200) < 0.7
    beats, drops = presented_sequence(tdata, tuser, pattern)
    # In variant S a beat is presented in every cycle, so the handshake
    # outcomes are the tready values of consecutive cycles
    out = OutputPolicy(0).run(np.ones(200), tdata, tuser, pattern)
    distinct = []
    for c in range(200):
        if c == 0 or out["accepted"][c - 1]:
            distinct.append((int(out["tag"][c]), int(out["tdata"][c]), int(out["tuser"][c])))
    assert beats == distinct
    assert drops == out["dropped"].sum()
    assert len(beats) + drops == 200
    # Gap fields and moved COMMIT flags from the skipped word indices
    previous = -1
    for word, _, user in beats:
        skipped = range(previous + 1, word)
        fields = unpack_tuser(user)
        assert fields["gap"] == (len(skipped) > 0)
        assert fields["count"] == min(len(skipped), 255)
        commit = (int(tuser[word]) >> C.TU_COMMIT) & 1
        commit |= any((int(tuser[i]) >> C.TU_COMMIT) & 1 for i in skipped)
        assert fields["commit"] == commit
        previous = word


def test_run_length_rule_restarts_at_gap():
    assert run_length_violations([0b0011]) == [0]
    assert run_length_violations([0b1000, 0b0001]) == [1]
    gap = 1 << C.TU_GAP
    assert run_length_violations([0b1000, 0b0001], [0, gap]) == []
    assert run_length_violations([0b0101, 0b0100]) == []
