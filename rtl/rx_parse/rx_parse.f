rtl/rx_parse/tmb_rx_parse_pkg.sv
rtl/rx_parse/tmb_rx_hdr.sv
rtl/rx_parse/tmb_rx_tcp_opts.sv
rtl/rx_parse/tmb_rx_cam.sv
rtl/rx_parse/tmb_rx_ingress.sv
rtl/rx_parse/tmb_rx_dispatch.sv
rtl/rx_parse/tmb_rx_desc_queue.sv
rtl/rx_parse/tmb_rx_parse.sv
