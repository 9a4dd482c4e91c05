"""CRC-4 of the command line frames"""

CRC_XOR = 0xF


def crc4(head, crc_xor=CRC_XOR):
    crc = 0
    for i in range(11, -1, -1):
        feedback = ((crc >> 3) ^ (head >> i)) & 1
        crc = ((crc << 1) & 0xF) ^ (0x3 if feedback else 0)
    return crc ^ crc_xor


def with_crc(head, crc_xor=CRC_XOR):
    return head << 4 | crc4(head, crc_xor)
