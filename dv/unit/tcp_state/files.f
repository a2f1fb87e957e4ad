rtl/tmb_pkg.sv
rtl/tmb_hdr_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/tcp_state/tcp_state.f
dv/unit/tcp_state/tb_tcp_state.sv
