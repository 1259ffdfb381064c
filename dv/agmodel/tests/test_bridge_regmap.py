import os
import sys

import pytest

from agmodel import constants as C

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "dpi"))
import ag_tb_bridge as bridge  # noqa: E402

READ, WRITE = 0, 1


def entries(variant):
    values = bridge.reg_map([variant])
    return [tuple(values[i : i + 3]) for i in range(0, len(values), 3)]


def answers(variant, accesses):
    args = [variant]
    for access in accesses:
        args.extend(access)
    values = bridge.reg_sequence(args)
    return [tuple(values[i : i + 2]) for i in range(0, len(values), 2)]


def test_map_lists_every_register_once():
    expected = set(C.REG.values())
    for prefix, count in C.REG_ARRAY.items():
        expected.update(C.REG[prefix + "0"] + 4 * i for i in range(count))
    for variant in (C.VARIANT_S, C.VARIANT_A):
        addresses = [address for address, _, _ in entries(variant)]
        assert addresses == sorted(expected)


def test_map_marks_writable_registers_and_the_enable_bit():
    table = {address: (writable, start) for address, writable, start in entries(C.VARIANT_S)}
    assert table[0x010] == (1, 0x1)
    for address in (0x000, 0x008, 0x018, 0x030, 0x084, 0x300, 0x380, 0x3A8):
        assert table[address] == (0, 0), hex(address)
    for address in (0x014, 0x034, 0x040, 0x044, 0x050, 0x05C, 0x080, 0x100, 0x12C, 0x228, 0x27C):
        assert table[address] == (1, 0), hex(address)
    assert table[0x284] == (1, 0)


def test_reads_after_reset():
    accesses = [
        (READ, 0x000, 0, 0),
        (READ, 0x284, 0, 0),
        (READ, 0x214, 0, 0),
        (READ, 0x240, 0, 0),
        (READ, 0x00C, 0, 0),
        (READ, 0x285, 0, 0),
        (READ, 0x3AC, 0, 0),
        (READ, 0x014, 0, 0),
    ]
    outcomes = [(0x41475052, 0), (0x362, 0), (128, 0), (0xC0, 0), (0, 1), (0, 1), (0, 1), (0, 0)]
    assert answers(C.VARIANT_S, accesses) == outcomes
    assert answers(C.VARIANT_S, [(READ, 0x008, 0, 0)]) == [(0x0100B400, 0)]
    assert answers(C.VARIANT_A, [(READ, 0x008, 0, 0)]) == [(0x0100B401, 0)]


def test_state_carries_from_access_to_access():
    accesses = [
        (WRITE, 0x284, 0xFFFFFFFF, 0b0001),
        (READ, 0x284, 0, 0),
        (WRITE, 0x286, 0, 0xF),
        (READ, 0x284, 0, 0),
        (WRITE, 0x000, 0, 0xF),
        (WRITE, 0x014, 0xF, 0xF),
        (READ, 0x018, 0, 0),
        (READ, 0x040, 0, 0),
        (WRITE, 0x040, 0xFFFFFFFF, 0xF),
        (READ, 0x040, 0, 0),
        (WRITE, 0x010, 0xFFFFFFFE, 0xF),
        (READ, 0x010, 0, 0),
    ]
    outcomes = [
        (0, 0),
        (0x3FF, 0),
        (0, 1),
        (0x3FF, 0),
        (0, 1),
        (0, 0),
        (0xF0, 0),
        (0x10, 0),
        (0, 0),
        (0, 0),
        (0, 0),
        (0, 0),
    ]
    assert answers(C.VARIANT_S, accesses) == outcomes


def test_take_while_disabled_fills_the_copy():
    accesses = [
        (WRITE, 0x104, 0x1234, 0xF),
        (WRITE, 0x050, 0xCAFEF00D, 0xF),
        (WRITE, 0x080, 1, 0xF),
        (READ, 0x084, 0, 0),
        (READ, 0x314, 0, 0),
        (READ, 0x384, 0, 0),
        (READ, 0x388, 0, 0),
        (READ, 0x394, 0, 0),
    ]
    outcomes = [(0, 0), (0, 0), (0, 0), (0x102, 0), (128, 0), (0x1234, 0), (0x12340000, 0)]
    outcomes.append((0xCAFEF00D, 0))
    assert answers(C.VARIANT_S, accesses) == outcomes


def test_a_run_start_is_refused():
    with pytest.raises(ValueError):
        answers(C.VARIANT_S, [(WRITE, 0x010, 1, 0x1)])
    with pytest.raises(ValueError):
        bridge.reg_sequence([C.VARIANT_S, READ, 0x000, 0])
