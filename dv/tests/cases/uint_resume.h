// Mailbox of uint_resume.nat, on top of the privilege probe and trap log
#ifndef UINT_RESUME_H
#define UINT_RESUME_H

#include "native.h"
#include "firmware_privilege.h"

// Fields of RECORD(0) beyond those of firmware_privilege.nat
enum {
  RECORD_CHECKPOINT_PC = 11,
  RECORD_A3,
  RECORD_A0,
  RECORD_RA,
  RECORD_CHECKPOINT_NATIVE
};

// Translation and lookup as native_setup() leaves them, plus the firmware
// vectors and profiling. Hot-target counting stays off until dbthot is set.
static inline void uint_resume_setup(void)
{
  native_setup();
  lod_csr_write(LOD_CSR_DBTHOT, 0);
  lod_csr_write(LOD_CSR_DBTUINTVEC, FIRMWARE_ENTRY);
  lod_csr_write(LOD_CSR_DBTFWVEC, FIRMWARE_EXCEPTION);
  lod_csr_write(LOD_CSR_DBTCTRL, NATIVE_DBTCTRL | LOD_DBTCTRL_PROFILE);
}

static inline void mailbox_clear(void)
{
  for (int i = 0; i < 48; i++) {
    MAILBOX[i] = 0;
  }
}

#endif
