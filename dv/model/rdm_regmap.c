#include <string.h>

#include "../../sw/rdm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

// offsets of the software register header, for the testbench to check its own map against
int rdm_dpi_reg_offset(const char *name) {
  static const struct {
    const char *name;
    unsigned offset;
  } map[] = {
      {"ID", RDM_ID_OFFSET},
      {"BUILD", RDM_BUILD_OFFSET},
      {"CTRL", RDM_CTRL_OFFSET},
      {"COMMIT_STATUS", RDM_COMMIT_STATUS_OFFSET},
      {"IRQ_STATUS", RDM_IRQ_STATUS_OFFSET},
      {"IRQ_ENABLE", RDM_IRQ_ENABLE_OFFSET},
      {"LOCK", RDM_LOCK_OFFSET},
      {"FRONT_GEAR_STATE", RDM_FRONT_GEAR_STATE_OFFSET},
      {"FRONT_CTRL", RDM_FRONT_CTRL_OFFSET},
      {"FRONT_GEAR", RDM_FRONT_GEAR_OFFSET},
      {"TED_KP", RDM_TED_KP_OFFSET},
      {"TED_KI", RDM_TED_KI_OFFSET},
      {"TED_COMP", RDM_TED_COMP_OFFSET},
      {"TED_CTRL", RDM_TED_CTRL_OFFSET},
      {"MFILT_COEF_0", RDM_MFILT_COEF_OFFSET(0)},
      {"FRAME_UW_LO", RDM_FRAME_UW_LO_OFFSET},
      {"FRAME_UW_HI", RDM_FRAME_UW_HI_OFFSET},
      {"FRAME_LEN", RDM_FRAME_LEN_OFFSET},
      {"FRAME_MODE", RDM_FRAME_MODE_OFFSET},
      {"CNT_BASE", RDM_CNT_OFFSET(0)},
  };
  for (unsigned i = 0; i < sizeof(map) / sizeof(map[0]); i++)
    if (!strcmp(map[i].name, name)) return (int)map[i].offset;
  return -1;
}

#ifdef __cplusplus
}
#endif
