rtl/tmb_pkg.sv
rtl/tmb_hdr_pkg.sv
rtl/common/tmb_sess_ram.sv
rtl/mem/tmb_ram_sp.sv
rtl/mem/tmb_ram_1r1w.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
-f rtl/retx_buf/retx_buf.f
dv/unit/retx_buf/tb_retx_buf.sv
