// =============================================================================
// tmb_retx_tables_wrap.sv : session table copies of the retransmit buffer
// =============================================================================

// tmb_retx_tables as tmb_retx_buf holds it. The pin comes from a builder flop
// and is a flop here too. The rcv_nxt select ends in the builder's header
// snapshot in the unit, so it ends in a flop here.
module tmb_retx_tables_wrap
  import tmb_pkg::*;
  import tmb_retx_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              ready,
    input  logic                              scfg_wr_valid,
    input  tmb_sess_cfg_wr_t                  scfg_wr,
    input  logic                              mirror_wr_valid,
    input  tmb_mirror_wr_t                    mirror_wr,
    input  logic              [RXM_LANES-1:0] rxm_wr_valid,
    input  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr,
    input  logic                              req_read,
    input  logic              [SESSION_W-1:0] req_session,
    input  logic                              pin_read_in,
    input  logic              [SESSION_W-1:0] pin_session_in,
    output tmb_retx_cfg_t                     req_cfg,
    output tmb_retx_mir_t                     req_mir,
    output logic              [    SEQ_W-1:0] req_rcv_nxt_q,
    output logic              [    SEQ_W-1:0] pin_una
);

  logic                 pin_read_q;
  logic [SESSION_W-1:0] pin_session_q;
  logic [    SEQ_W-1:0] req_rcv_nxt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_read_q    <= 1'b0;
      pin_session_q <= '0;
    end else begin
      pin_read_q    <= pin_read_in;
      pin_session_q <= pin_session_in;
    end
  end

  always_ff @(posedge clk) begin
    req_rcv_nxt_q <= req_rcv_nxt;
  end

  tmb_retx_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .req_read       (req_read),
      .req_session    (req_session),
      .req_cfg        (req_cfg),
      .req_mir        (req_mir),
      .req_rcv_nxt    (req_rcv_nxt),
      .pin_read       (pin_read_q),
      .pin_session    (pin_session_q),
      .pin_una        (pin_una)
  );

endmodule
