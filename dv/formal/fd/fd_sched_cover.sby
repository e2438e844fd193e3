[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_loop_pkg.sv alr_fd_pkg.sv alr_fd_sched.sv fv_fd_sched.sv --top fv_fd_sched
prep -top fv_fd_sched

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/fd/alr_loop_pkg.sv
../../../rtl/fd/alr_fd_pkg.sv
../../../rtl/fd/alr_fd_sched.sv
fv_fd_sched.sv
