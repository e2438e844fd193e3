[tasks]
any
one_wide
two_wide

[options]
mode prove

[engines]
abc pdr

[script]
any: read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_loop_pkg.sv alr_fd_pkg.sv alr_fd_sched.sv fv_fd_sched.sv --top fv_fd_sched -G WIDTH=0
one_wide: read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_loop_pkg.sv alr_fd_pkg.sv alr_fd_sched.sv fv_fd_sched.sv --top fv_fd_sched -G WIDTH=1
two_wide: read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_loop_pkg.sv alr_fd_pkg.sv alr_fd_sched.sv fv_fd_sched.sv --top fv_fd_sched -G WIDTH=2
prep -top fv_fd_sched

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/fd/alr_loop_pkg.sv
../../../rtl/fd/alr_fd_pkg.sv
../../../rtl/fd/alr_fd_sched.sv
fv_fd_sched.sv
