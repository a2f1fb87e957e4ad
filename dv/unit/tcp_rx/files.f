rtl/tmb_pkg.sv
rtl/common/tmb_fifo.sv
rtl/common/tmb_skid.sv
rtl/common/tmb_sess_table.sv
rtl/mem/tmb_ram_sp.sv
rtl/macros/fakeram7_256x256.sv
-f rtl/tcp_rx/tcp_rx.f
dv/unit/tcp_rx/tb_tcp_rx.sv
-f dv/bind/tcp_rx.f
