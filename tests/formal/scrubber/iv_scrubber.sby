[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top iv_scrubber_formal iv_pkg.sv iv_scrubber.sv iv_scrubber_formal.sv
prep -top iv_scrubber_formal

[files]
rtl/iv_pkg.sv
rtl/iv_scrubber.sv
tests/formal/scrubber/iv_scrubber_formal.sv
