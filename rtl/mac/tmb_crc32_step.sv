// =============================================================================
// tmb_crc32_step.sv : CRC-32 over up to eight bytes
// =============================================================================

module tmb_crc32_step #(
    parameter bit PRESHIFT = 1'b0
) (
    input  logic [31:0] crc_in,
    input  logic [63:0] data,
    input  logic [ 3:0] count,
    output logic [31:0] crc_out,
    output logic [31:0] crc_out_n
);

  localparam int CRC_W = 32;
  localparam int DATA_W = 64;
  localparam int MAX_BYTES = 8;
  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef logic [CRC_W-1:0][DATA_W-1:0] data_matrix_t;
  typedef state_matrix_t [MAX_BYTES:1] state_table_t;

  // ===========================================================================
  // Constant tables
  // ===========================================================================

  // Reflected CRC-32, least significant bit of lane 0 first
  function automatic logic [31:0] crc_bits(logic [31:0] crc, logic [63:0] bytes, int unsigned n);
    logic [31:0] state;
    state = crc;
    for (int unsigned b = 0; b < n * 8; b++) begin
      state = (state >> 1) ^ ((state[0] ^ bytes[b]) ? POLY : '0);
    end
    return state;
  endfunction

  // Column j of each matrix is the response to input bit j
  function automatic state_table_t make_state_table();
    state_table_t        table_out;
    logic         [31:0] response;
    for (int unsigned n = 1; n <= unsigned'(MAX_BYTES); n++) begin
      for (int unsigned j = 0; j < unsigned'(CRC_W); j++) begin
        response = crc_bits(32'(unsigned'(1)) << j, '0, n);
        for (int unsigned i = 0; i < unsigned'(CRC_W); i++) begin
          table_out[n][i][j] = response[i];
        end
      end
    end
    return table_out;
  endfunction

  function automatic data_matrix_t make_data_table();
    data_matrix_t        table_out;
    logic         [31:0] response;
    for (int unsigned j = 0; j < unsigned'(DATA_W); j++) begin
      response = crc_bits('0, 64'(unsigned'(1)) << j, MAX_BYTES);
      for (int unsigned i = 0; i < unsigned'(CRC_W); i++) begin
        table_out[i][j] = response[i];
      end
    end
    return table_out;
  endfunction

  localparam state_table_t STATE = make_state_table();
  localparam data_matrix_t DATA = make_data_table();

  // ===========================================================================
  // XOR trees
  // ===========================================================================

  // The n data bytes are moved to the top of the word behind 8 - n zero
  // bytes. Leading zero bytes leave a zero state at zero, so one eight-byte
  // tree serves every count and the data meets only a byte shift on its way
  // in, while the count picks among the state trees. With PRESHIFT the caller
  // has moved the bytes already and passes zero bytes below them.
  logic [MAX_BYTES:0][CRC_W-1:0] state_by_count;
  logic [ DATA_W-1:0]            data_moved;
  logic [  CRC_W-1:0]            data_term;
  logic [  CRC_W-1:0]            state_term;
  logic                          count_ok;

  assign state_by_count[0] = crc_in;

  for (genvar n = 1; n <= unsigned'(MAX_BYTES); n++) begin : g_count
    for (genvar i = 0; i < CRC_W; i++) begin : g_bit
      assign state_by_count[n][i] = ^(crc_in & STATE[n][i]);
    end
  end

  // Byte shift and count select, as one AND-OR level behind a one-hot count
  logic [MAX_BYTES:1] count_hot;

  always_comb begin
    data_moved = PRESHIFT ? data : '0;
    state_term = count_ok ? '0 : crc_in;
    for (int n = 1; n <= MAX_BYTES; n++) begin
      count_hot[n] = (count == 4'(unsigned'(n)));
      if (!PRESHIFT) begin
        data_moved = data_moved | ({DATA_W{count_hot[n]}} & (data << (8 * (MAX_BYTES - n))));
      end
      state_term = state_term | ({CRC_W{count_hot[n]}} & state_by_count[n]);
    end
  end

  for (genvar i = 0; i < CRC_W; i++) begin : g_data_bit
    assign data_term[i] = ^(data_moved & DATA[i]);
  end

  // The complement is taken on the state side, so no inverter follows the
  // data tree on the way to the FCS lanes
  assign count_ok  = (count != '0) && (count <= 4'(unsigned'(MAX_BYTES)));
  assign crc_out   = state_term ^ data_term;
  assign crc_out_n = ~state_term ^ data_term;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Check value of the ASCII string 123456789 through the tables, the last
  // byte moved to the top of the word
  function automatic logic [31:0] check_value();
    logic [31:0] state;
    logic [31:0] next;
    logic [63:0] bytes;
    state = CRC_INIT;
    bytes = 64'h3837_3635_3433_3231;
    for (int i = 0; i < CRC_W; i++) next[i] = ^(state & STATE[8][i]) ^ ^(bytes & DATA[i]);
    state = next;
    bytes = {8'h39, 56'h0};
    for (int i = 0; i < CRC_W; i++) next[i] = ^(state & STATE[1][i]) ^ ^(bytes & DATA[i]);
    return ~next;
  endfunction

  if (check_value() != 32'hCBF4_3926) begin : g_table_check
    $error("tmb_crc32_step: tables fail the CRC-32 check value");
  end

endmodule
