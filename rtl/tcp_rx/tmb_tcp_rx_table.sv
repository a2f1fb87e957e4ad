// =============================================================================
// tmb_tcp_rx_table.sv : rcv_nxt table with decoded read ports
// =============================================================================

module tmb_tcp_rx_table
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
#(
    parameter type T     = tmb_rx_mirror_t,
    parameter int  LANES = RXM_LANES,
    parameter int  READS = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [    LANES-1:0]                wr_valid,
    input  logic [    LANES-1:0][SESSION_W-1:0] wr_session,
    input  T     [    LANES-1:0]                wr_data,
    output T     [ SESSIONS-1:0]                entries,
    input  logic [    READS-1:0][ SESSIONS-1:0] rd_line,
    output T     [    READS-1:0]                rd_data,
    input  logic [SESSION_W-1:0]                peek_session,
    output T                                    peek_data
);

  localparam int W = $bits(T);

  // ===========================================================================
  // Entries
  // ===========================================================================

  // Lanes are applied in index order, so the highest lane wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (wr_valid[l]) entries[wr_session[l]] <= wr_data[l];
      end
    end
  end

  // ===========================================================================
  // Columns
  // ===========================================================================

  logic [W-1:0][SESSIONS-1:0] column;

  for (genvar e = 0; e < SESSIONS; e++) begin : g_entry
    logic [W-1:0] flat;

    assign flat = entries[e];

    for (genvar b = 0; b < W; b++) begin : g_bit
      assign column[b][e] = flat[b];
    end
  end

  // ===========================================================================
  // Line-addressed read ports
  // ===========================================================================

  // The lines come from flops, and each bit is an AND-OR over the sessions.
  // A port reads the entries of its own cycle, which hold every write up to
  // the cycle before.
  for (genvar r = 0; r < READS; r++) begin : g_read
    logic [W-1:0] word;

    for (genvar b = 0; b < W; b++) begin : g_bit
      assign word[b] = |(column[b] & rd_line[r]);
    end

    assign rd_data[r] = T'(word);
  end

  // ===========================================================================
  // Peek port
  // ===========================================================================

  // The peek address comes from an input port late in the cycle. It is
  // decoded through pair lines, and the AND-OR ends in one register per
  // group of eight sessions (the last group may be short). Only the group of
  // the address can be nonzero, so peek_data is the OR of the group registers
  // and shows the entry of its address cycle without the write of that cycle.
  localparam int GROUP = (SESSIONS < 8) ? SESSIONS : 8;
  localparam int GROUPS = (SESSIONS + GROUP - 1) / GROUP;

  logic [SESSIONS-1:0]        peek_line;
  logic [  GROUPS-1:0][W-1:0] peek_part;
  logic [  GROUPS-1:0][W-1:0] peek_part_q;
  logic [       W-1:0]        peek_word;

  assign peek_line = session_lines(peek_session);

  for (genvar g = 0; g < GROUPS; g++) begin : g_peek_group
    localparam int FIRST = g * GROUP;
    localparam int SIZE = (SESSIONS - FIRST < GROUP) ? SESSIONS - FIRST : GROUP;

    for (genvar b = 0; b < W; b++) begin : g_bit
      assign peek_part[g][b] = |(column[b][FIRST+:SIZE] & peek_line[FIRST+:SIZE]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_part_q <= '0;
    end else begin
      peek_part_q <= peek_part;
    end
  end

  always_comb begin
    peek_word = '0;
    for (int g = 0; g < GROUPS; g++) peek_word = peek_word | peek_part_q[g];
  end

  assign peek_data = T'(peek_word);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar r = 0; r < READS; r++) begin : g_read_check
    a_line_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_line[r]))
    else $error("tmb_tcp_rx_table: read port addressed by more than one line");
  end

  T peek_expect;

  assign peek_expect = entries[peek_session];

  a_peek :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> peek_data == $past(peek_expect))
  else $error("tmb_tcp_rx_table: peek differs from the entry of its cycle");
`endif

endmodule
