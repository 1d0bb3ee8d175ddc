#include <stdint.h>

#include "../../../sw/pcs_regs.h"
#include "../../model/pcs_secded.h"

uint64_t tte_campaign_encode(uint64_t data, unsigned addr) { return secded_encode(data, addr); }

int tte_campaign_decode(uint64_t word, unsigned addr, uint64_t *data) {
  secded_result_t result = secded_decode(word, addr);
  *data = result.data;
  return (int)result.state;
}

uint64_t tte_campaign_pattern(unsigned background, int inverse) {
  return secded_tte_pattern(background, inverse);
}

/* the default transparent program, as the register header gives its reset values */
static const uint32_t default_elements[] = {
    PCS_TTE_ELEM_RESET_0, PCS_TTE_ELEM_RESET_1, PCS_TTE_ELEM_RESET_2, PCS_TTE_ELEM_RESET_3,
    PCS_TTE_ELEM_RESET_4, PCS_TTE_ELEM_RESET_5, PCS_TTE_ELEM_RESET_6,
};

unsigned tte_campaign_default_element(unsigned index) {
  if (index < sizeof(default_elements) / sizeof(default_elements[0])) {
    return default_elements[index];
  }
  return PCS_TTE_ELEM_RESET_UNUSED;
}

unsigned tte_campaign_default_ctrl(void) { return PCS_TTE_CTRL_RESET; }

unsigned tte_campaign_ctrl_field(unsigned value, int background_mask) {
  if (background_mask) {
    return (value >> PCS_TTE_CTRL_BG_MASK_SHIFT) & ((1u << PCS_TTE_CTRL_BG_MASK_WIDTH) - 1u);
  }
  return (value >> PCS_TTE_CTRL_LAST_SHIFT) & ((1u << PCS_TTE_CTRL_LAST_WIDTH) - 1u);
}
