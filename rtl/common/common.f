rtl/common/tmb_fifo.sv
rtl/common/tmb_skid.sv
rtl/common/tmb_sess_table.sv
rtl/common/tmb_sess_ram.sv
rtl/common/tmb_rst_sync.sv
rtl/mem/tmb_ram_sp.sv
rtl/mem/tmb_ram_1r1w.sv
