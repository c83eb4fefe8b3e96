[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top iv_group_checker_formal iv_pkg.sv iv_tmr_reg.sv iv_group_checker.sv iv_group_checker_formal.sv
prep -top iv_group_checker_formal

[files]
rtl/iv_pkg.sv
rtl/iv_tmr_reg.sv
rtl/iv_group_checker.sv
tests/formal/group_checker/iv_group_checker_formal.sv
