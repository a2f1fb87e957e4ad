rtl/tmb_pkg.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/mem/tmb_ram_1r1w.sv
rtl/common/tmb_sess_ram.sv
dv/unit/sess_ram/tb_sess_ram.sv
