[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top iv_scheduler_formal iv_pkg.sv iv_tmr_reg.sv iv_scheduler.sv iv_scheduler_formal.sv
prep -top iv_scheduler_formal

[files]
rtl/iv_pkg.sv
rtl/iv_tmr_reg.sv
rtl/iv_scheduler.sv
tests/formal/scheduler/iv_scheduler_formal.sv
