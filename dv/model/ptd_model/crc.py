# =============================================================================
# crc.py : non-reflected CRC over decision bits
# =============================================================================


def crc_register(bits, length, poly):
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    reg = 0
    for b in bits:
        feedback = ((reg & top) != 0) ^ bool(b)
        reg = (reg << 1) & mask
        if feedback:
            reg ^= poly
    return reg


def crc_check(bits, length, poly):
    return crc_register(bits, length, poly) == 0


def crc_attach(payload, length, poly):
    """Payload followed by its CRC, highest-order bit first."""
    reg = crc_register(payload, length, poly)
    return list(payload) + [(reg >> (length - 1 - i)) & 1 for i in range(length)]
