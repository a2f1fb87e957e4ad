rtl/host/tmb_host_pkg.sv
rtl/host/tmb_host_apb.sv
rtl/host/tmb_host_regs.sv
rtl/host/tmb_host_sess.sv
rtl/host/tmb_host_arp.sv
rtl/host/tmb_host_stats.sv
rtl/host/tmb_host_txfifo.sv
rtl/host/tmb_host_rxfifo.sv
rtl/host/tmb_host.sv
