rtl/tmb_pkg.sv
rtl/tmb_hdr_pkg.sv
-f rtl/common/common.f
-f rtl/host/host.f
-f rtl/spec_tx/spec_tx.f
-f rtl/tx_sched/tx_sched.f
-f rtl/tag/tag.f
-f rtl/mac/mac.f
-f rtl/rx_parse/rx_parse.f
-f rtl/tcp_rx/tcp_rx.f
-f rtl/tcp_state/tcp_state.f
-f rtl/timer/timer.f
-f rtl/retx_buf/retx_buf.f
-f rtl/ctl_proto/ctl_proto.f
rtl/top/tmb_top.sv
