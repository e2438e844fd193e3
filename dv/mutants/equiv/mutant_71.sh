#!/usr/bin/env bash
# the extra pass writes o[8] to o[11], which lie outside the vector and are discarded
exec "$(dirname "$0")/prove_module.sh" 71 alr_rec_fwd rtl/pkg/alr_pkg.sv rtl/fd/alr_loop_pkg.sv \
  rtl/rec/alr_rec_pkg.sv rtl/rec/alr_rec_fwd.sv
