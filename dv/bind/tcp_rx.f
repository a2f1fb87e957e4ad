formal/tmb_tcp_rx_slots/tmb_tcp_rx_slots_props.sv
dv/bind/tmb_tcp_rx_bind.sv
