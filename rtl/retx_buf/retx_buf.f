rtl/retx_buf/tmb_retx_pkg.sv
rtl/retx_buf/tmb_retx_bank.sv
rtl/retx_buf/tmb_retx_capture.sv
rtl/retx_buf/tmb_retx_reader.sv
rtl/retx_buf/tmb_retx_builder.sv
rtl/retx_buf/tmb_retx_tables.sv
rtl/retx_buf/tmb_retx_buf.sv
