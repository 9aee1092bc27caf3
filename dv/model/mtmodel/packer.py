"""Output frame: packing table, training frames and the encoder payload."""

from . import constants as k


def training_frames(tokens):
    """Per token, whether its frame is a training frame."""
    remaining = 0
    training = []
    for token in tokens:
        if token.command == k.FCMD_OUT_LINK_RESET:
            remaining = token.config.train_count
        training.append(remaining > 0)
        if remaining:
            remaining -= 1
    return training


def encoder_payload(latents, latent_width):
    payload = 0
    for j, latent in enumerate(latents):
        payload |= int(latent) << (j * latent_width)
    return payload


def frame_crc(frame, links):
    """CRC-16 of frame bits 32 x links - 1 down to 0, taken bit by bit from the top."""
    remainder = k.CRC_INIT
    for bit in range(32 * links - 1, -1, -1):
        feedback = ((remainder >> 15) ^ (frame >> bit)) & 1
        remainder = (remainder << 1) & 0xFFFF
        if feedback:
            remainder ^= k.CRC_POLY
    return remainder


def frame_words(config, max_links, fields, training):
    """fields maps a field kind to its value; the table of config places them."""
    idle = config.idle_word
    if training:
        return [config.train_word if link < config.out_links else idle for link in range(max_links)]

    links = min(config.out_links, max_links)
    frame = 0
    for link in range(max_links):
        frame |= idle << (32 * link)
    for kind, (start, enabled) in enumerate(config.fields):
        if not enabled:
            continue
        width = config.payload_cap if kind == k.FIELD_PAYLOAD else k.FIELD_WIDTHS[kind]
        value = fields.get(kind, 0)
        if start + width > 32 * links:
            raise AssertionError(f"field {kind} outside the enabled links in an active table")
        if value >> width:
            raise AssertionError(f"field {kind} value wider than its {width} bits")
        mask = ((1 << width) - 1) << start
        frame = (frame & ~mask) | ((value << start) & mask)

    # The CRC's own bits are still zero here, as its message takes them
    crc_start, crc_enabled = config.fields[k.FIELD_CRC]
    if crc_enabled:
        frame |= frame_crc(frame, links) << crc_start
    return [(frame >> (32 * link)) & 0xFFFFFFFF for link in range(max_links)]


def pack(token, max_links, link_error, zero_sum, sum_code, latents, training):
    """Frame of an encoder-mode token."""
    payload = encoder_payload(latents, token.config.latent_width)
    return pack_frame(token, max_links, link_error, zero_sum, sum_code, payload, training)


def frame_flags(token, link_error, zero_sum, truncation):
    """Error flags of a data frame, whether or not the table sends them."""
    return (
        (int(link_error) << k.FLAG_LINK)
        | (int(zero_sum) << k.FLAG_ZERO_SUM)
        | (int(truncation) << k.FLAG_TRUNCATION)
        | (int(token.strobe_error) << k.FLAG_STROBE)
    )


def pack_frame(token, max_links, link_error, zero_sum, sum_code, payload, training,
               truncation=False, pointer=k.POINTER_NONE, mode_code=None, report=0):
    """mode_code is the frame's mode field, MODE unless given."""
    config = token.config
    fields = {
        k.FIELD_HEADER: config.header,
        k.FIELD_TAG: token.crossing,
        k.FIELD_MODE: config.mode if mode_code is None else mode_code,
        k.FIELD_FLAGS: frame_flags(token, link_error, zero_sum, truncation),
        k.FIELD_SUM: sum_code,
        k.FIELD_POINTER: pointer,
        k.FIELD_PAYLOAD: payload,
        k.FIELD_REPORT: report,
    }
    return frame_words(config, max_links, fields, training)
