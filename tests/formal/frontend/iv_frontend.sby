[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top iv_frontend_formal iv_pkg.sv iv_tmr_reg.sv iv_secded_enc.sv iv_fe_sat_counter.sv iv_frontend.sv iv_frontend_formal.sv
prep -top iv_frontend_formal

[files]
rtl/iv_pkg.sv
rtl/iv_tmr_reg.sv
rtl/iv_secded_enc.sv
rtl/iv_fe_sat_counter.sv
rtl/iv_frontend.sv
tests/formal/frontend/iv_frontend_formal.sv
