#!/usr/bin/env bash
# the extra pass writes col2_r[8], which lies outside the array and is discarded
exec "$(dirname "$0")/prove_module.sh" 67 alr_fd_satd rtl/pkg/alr_pkg.sv rtl/fd/alr_loop_pkg.sv \
  rtl/fd/alr_fd_pkg.sv rtl/fd/alr_fd_satd.sv
