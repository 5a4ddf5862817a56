import pytest

from solmodel import LAYOUT, OKAY, RELEASE, ModelError, Reg, Table, TcamModel, bank_move, slot_write
from solmodel.scrub import CTRL_SETTLE, REPAIR_MARGIN

FULL80 = (1 << 80) - 1
BOUND = LAYOUT.scrub_bound + REPAIR_MARGIN


def started(config=LAYOUT):
    model = TcamModel(config)
    model.scrub_start(10)
    model.command(bank_move(1, 1, Table.R4), 0)
    return model


def plant(model, inject, row=6, cycles=(100, 110)):
    model.write_register(Reg.ERR_INJECT, inject)
    model.command(slot_write(2, Table.R4, 1, row, 0x123, FULL80, 0x42), 0, cycles=cycles)


def test_sweep_bound_scales_with_the_rows():
    assert RELEASE.scrub_bound == 20000
    assert LAYOUT.scrub_bound == 625


def test_scrub_registers_reset_and_write():
    model = TcamModel()
    assert model.read_register(Reg.SCRUB_CTRL).value == 0x3
    model.write_register(Reg.SCRUB_CTRL, 0xFFFFFFFC)
    assert model.read_register(Reg.SCRUB_CTRL).value == 0
    assert model.write_register(Reg.PARITY_ERR_SLOT, 1) == OKAY
    assert model.read_register(Reg.PARITY_ERR_SLOT).value == 0
    assert model.is_mapped(0x003C) and not model.is_mapped(0x002C)


def test_parity_error_is_open_until_the_bound():
    model = started()
    plant(model, 0x10)
    assert model.read_register(Reg.ERR_INJECT).value == 0
    early = model.read_register(Reg.PARITY_ERR_CNT, cycles=(200, 210))
    assert early.accepts(0, 0) and early.accepts(1, 0) and not early.accepts(2, 0)
    late = model.read_register(Reg.PARITY_ERR_CNT, cycles=(110 + BOUND, 120 + BOUND))
    assert late.accepts(1, 0) and not late.accepts(0, 0)
    assert model.read_register(Reg.PARITY_ERR_SLOT).value == (1 << 31) | 0x106
    assert model.read_register(Reg.IRQ_STATUS).value == 1 << 4
    assert model.scrub_settled()


def test_an_observed_repair_is_kept():
    model = started()
    plant(model, 0x10)
    model.observe(Reg.PARITY_ERR_CNT, 1, (300, 310))
    assert model.read_register(Reg.PARITY_ERR_SLOT, cycles=(320, 330)).value == (1 << 31) | 0x106
    model.write_register(Reg.PARITY_ERR_CNT, 0, w_cycle=400)
    assert model.read_register(Reg.PARITY_ERR_CNT, cycles=(500, 510)).value == 0


def test_a_clear_that_meets_an_open_event_is_refused():
    model = started()
    plant(model, 0x10)
    with pytest.raises(ModelError):
        model.write_register(Reg.PARITY_ERR_CNT, 0, w_cycle=300)


def test_a_stopped_sweep_finds_nothing():
    model = started()
    model.write_register(Reg.SCRUB_CTRL, 0x2, w_cycle=50)
    plant(model, 0x10, cycles=(100, 110))
    stopped = model.read_register(Reg.PARITY_ERR_CNT, cycles=(5000, 5010))
    assert stopped.accepts(0, 0) and not stopped.accepts(1, 0)
    model.write_register(Reg.SCRUB_CTRL, 0x3, w_cycle=6000)
    resumed = model.read_register(Reg.PARITY_ERR_CNT, cycles=(6000 + CTRL_SETTLE + BOUND, 7000 + BOUND))
    assert resumed.accepts(1, 0) and not resumed.accepts(0, 0)


def test_a_rewrite_retires_the_fault():
    model = started()
    plant(model, 0x10, cycles=(100, 110))
    model.command(slot_write(3, Table.R4, 1, 6, 0x124, FULL80, 0x43), 0, cycles=(120, 130))
    late = model.read_register(Reg.PARITY_ERR_CNT, cycles=(10000, 10010))
    assert late.accepts(0, 0) and late.accepts(1, 0)
    assert model.scrub_settled()


def test_shadow_faults():
    model = started()
    plant(model, 0x4, row=3)
    fixed = model.read_register(Reg.IRQ_STATUS, cycles=(110 + BOUND, 120 + BOUND))
    assert fixed.accepts(1 << 5, 0) and not fixed.accepts(0, 0)
    plant(model, 0x8, row=4, cycles=(2000, 2010))
    bad = model.read_register(Reg.SHADOW_ERR_CNT, cycles=(2010 + BOUND, 2020 + BOUND))
    assert bad.accepts(1, 0) and not bad.accepts(0, 0)
    assert model.read_register(Reg.SHADOW_ERR_SLOT).value == (1 << 31) | 0x104
    # The word stays bad, but its row is marked lost, so later passes count nothing
    again = model.read_register(Reg.SHADOW_ERR_CNT, cycles=(5000, 5010))
    assert again.accepts(1, 0) and not again.accepts(2, 0)
    model.write_register(Reg.SHADOW_ERR_CNT, 0, w_cycle=5100)
    assert model.read_register(Reg.SHADOW_ERR_CNT, cycles=(9000, 9010)).accepts(0, 0)


def test_shadow_injection_of_a_wide_entry_is_refused():
    model = started()
    model.command(bank_move(2, 0, Table.A4), 0)
    model.write_register(Reg.ERR_INJECT, 0x4)
    with pytest.raises(ModelError):
        model.command(slot_write(4, Table.A4, 0, 0, 0, 0, 1), 0)


def test_passes_have_a_floor_and_stop_with_the_sweep():
    model = started()
    bound = LAYOUT.scrub_bound
    floor = model.read_register(Reg.SCRUB_PASSES, cycles=(10 + 3 * bound, 20 + 3 * bound))
    assert floor.accepts(3, 0) and floor.accepts(40, 0) and not floor.accepts(2, 0)
    model.observe(Reg.SCRUB_PASSES, 40, (10 + 3 * bound, 20 + 3 * bound))
    model.write_register(Reg.SCRUB_CTRL, 0x2, w_cycle=5000)
    model.observe(Reg.SCRUB_PASSES, 41, (5100, 5110))
    held = model.read_register(Reg.SCRUB_PASSES, cycles=(9000, 9010))
    assert held.accepts(41, 0) and not held.accepts(42, 0)
    model.write_register(Reg.SCRUB_PASSES, 0, w_cycle=9100)
    assert model.read_register(Reg.SCRUB_PASSES, cycles=(9200, 9210)).accepts(0, 0)


def test_open_events_can_happen_in_any_order():
    model = started()
    plant(model, 0x10, row=2)
    plant(model, 0x4, row=3, cycles=(120, 130))
    status = model.read_register(Reg.IRQ_STATUS, cycles=(300, 310))
    for value in (0, 1 << 4, 1 << 5, 0x30):
        assert status.accepts(value, 0)
    model.observe(Reg.IRQ_STATUS, 1 << 5, (300, 310))
    assert model.read_register(Reg.PARITY_ERR_CNT, cycles=(320, 330)).accepts(0, 0)
    assert [event.done for event in model.scrub_events] == [False, True]
    model.observe(Reg.PARITY_ERR_CNT, 1, (340, 350))
    assert model.read_register(Reg.IRQ_STATUS, cycles=(360, 370)).value == 0x30
