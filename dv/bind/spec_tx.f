formal/tmb_spec_ctx/tmb_spec_ctx_props.sv
dv/bind/tmb_spec_tx_bind.sv
