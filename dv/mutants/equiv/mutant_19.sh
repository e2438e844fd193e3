#!/usr/bin/env bash
# The extra pass reads entry_load at position WINDOW and writes entry_r[WINDOW]. A write through
# an index outside the array does nothing (IEEE 1800-2017, section 7.4.6), so whatever the read
# gives, no register changes. The arrays are read as plain registers for the same reason as in
# mutant_38.sh.
READ_OPTIONS=--no-implicit-memories exec "$(dirname "$0")/prove_module.sh" 19 alr_cabac_hpc_window \
  rtl/pkg/alr_pkg.sv rtl/cabac/alr_cabac_hpc_pkg.sv rtl/cabac/alr_cabac_hpc_window.sv
