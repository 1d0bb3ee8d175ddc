#ifndef PCS_SECDED_H
#define PCS_SECDED_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SECDED_DATA_BITS 48
#define SECDED_CHECK_BITS 7
#define SECDED_ADDR_BITS 14
#define SECDED_DATA_MASK 0xFFFFFFFFFFFFull
#define SECDED_WORD_MASK 0x7FFFFFFFFFFFFFull
#define SECDED_POISON_SYNDROME 0x7Fu

typedef struct {
  unsigned state;
  unsigned syndrome;
  uint64_t data;
} secded_result_t;

extern const uint8_t secded_data_column[SECDED_DATA_BITS];
extern const uint8_t secded_addr_column[SECDED_ADDR_BITS];

unsigned secded_check_bits(uint64_t data, unsigned addr);
uint64_t secded_encode(uint64_t data, unsigned addr);
uint64_t secded_poison(uint64_t data, unsigned addr);
secded_result_t secded_decode(uint64_t word, unsigned addr);
uint64_t secded_tte_pattern(unsigned background, int inverse);

#ifdef __cplusplus
}
#endif

#endif
