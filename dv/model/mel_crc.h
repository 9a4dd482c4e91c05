/* CRC-4 of the command line frames */
#ifndef MEL_CRC_H
#define MEL_CRC_H

#define CRC_XOR 0xF

static inline int crc4(int data12) {
  int c = 0;
  for (int i = 11; i >= 0; i--) {
    int feedback = ((c >> 3) ^ (data12 >> i)) & 1;
    c = ((c << 1) & 0xF) ^ (feedback ? 0x3 : 0);
  }
  return c ^ CRC_XOR;
}

#endif
