rtl/tcp_rx/tmb_tcp_rx_pkg.sv
rtl/tcp_rx/tmb_tcp_rx_table.sv
rtl/tcp_rx/tmb_tcp_rx_decide.sv
rtl/tcp_rx/tmb_tcp_rx_drain.sv
rtl/tcp_rx/tmb_tcp_rx_aside.sv
rtl/tcp_rx/tmb_tcp_rx_hdr.sv
rtl/tcp_rx/tmb_tcp_rx_mover.sv
rtl/tcp_rx/tmb_tcp_rx.sv
