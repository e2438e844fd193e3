#!/usr/bin/env bash
# mutant 3 changes only join_line, which alr_chroma calls at one place, so the function's
# equivalence before and after the change proves the mutant equivalent
exec "$(dirname "$0")/prove_module.sh" 3 join_line_probe rtl/pkg/alr_pkg.sv rtl/chroma/alr_chroma_pkg.sv \
  dv/mutants/equiv/join_line_probe.sv
