#ifndef PCS_BOOT_H
#define PCS_BOOT_H

#include "../../sw/pcs_regs.h"

/* boot registers and codes, at the word indices of the specification where the register
   header does not give them yet */
#ifndef PCS_BOOT_STATUS_OFFSET
#define PCS_BOOT_STATUS_OFFSET (13u * 4u)
#endif
#ifndef PCS_BOOT_FUSE_OFFSET
#define PCS_BOOT_FUSE_OFFSET (14u * 4u)
#endif
#ifndef PCS_BOOT_REPAIR_OFFSET
#define PCS_BOOT_REPAIR_OFFSET (15u * 4u)
#endif
#ifndef PCS_BOOT_CYCLES_OFFSET
#define PCS_BOOT_CYCLES_OFFSET (104u * 4u)
#endif
#ifndef PCS_BOOT_RETIRED0_OFFSET
#define PCS_BOOT_RETIRED0_OFFSET (105u * 4u)
#endif
#ifndef PCS_BOOT_RETIRED1_OFFSET
#define PCS_BOOT_RETIRED1_OFFSET (106u * 4u)
#endif
#ifndef PCS_ROW_MAP_BASE
#define PCS_ROW_MAP_BASE (544u * 4u)
#endif
#ifndef PCS_ROW_MAP_STRIDE
#define PCS_ROW_MAP_STRIDE 4u
#endif

#ifdef PCS_CLASS_FUSE
#define BOOT_CLASS_FUSE ((int)PCS_CLASS_FUSE)
#else
#define BOOT_CLASS_FUSE 11
#endif
#ifdef PCS_ALARM_FUSE
#define BOOT_ALARM_FUSE ((int)PCS_ALARM_FUSE)
#else
#define BOOT_ALARM_FUSE 7
#endif
#define BOOT_PHASE_DONE 4u

#include "pcs_march.h"

/* a bank of the boot model, with its faults, table and CAM words as boot left them */
const march_bank_t *pcs_boot_bank(int bank);

#endif
