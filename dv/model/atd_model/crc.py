def crc_register(bits, degree: int, poly: int, init: int) -> int:
    mask = (1 << degree) - 1
    top = degree - 1
    poly &= mask
    register = init & mask
    for bit in bits:
        feedback = ((register >> top) ^ int(bit)) & 1
        register = (register << 1) & mask
        if feedback:
            register ^= poly
    return register


def crc_passes(bits, degree: int, poly: int, init: int) -> bool:
    return crc_register(bits, degree, poly, init) == 0
