#include <stdint.h>

#include "../../model/pcs_secded.h"

uint64_t tte_campaign_encode(uint64_t data, unsigned addr) { return secded_encode(data, addr); }

int tte_campaign_decode(uint64_t word, unsigned addr, uint64_t *data) {
  secded_result_t result = secded_decode(word, addr);
  *data = result.data;
  return (int)result.state;
}
