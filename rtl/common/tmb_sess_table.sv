// =============================================================================
// tmb_sess_table.sv : local copy of a per-session table
// =============================================================================

module tmb_sess_table
  import tmb_pkg::*;
#(
    parameter type T       = logic [7:0],
    parameter int  ENTRIES = SESSIONS,
    parameter int  LANES   = 1,
    parameter int  READS   = 1,
    parameter T    RESET   = T'('0)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [  LANES-1:0]               wr_valid,
    input  logic [  LANES-1:0][SESSION_W-1:0] wr_session,
    input  T     [  LANES-1:0]               wr_data,
    output T     [ENTRIES-1:0]               entries,
    input  logic [  READS-1:0][SESSION_W-1:0] rd_session,
    output T     [  READS-1:0]               rd_data
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  // Lanes are applied in index order, so the highest lane wins when two
  // lanes write one entry in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) entries[e] <= RESET;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (wr_valid[l]) entries[wr_session[l]] <= wr_data[l];
      end
    end
  end

  // ===========================================================================
  // Registered read ports
  // ===========================================================================

  // A read takes a write of the same session in the same cycle, highest lane
  // first, so a registered select never returns a value one write old.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < READS; r++) rd_data[r] <= RESET;
    end else begin
      for (int r = 0; r < READS; r++) begin
        rd_data[r] <= entries[rd_session[r]];
        for (int l = 0; l < LANES; l++) begin
          if (wr_valid[l] && (wr_session[l] == rd_session[r])) rd_data[r] <= wr_data[l];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    a_session_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[l] |-> 32'(wr_session[l]) < 32'(unsigned'(ENTRIES)))
    else $error("tmb_sess_table: write to a session outside the table");
  end

  for (genvar r = 0; r < READS; r++) begin : g_read_check
    a_read_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> rd_data[r] == entries[$past(rd_session[r])])
    else $error("tmb_sess_table: registered read differs from the entry");
  end
`endif

endmodule
