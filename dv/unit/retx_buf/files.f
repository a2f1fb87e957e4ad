rtl/tmb_pkg.sv
rtl/tmb_hdr_pkg.sv
rtl/common/tmb_sess_table.sv
rtl/mem/tmb_ram_sp.sv
rtl/macros/fakeram7_256x256.sv
-f rtl/retx_buf/retx_buf.f
dv/unit/retx_buf/tb_retx_buf.sv
