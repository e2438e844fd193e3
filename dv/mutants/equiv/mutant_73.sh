#!/usr/bin/env bash
# with eight or more bins queued both forms take eight lanes, and below eight both take the count
exec "$(dirname "$0")/prove_module.sh" 73 alr_se_byp_queue rtl/pkg/alr_pkg.sv rtl/se/alr_se_pkg.sv \
  rtl/se/alr_se_byp_queue.sv
