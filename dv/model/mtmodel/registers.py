"""Register map: shadow layout, reset values, decoded configuration, table check."""

from dataclasses import dataclass

import numpy as np

from . import constants as k
from .datapath import conv_matrix

RESET_FIELD_STARTS = (0, 8, 20, 23, 27, 0, 35, 0, 0)

# Weights of each topology on the same 54 and 128 bytes
FILTERS_A = 8
FILTERS_B = 4
CONV_WEIGHTS_A = 216
DENSE_WEIGHTS_A = 512
CONV_WEIGHTS_B = 108
DENSE_WEIGHTS_B = 256
RESET_FIELD_ENABLES = (1, 1, 1, 1, 1, 0, 1, 0, 0)


def field_address(kind):
    """Address of the low byte of a field kind's table entry."""
    # The CRC and report entries cannot follow the payload's at 0x012E, which holds PAYLOAD_CAP.
    if kind == k.FIELD_CRC:
        return k.REG_CRC_FIELD
    if kind == k.FIELD_REPORT:
        return k.REG_REPORT_FIELD
    return k.REG_FIELD_BASE + 2 * kind


def _config_layout():
    layout = {}

    def put(address, mask, reset):
        layout[address] = (mask, reset & mask)

    put(k.REG_MODE, 0x07, 0)
    put(k.REG_LATENT_WIDTH, 0x0F, 5)
    put(k.REG_BC_N, 0x1F, 16)
    put(k.REG_OUT_LINKS, 0x0F, 4)
    put(k.REG_LINK_ENABLE_LO, 0xFF, 0xFF)
    put(k.REG_LINK_ENABLE_HI, 0x0F, 0x0F)
    put(k.REG_LOCK_N, 0x07, 3)
    put(k.REG_LOSS_N, 0x07, 4)
    put(k.REG_TAG_OFFSET, 0x0F, 0)
    put(k.REG_TRAIN_COUNT, 0xFF, 4)
    put(k.REG_HEADER, 0xFF, 0xA5)
    for byte in range(4):
        put(k.REG_IDLE_WORD + byte, 0xFF, 0x00)
        put(k.REG_TRAIN_WORD + byte, 0xFF, 0xAA)
    for kind in range(k.FIELD_COUNT):
        start = RESET_FIELD_STARTS[kind]
        high = (start >> 8) | (0x80 if RESET_FIELD_ENABLES[kind] else 0)
        put(field_address(kind), 0xFF, start)
        put(field_address(kind) + 1, 0x81, high)
    put(k.REG_PAYLOAD_CAP, 0xFF, 80)
    put(k.REG_PAYLOAD_CAP + 1, 0x01, 0)
    put(k.REG_AUTO_MAX_CELLS, 0x3F, 0)
    put(k.REG_PATTERN_SOURCE_LO, 0xFF, 0)
    put(k.REG_PATTERN_SOURCE_HI, 0x0F, 0)
    put(k.REG_PATTERN_LENGTH, 0x07, k.PATTERN_LENGTH_MAX)
    put(k.REG_PATTERN_SLIP, 0x1F, 0)
    put(k.REG_PATTERN_HEADER, 0x01, 1)
    for cell in range(k.CELLS):
        put(k.REG_GAIN_BASE + 2 * cell, 0xFF, 1024)
        put(k.REG_GAIN_BASE + 2 * cell + 1, 0x07, 1024 >> 8)
        put(k.REG_THRESH_BASE + 2 * cell, 0xFF, 4095)
        put(k.REG_THRESH_BASE + 2 * cell + 1, 0x0F, 4095 >> 8)
    for byte in range(54):
        put(k.REG_CONV_WEIGHT_BASE + byte, 0xFF, 0)
    for f in range(8):
        put(k.REG_CONV_SHIFT_BASE + f, 0x0F, 0)
    for byte in range(128):
        put(k.REG_DENSE_WEIGHT_BASE + byte, 0xFF, 0)
    for j in range(16):
        put(k.REG_DENSE_SCALE_BASE + j, 0x0F, 1)
        put(k.REG_DENSE_SHIFT_BASE + j, 0x0F, 0)
    return layout


CONFIG_LAYOUT = _config_layout()
CONFIG_RESET = {address: reset for address, (_, reset) in CONFIG_LAYOUT.items()}

