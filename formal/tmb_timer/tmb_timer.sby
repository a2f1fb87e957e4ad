# =============================================================================
# tmb_timer.sby : bounded proof of tmb_timer expiry timing, reduced wheel
# =============================================================================

[tasks]
tick6
tick2

[options]
mode bmc
tick6: depth 20
tick2: depth 17

[engines]
abc bmc3

[script]
tick6: read_slang -D FORMAL -D SYNTHESIS -G SLOTS=2 -G MIN_TICK=6 -G HOLD=3 -G SESS_USED=2 -G MAX_DELAY=4 -G KINDS_USED=2 --top tmb_timer_props tmb_pkg.sv tmb_fifo.sv tmb_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tmb_timer.sv tmb_timer_props.sv
tick2: read_slang -D FORMAL -D SYNTHESIS -G SLOTS=2 -G MIN_TICK=2 -G HOLD=1 -G SESS_USED=2 -G MAX_DELAY=4 -G KINDS_USED=2 --top tmb_timer_props tmb_pkg.sv tmb_fifo.sv tmb_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tmb_timer.sv tmb_timer_props.sv
prep -top tmb_timer_props

[files]
../../rtl/tmb_pkg.sv
../../rtl/common/tmb_fifo.sv
../../rtl/mem/tmb_ram_1r1w.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/timer/tmb_timer.sv
tmb_timer_props.sv
