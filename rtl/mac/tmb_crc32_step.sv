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
  localparam int IN_W = CRC_W + DATA_W;
  localparam int MAX_BYTES = 8;
  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef logic [CRC_W-1:0][IN_W-1:0] crc_matrix_t;
  typedef crc_matrix_t [MAX_BYTES:1] crc_table_t;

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
  function automatic crc_table_t make_table();
    crc_table_t        table_out;
    logic       [31:0] response;
    for (int unsigned n = 1; n <= unsigned'(MAX_BYTES); n++) begin
      for (int unsigned j = 0; j < unsigned'(IN_W); j++) begin
        if (j < unsigned'(CRC_W)) begin
          response = crc_bits(32'(unsigned'(1)) << j, '0, n);
        end else begin
          response = crc_bits('0, 64'(unsigned'(1)) << (j - unsigned'(CRC_W)), n);
        end
        for (int unsigned i = 0; i < unsigned'(CRC_W); i++) begin
          table_out[n][i][j] = response[i];
        end
      end
    end
    return table_out;
  endfunction

  localparam crc_table_t TABLE = make_table();

  // ===========================================================================
  // XOR trees
  // ===========================================================================

  if (PRESHIFT) begin : g_preshift
    // The caller moves the n bytes to the top of the word behind 8 - n zero
    // bytes. Leading zero bytes leave a zero state at zero, so the data part
    // of the eight-byte table serves every count, and the count picks only
    // among the state parts, which come from crc_in alone. The complement is
    // taken on the state side, so no inverter follows the data tree on the
    // way to the FCS lanes.
    logic [MAX_BYTES:1][CRC_W-1:0] state_by_count;
    logic                          count_ok;
    logic [MAX_BYTES:1]            count_hot;
    logic [  CRC_W-1:0]            data_term;
    logic [  CRC_W-1:0]            state_term;

    for (genvar n = 1; n <= unsigned'(MAX_BYTES); n++) begin : g_count
      for (genvar i = 0; i < CRC_W; i++) begin : g_bit
        assign state_by_count[n][i] = ^(crc_in & TABLE[n][i][CRC_W-1:0]);
      end
    end

    for (genvar i = 0; i < CRC_W; i++) begin : g_data_bit
      assign data_term[i] = ^(data & TABLE[MAX_BYTES][i][IN_W-1:CRC_W]);
    end

    assign count_ok = (count != '0) && (count <= 4'(unsigned'(MAX_BYTES)));

    always_comb begin
      state_term = count_ok ? '0 : crc_in;
      for (int n = 1; n <= MAX_BYTES; n++) begin
        count_hot[n] = (count == 4'(unsigned'(n)));
        state_term   = state_term | ({CRC_W{count_hot[n]}} & state_by_count[n]);
      end
    end

    assign crc_out   = state_term ^ data_term;
    assign crc_out_n = ~state_term ^ data_term;
  end else begin : g_in_place
    logic [IN_W-1:0] in_vec;
    logic [MAX_BYTES:0][CRC_W-1:0] crc_by_count;

    assign in_vec = {data, crc_in};
    assign crc_by_count[0] = crc_in;

    for (genvar n = 1; n <= unsigned'(MAX_BYTES); n++) begin : g_count
      for (genvar i = 0; i < CRC_W; i++) begin : g_bit
        assign crc_by_count[n][i] = ^(in_vec & TABLE[n][i]);
      end
    end

    // Count select
    always_comb begin
      crc_out = crc_in;
      for (int n = 1; n <= MAX_BYTES; n++) begin
        if (count == 4'(unsigned'(n))) crc_out = crc_by_count[n];
      end
    end

    assign crc_out_n = ~crc_out;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Check value of the ASCII string 123456789 through the tables
  function automatic logic [31:0] check_value();
    logic [31:0] state;
    logic [IN_W-1:0] vector;
    state  = CRC_INIT;
    vector = {64'h3837_3635_3433_3231, state};
    for (int i = 0; i < CRC_W; i++) state[i] = ^(vector & TABLE[8][i]);
    vector = {56'h0, 8'h39, state};
    for (int i = 0; i < CRC_W; i++) state[i] = ^(vector & TABLE[1][i]);
    return ~state;
  endfunction

  if (check_value() != 32'hCBF4_3926) begin : g_table_check
    $error("tmb_crc32_step: tables fail the CRC-32 check value");
  end

endmodule
