#include "pcs_secded.h"
#include "../../sw/pcs_regs.h"

/* columns from the check matrix tables of the ECC document */
const uint8_t secded_data_column[SECDED_DATA_BITS] = {
    0x07, 0x0b, 0x13, 0x23, 0x43, 0x0d, 0x15, 0x25, 0x45, 0x19, 0x29, 0x49,
    0x31, 0x51, 0x61, 0x0e, 0x16, 0x26, 0x46, 0x1a, 0x2a, 0x4a, 0x32, 0x52,
    0x62, 0x1c, 0x2c, 0x4c, 0x34, 0x54, 0x64, 0x38, 0x58, 0x68, 0x70, 0x1f,
    0x2f, 0x4f, 0x37, 0x57, 0x67, 0x3b, 0x5b, 0x6d, 0x79, 0x76, 0x7a, 0x7c};

const uint8_t secded_addr_column[SECDED_ADDR_BITS] = {
    0x09, 0x11, 0x21, 0x41, 0x0a, 0x12, 0x22, 0x42, 0x0c, 0x14, 0x24, 0x44, 0x78, 0x0f};

unsigned secded_check_bits(uint64_t data, unsigned addr) {
  unsigned check = 0;
  int bit;
  for (bit = 0; bit < SECDED_DATA_BITS; bit++) {
    if ((data >> bit) & 1u) {
      check ^= secded_data_column[bit];
    }
  }
  for (bit = 0; bit < SECDED_ADDR_BITS; bit++) {
    if ((addr >> bit) & 1u) {
      check ^= secded_addr_column[bit];
    }
  }
  return check;
}

uint64_t secded_encode(uint64_t data, unsigned addr) {
  data &= SECDED_DATA_MASK;
  return data | ((uint64_t)secded_check_bits(data, addr) << SECDED_DATA_BITS);
}

uint64_t secded_poison(uint64_t data, unsigned addr) {
  return secded_encode(data, addr) ^ ((uint64_t)SECDED_POISON_SYNDROME << SECDED_DATA_BITS);
}

secded_result_t secded_decode(uint64_t word, unsigned addr) {
  secded_result_t result;
  uint64_t data = word & SECDED_DATA_MASK;
  unsigned stored = (unsigned)(word >> SECDED_DATA_BITS) & 0x7Fu;
  unsigned syndrome = stored ^ secded_check_bits(data, addr);
  int bit;

  result.syndrome = syndrome;
  result.data = data;
  if (syndrome == 0) {
    result.state = PCS_STATE_CLEAN;
    return result;
  }
  if (syndrome == SECDED_POISON_SYNDROME) {
    result.state = PCS_STATE_POISONED;
    return result;
  }
  if ((syndrome & (syndrome - 1u)) == 0) {
    result.state = PCS_STATE_CORRECTED;
    return result;
  }
  for (bit = 0; bit < SECDED_DATA_BITS; bit++) {
    if (secded_data_column[bit] == syndrome) {
      result.state = PCS_STATE_CORRECTED;
      result.data = data ^ (1ull << bit);
      return result;
    }
  }
  result.state = PCS_STATE_UNCORRECTABLE;
  return result;
}

/* transparent test patterns of the interface specification: march background k with bit 54
   inverted where its weight is odd, and its inverse, which leaves check bit (k + 1) mod 7 */
uint64_t secded_tte_pattern(unsigned background, int inverse) {
  uint64_t pattern = 0;
  int bit;
  int weight = 0;
  for (bit = 0; bit < SECDED_DATA_BITS + SECDED_CHECK_BITS; bit++) {
    if (background != 0 && ((bit >> (background - 1u)) & 1)) {
      pattern |= 1ull << bit;
      weight++;
    }
  }
  if (weight & 1) {
    pattern ^= 1ull << (SECDED_DATA_BITS + SECDED_CHECK_BITS - 1);
  }
  if (inverse) {
    pattern = ~pattern & SECDED_WORD_MASK;
    pattern ^= 1ull << (SECDED_DATA_BITS + (background + 1u) % SECDED_CHECK_BITS);
  }
  return pattern;
}
