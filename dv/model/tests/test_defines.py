"""The model's constants against the shared RTL header."""

import re
from pathlib import Path

import pytest

from mtmodel import constants as k
from mtmodel.registers import CONFIG_LAYOUT, RESET_CONFIG, RESET_FIELD_ENABLES, RESET_FIELD_STARTS

DEFS = Path(__file__).resolve().parents[3] / "rtl/include/mt_defs.vh"


def defines():
    values = {}
    for line in DEFS.read_text().splitlines():
        match = re.match(r"`define\s+(\w+)\s+(\S+)", line)
        if not match:
            continue
        text = match.group(2).replace("_", "")
        sized = re.fullmatch(r"(\d+)?'([bdh])([0-9a-fA-F]+)", text)
        if sized:
            values[match.group(1)] = int(sized.group(3), {"b": 2, "d": 10, "h": 16}[sized.group(2)])
        elif text.isdigit():
            values[match.group(1)] = int(text)
    return values


@pytest.fixture(scope="module")
def rtl():
    return defines()


def test_geometry_and_timing(rtl):
    assert rtl["MT_SLOT_CYCLES"] == k.SLOT_CYCLES
    assert rtl["MT_L"] == k.LATENCY
    assert rtl["MT_CROSSINGS"] == k.CROSSINGS
    assert rtl["MT_IN_LINKS"] == k.IN_LINKS
    assert rtl["MT_CELLS"] == k.CELLS
    positions = {
        "align": "MT_TP_ALIGN_CFG",
        "tag": "MT_TP_TAG_CFG",
        "calib": "MT_TP_CALIB",
        "select": "MT_TP_SELECT",
        "conv": "MT_TP_CONV",
        "dense": "MT_TP_DENSE",
        "pack": "MT_TP_PACK",
    }
    for group, name in positions.items():
        assert rtl[name] == k.GROUP_CYCLES[group], group


def test_fast_commands(rtl):
    assert rtl["MT_FCMD_IDLE"] == k.FCMD_IDLE
    assert rtl["MT_FCMD_CROSSING_RESET"] == k.FCMD_CROSSING_RESET
    assert rtl["MT_FCMD_ORBIT_RESET"] == k.FCMD_ORBIT_RESET
    assert rtl["MT_FCMD_IN_LINK_RESET"] == k.FCMD_IN_LINK_RESET
    assert rtl["MT_FCMD_OUT_LINK_RESET"] == k.FCMD_OUT_LINK_RESET


def test_modes(rtl):
    assert rtl["MT_MODE_ENCODER"] == k.MODE_ENCODER
    assert rtl["MT_MODE_THRESHOLD"] == k.MODE_THRESHOLD
    assert rtl["MT_MODE_BEST_CHOICE"] == k.MODE_BEST_CHOICE
    assert rtl["MT_MODE_STC"] == k.MODE_SUPER_CELL
    assert rtl["MT_MODE_REPEATER"] == k.MODE_REPEATER
    assert rtl["MT_MODE_ENCODER_B"] == k.MODE_ENCODER_B
    assert rtl["MT_MODE_AUTO"] == k.MODE_AUTO
    assert rtl["MT_MODE_AUTO_B"] == k.MODE_AUTO_B
    assert rtl["MT_FRAME_MODE_RECORD"] == k.FRAME_MODE_RECORD
    mask = rtl["MT_MODES_PROVIDED"]
    assert {mode for mode in range(8) if mask >> mode & 1} == set(k.PROVIDED_MODES)


def test_fixed_values(rtl):
    assert rtl["MT_ID_VALUE"] == k.ID_VALUE
    assert rtl["MT_REVISION_VALUE"] == k.REVISION_VALUE


def test_register_addresses(rtl):
    names = [name for name in rtl if name.startswith("MT_REG_")]
    assert len(names) > 30
    for name in names:
        model_name = "REG_" + name[len("MT_REG_"):]
        assert getattr(k, model_name) == rtl[name], name


