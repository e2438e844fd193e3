#include "../../model/rc.h"

#ifdef __cplusplus
extern "C" {
#endif

static rate_control state;

void rc_dpi_start(int enable, long long target, int qp, int qp_min, int qp_max, int strength,
                  int width_mbs, int height_mbs) {
  rc_settings settings = {enable, (uint32_t)target, qp, qp_min, qp_max, strength, 0};

  rc_frame_start(&state, &settings, width_mbs, height_mbs);
}

int rc_dpi_qp(int addr, int activity) { return rc_macroblock_qp(&state, addr, activity); }

int rc_dpi_bits(int addr, int bits) { return rc_add_bits(&state, addr, bits); }

int rc_dpi_row_qp(int row) { return rc_row_qp(&state, row); }

#ifdef __cplusplus
}
#endif
