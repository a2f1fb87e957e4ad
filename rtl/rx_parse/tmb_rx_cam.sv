// =============================================================================
// tmb_rx_cam.sv : 4-tuple CAM in flops, compare then encode
// =============================================================================

module tmb_rx_cam
  import tmb_pkg::*;
  import tmb_rx_parse_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         wr_valid,
    input  tmb_cam_wr_t                  wr,
    input  logic                         lookup_valid,
    input  tmb_cam_key_t                 lookup_key,
    output logic                         result_valid,
    output logic                         result_hit,
    output logic         [SESSION_W-1:0] result_index
);

  localparam int ENTRIES = CFG.cam_entries;

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic         [ENTRIES-1:0] entry_valid_q;
  tmb_cam_key_t               entry_key_q   [ENTRIES];
  logic                       wr_valid_q;
  tmb_cam_wr_t                wr_q;

  // A write is registered at the port and applied one cycle later. The
  // session decode and the key reach all 64 entries across the unit, which
  // did not fit behind the port's input delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_q       <= '0;
    end else begin
      wr_valid_q <= wr_valid;
      if (wr_valid) wr_q <= wr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (wr_valid_q) begin
      entry_valid_q[wr_q.session] <= wr_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_q) begin
      entry_key_q[wr_q.session] <= '{
          peer_ip: wr_q.peer_ip,
          peer_port: wr_q.peer_port,
          local_port: wr_q.local_port
      };
    end
  end

  // ===========================================================================
  // Key, compare and encode stages
  // ===========================================================================

  logic                         key_valid_q;
  tmb_cam_key_t                 key_q;
  logic                         match_valid_q;
  logic         [  ENTRIES-1:0] match_q;
  logic         [  ENTRIES-1:0] match_d;
  logic         [SESSION_W-1:0] index_d;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) match_d[i] = entry_valid_q[i] && (entry_key_q[i] == key_q);
  end

  // Lowest matching entry
  always_comb begin
    index_d = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (match_q[i]) index_d = SESSION_W'(unsigned'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q   <= 1'b0;
      match_valid_q <= 1'b0;
      match_q       <= '0;
      result_valid  <= 1'b0;
      result_hit    <= 1'b0;
      result_index  <= '0;
    end else begin
      key_valid_q   <= lookup_valid;
      match_valid_q <= key_valid_q;
      match_q       <= match_d;
      result_valid  <= match_valid_q;
      result_hit    <= |match_q;
      result_index  <= index_d;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) key_q <= lookup_key;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_unique_match :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid_q |-> $onehot0(match_q))
  else $error("tmb_rx_cam: one 4-tuple matches two sessions");

  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> int'(wr.session) < ENTRIES)
  else $error("tmb_rx_cam: write beyond the last entry");
`endif

endmodule