def test_reset_values(rtl):
    assert rtl["MT_RST_LATENT_WIDTH"] == RESET_CONFIG.latent_width
    assert rtl["MT_RST_BC_N"] == RESET_CONFIG.bc_n
    assert rtl["MT_RST_OUT_LINKS"] == RESET_CONFIG.out_links
    assert rtl["MT_RST_LINK_ENABLE"] == RESET_CONFIG.link_enable
    assert rtl["MT_RST_LOCK_N"] == RESET_CONFIG.lock_n
    assert rtl["MT_RST_LOSS_N"] == RESET_CONFIG.loss_n
    assert rtl["MT_RST_TRAIN_COUNT"] == RESET_CONFIG.train_count
    assert rtl["MT_RST_HEADER"] == RESET_CONFIG.header
    assert rtl["MT_RST_IDLE_WORD"] == RESET_CONFIG.idle_word
    assert rtl["MT_RST_TRAIN_WORD"] == RESET_CONFIG.train_word
    assert rtl["MT_RST_PAYLOAD_CAP"] == RESET_CONFIG.payload_cap
    assert rtl["MT_RST_AUTO_MAX_CELLS"] == RESET_CONFIG.auto_max_cells
    assert rtl["MT_REC_EMPTY_W"] == k.RECORD_EMPTY_BITS
    assert 1 << rtl["MT_AUTO_MAX_W"] == CONFIG_LAYOUT[k.REG_AUTO_MAX_CELLS][0] + 1
    assert (RESET_CONFIG.gains == rtl["MT_RST_GAIN"]).all()
    assert (RESET_CONFIG.thresholds == rtl["MT_RST_THRESH"]).all()
    assert (RESET_CONFIG.dense_scales == rtl["MT_RST_DENSE_SCALE"]).all()
    starts = ["HEADER", "TAG", "MODE", "FLAGS", "SUM", "POINTER", "PAYLOAD", "CRC", "REPORT"]
    assert [rtl[f"MT_RST_START_{name}"] for name in starts] == list(RESET_FIELD_STARTS)
    enables = rtl["MT_RST_FIELD_ENABLE"]
    assert [enables >> kind & 1 for kind in range(rtl["MT_FIELDS"])] == list(RESET_FIELD_ENABLES)


def test_packing_table_and_crc(rtl):
    assert rtl["MT_FIELDS"] == k.FIELD_COUNT == len(k.FIELD_WIDTHS)
    names = ["HEADER", "TAG", "MODE", "FLAGS", "SUM", "POINTER", "PAYLOAD", "CRC", "REPORT"]
    assert [rtl[f"MT_FIELD_{name}"] for name in names] == list(range(k.FIELD_COUNT))
    assert rtl["MT_CRC_W"] == k.CRC_WIDTH == k.FIELD_WIDTHS[k.FIELD_CRC]
    assert rtl["MT_CRC_POLY"] == k.CRC_POLY
    assert rtl["MT_CRC_INIT"] == k.CRC_INIT
    assert rtl["MT_CRC_ALIGN"] == k.CRC_ALIGN
    checks = ["MODE", "SETTING", "OVERLAP", "OUTSIDE", "PAYLOAD", "CRC_START"]
    assert [rtl[f"MT_CHECK_{name}"] for name in checks] == [getattr(k, f"CHECK_{name}") for name in checks]
    assert rtl["MT_CHECK_STATUS_W"] == k.CHECK_CRC_START + 1


def test_frame_counters(rtl):
    flags = {"LINK": k.FLAG_LINK, "ZERO_SUM": k.FLAG_ZERO_SUM, "TRUNC": k.FLAG_TRUNCATION, "STROBE": k.FLAG_STROBE}
    for name, bit in flags.items():
        assert rtl[f"MT_FLAG_{name}"] == bit, name
    assert rtl["MT_FRAME_COUNTERS"] == len(k.FRAME_COUNTER_NAMES)
    assert 1 << rtl["MT_FRAME_COUNTER_W"] == k.FRAME_COUNTER_MAX + 1
    assert rtl["MT_FRAME_EVENT_DELAY"] == k.FRAME_COUNT_DELAY
    for index, name in enumerate(k.FRAME_COUNTER_NAMES):
        bit = rtl["MT_FRAME_CLEAR_" + name.replace("_FRAMES", "")]
        assert bit == index, name
        assert rtl[f"MT_REG_{name}_LO"] == k.FRAME_COUNTER_BASE + 2 * index
        assert rtl[f"MT_REG_{name}_HI"] == k.FRAME_COUNTER_BASE + 2 * index + 1


def test_upset_report(rtl):
    assert rtl["MT_REPORT_W"] == k.REPORT_WIDTH == k.FIELD_WIDTHS[k.FIELD_REPORT] == k.REPORT_REGIONS
    regions = ["CONFIG", "TIME", "ALIGN", "CONTROL"]
    assert [rtl[f"MT_REPORT_{name}"] for name in regions] == [getattr(k, f"REPORT_{name}") for name in regions]
    assert rtl["MT_REPORT_DELAY"] == k.REPORT_DELAY
    assert rtl["MT_TP_PAYLOAD"] == k.REPORT_TAKE
    assert rtl["MT_RESET_SETTLE"] == k.RESET_SETTLE
