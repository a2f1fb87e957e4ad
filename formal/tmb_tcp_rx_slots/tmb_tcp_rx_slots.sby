# =============================================================================
# tmb_tcp_rx_slots.sby : reorder slot ownership of tmb_tcp_rx, full size
# =============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top tmb_tcp_rx_slots_top tmb_pkg.sv tmb_tcp_rx_pkg.sv tmb_tcp_rx_table.sv tmb_tcp_rx_decide.sv tmb_tcp_rx_drain.sv tmb_tcp_rx_aside.sv tmb_tcp_rx_hdr.sv tmb_tcp_rx_slots_props.sv tmb_tcp_rx_slots_top.sv
prep -top tmb_tcp_rx_slots_top
# Slot arrays become flops, and the receive sequence space is cut. The
# removal queue and the set-aside buffer are kept whole.
memory_map
cutpoint w:u_dut.h1_rx
prep -top tmb_tcp_rx_slots_top

[files]
../../rtl/tmb_pkg.sv
../../rtl/tcp_rx/tmb_tcp_rx_pkg.sv
../../rtl/tcp_rx/tmb_tcp_rx_table.sv
../../rtl/tcp_rx/tmb_tcp_rx_decide.sv
../../rtl/tcp_rx/tmb_tcp_rx_drain.sv
../../rtl/tcp_rx/tmb_tcp_rx_aside.sv
../../rtl/tcp_rx/tmb_tcp_rx_hdr.sv
tmb_tcp_rx_slots_props.sv
tmb_tcp_rx_slots_top.sv