# Read-write control registers outside the configuration
CONTROL_LAYOUT = {
    k.REG_COMMIT_TARGET_LO: 0xFF,
    k.REG_COMMIT_TARGET_HI: 0x0F,
    k.REG_SNAPSHOT_SOURCE: 0x01,
    k.REG_SNAPSHOT_TRIGGER: 0x7F,
    k.REG_SNAPSHOT_POST: 0x0F,
    k.REG_SNAPSHOT_CROSSING_LO: 0xFF,
    k.REG_SNAPSHOT_CROSSING_HI: 0x0F,
}


def decode_weights(data, count):
    codes = np.array(
        [(data[w // 4] >> (2 * (w % 4))) & 3 for w in range(count)], dtype=np.int64
    )
    return np.select([codes == 1, codes == 3], [1, -1], 0)


def decode_nibbles(data, count):
    """Topology B: weight w in byte w / 2 at bits 4 (w mod 2) + 3 to 4 (w mod 2), two's complement."""
    codes = np.array([(data[w // 2] >> (4 * (w % 2))) & 0xF for w in range(count)], dtype=np.int64)
    return np.where(codes >= 8, codes - 16, codes)


def encoder_weights(conv_bytes, dense_bytes, mode):
    """Convolution and dense weights as the mode reads the same bytes."""
    if mode in k.TOPOLOGY_B_MODES:
        return decode_nibbles(conv_bytes, CONV_WEIGHTS_B), decode_nibbles(dense_bytes, DENSE_WEIGHTS_B)
    return decode_weights(conv_bytes, CONV_WEIGHTS_A), decode_weights(dense_bytes, DENSE_WEIGHTS_A)


def _word(shadow, base):
    return sum(shadow[base + byte] << (8 * byte) for byte in range(4))


def table_fields(shadow):
    """Start bit and enable of each field kind."""
    fields = []
    for kind in range(k.FIELD_COUNT):
        low = shadow[field_address(kind)]
        high = shadow[field_address(kind) + 1]
        fields.append((low | ((high & 1) << 8), bool(high & 0x80)))
    return fields


def payload_cap(shadow):
    return shadow[k.REG_PAYLOAD_CAP] | ((shadow[k.REG_PAYLOAD_CAP + 1] & 1) << 8)


def mode_payload_width(mode, latent_width, bc_n, cap):
    if mode in k.LATENT_MODES:
        return 16 * latent_width
    if mode == k.MODE_THRESHOLD:
        return cap
    if mode == k.MODE_BEST_CHOICE:
        return 13 * bc_n
    if mode == k.MODE_SUPER_CELL:
        return 120
    if mode == k.MODE_REPEATER:
        return 336
    return None


def check_table(shadow, max_links):
    """CHECK_STATUS for a shadow copy: 0 when the commit may proceed."""
    mode = shadow[k.REG_MODE]
    latent_width = shadow[k.REG_LATENT_WIDTH]
    bc_n = shadow[k.REG_BC_N]
    out_links = shadow[k.REG_OUT_LINKS]
    lock_n = shadow[k.REG_LOCK_N]
    loss_n = shadow[k.REG_LOSS_N]
    auto_max_cells = shadow[k.REG_AUTO_MAX_CELLS]
    auto = mode in k.AUTO_MODES
    cap = payload_cap(shadow)
    fields = table_fields(shadow)
    status = 0

    if mode not in k.PROVIDED_MODES:
        status |= 1 << k.CHECK_MODE

    in_range = (
        3 <= latent_width <= 9
        and 1 <= bc_n <= 16
        and 1 <= out_links <= max_links
        and 1 <= lock_n <= 7
        and 2 <= loss_n <= 7
        and not (auto and auto_max_cells > k.AUTO_MAX_CELLS_LIMIT)
        and shadow[k.REG_PATTERN_LENGTH] <= k.PATTERN_LENGTH_MAX
    )
    if not in_range:
        status |= 1 << k.CHECK_SETTING

    spans = []
    for kind, (start, enabled) in enumerate(fields):
        width = cap if kind == k.FIELD_PAYLOAD else k.FIELD_WIDTHS[kind]
        if enabled:
            spans.append((start, start + width))
    for first in range(len(spans)):
        for second in range(first + 1, len(spans)):
            (a0, a1), (b0, b1) = spans[first], spans[second]
            if max(a0, b0) < min(a1, b1):
                status |= 1 << k.CHECK_OVERLAP
    if any(end > 32 * out_links for _, end in spans):
        status |= 1 << k.CHECK_OUTSIDE

    crc_start, crc_enabled = fields[k.FIELD_CRC]
    if crc_enabled and crc_start % k.CRC_ALIGN:
        status |= 1 << k.CHECK_CRC_START

    payload_ok = fields[k.FIELD_PAYLOAD][1]
    width = mode_payload_width(mode, latent_width, bc_n, cap)
    if width is not None and width > cap:
        payload_ok = False
    if mode == k.MODE_THRESHOLD:
        payload_ok = payload_ok and fields[k.FIELD_POINTER][1] and cap >= k.RECORD_EMPTY_BITS
    if mode in k.LATENT_MODES:
        payload_ok = payload_ok and fields[k.FIELD_MODE][1]
    if auto:
        longest = k.RECORD_EMPTY_BITS + k.RECORD_CODE_BITS * auto_max_cells
        payload_ok = payload_ok and fields[k.FIELD_FLAGS][1] and longest <= cap
    if not payload_ok:
        status |= 1 << k.CHECK_PAYLOAD
    return status


@dataclass(frozen=True, eq=False)
class Config:
    """One copy of every configuration field, decoded."""

    generation: int
    mode: int
    latent_width: int
    bc_n: int
    out_links: int
    link_enable: int
    lock_n: int
    loss_n: int
    tag_offset: int
    train_count: int
    header: int
    idle_word: int
    train_word: int
    fields: tuple
    payload_cap: int
    auto_max_cells: int
    gains: np.ndarray
    thresholds: np.ndarray
    conv_weights: np.ndarray
    conv_matrix: np.ndarray
    conv_shifts: np.ndarray
    dense_weights: np.ndarray
    dense_scales: np.ndarray
    dense_shifts: np.ndarray
    pattern_source: int = 0
    pattern_length: int = k.PATTERN_LENGTH_MAX
    pattern_slip: int = 0
    pattern_header: int = 1

    @property
    def pattern_entries(self):
        return 1 << self.pattern_length


def decode_config(shadow, generation):
    def pair(base, index):
        return shadow[base + 2 * index] | (shadow[base + 2 * index + 1] << 8)

    # The conv and dense groups keep only whether MODE is 5 or 7, and read the bytes that way.
    mode = shadow[k.REG_MODE]
    filters = FILTERS_B if mode in k.TOPOLOGY_B_MODES else FILTERS_A
    conv_bytes = [shadow[k.REG_CONV_WEIGHT_BASE + b] for b in range(54)]
    dense_bytes = [shadow[k.REG_DENSE_WEIGHT_BASE + b] for b in range(128)]
    conv_weights, dense_weights = encoder_weights(conv_bytes, dense_bytes, mode)
    return Config(
        generation=generation,
        mode=mode,
        latent_width=shadow[k.REG_LATENT_WIDTH],
        bc_n=shadow[k.REG_BC_N],
        out_links=shadow[k.REG_OUT_LINKS],
        link_enable=shadow[k.REG_LINK_ENABLE_LO] | (shadow[k.REG_LINK_ENABLE_HI] << 8),
        lock_n=shadow[k.REG_LOCK_N],
        loss_n=shadow[k.REG_LOSS_N],
        tag_offset=shadow[k.REG_TAG_OFFSET],
        train_count=shadow[k.REG_TRAIN_COUNT],
        header=shadow[k.REG_HEADER],
        idle_word=_word(shadow, k.REG_IDLE_WORD),
        train_word=_word(shadow, k.REG_TRAIN_WORD),
        fields=tuple(table_fields(shadow)),
        payload_cap=payload_cap(shadow),
        auto_max_cells=shadow[k.REG_AUTO_MAX_CELLS],
        gains=np.array([pair(k.REG_GAIN_BASE, i) for i in range(k.CELLS)], dtype=np.int64),
        thresholds=np.array([pair(k.REG_THRESH_BASE, i) for i in range(k.CELLS)], dtype=np.int64),
        conv_weights=conv_weights,
        conv_matrix=conv_matrix(conv_weights),
        conv_shifts=np.array([shadow[k.REG_CONV_SHIFT_BASE + f] for f in range(filters)], dtype=np.int64),
        dense_weights=dense_weights,
        dense_scales=np.array([shadow[k.REG_DENSE_SCALE_BASE + j] for j in range(16)], dtype=np.int64),
        dense_shifts=np.array([shadow[k.REG_DENSE_SHIFT_BASE + j] for j in range(16)], dtype=np.int64),
        pattern_source=shadow[k.REG_PATTERN_SOURCE_LO] | (shadow[k.REG_PATTERN_SOURCE_HI] << 8),
        pattern_length=shadow[k.REG_PATTERN_LENGTH],
        pattern_slip=shadow[k.REG_PATTERN_SLIP],
        pattern_header=shadow[k.REG_PATTERN_HEADER],
    )


RESET_CONFIG = decode_config(CONFIG_RESET, 0)
