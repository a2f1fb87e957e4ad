-f dv/bind/tcp_rx.f
-f dv/bind/spec_tx.f
