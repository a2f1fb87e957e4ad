// =============================================================================
// tmb_spec_tpl.sv : template store, host access and publish
// =============================================================================

module tmb_spec_tpl
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG,
    localparam int TEMPLATES = 1 << TPL_ID_W
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Host access
    input  logic                                          tpl_req_valid,
    input  tmb_tpl_req_t                                  tpl_req,
    output logic                                          tpl_rsp_valid,
    output tmb_tpl_rsp_t                                  tpl_rsp,
    // Admission read, served in every cycle
    input  logic                                          adm_rd,
    input  logic           [  TPL_ID_W-1:0]               adm_addr,
    output tmb_spec_desc_t                                adm_desc,
    output tmb_spec_fsum_t                                adm_fsum,
    // Builder read, first priority on the template RAM
    input  logic                                          bld_rd,
    input  logic           [TPL_ADDR_W-1:0]               bld_addr,
    output logic           [         255:0]               bld_data,
    // Template state
    output logic           [ TEMPLATES-1:0]               tpl_valid,
    input  logic           [  CONTEXTS-1:0]               ctx_live,
    input  logic           [  CONTEXTS-1:0][TPL_ID_W-1:0] ctx_tpl
);

  // ===========================================================================
  // Host sequencer states and descriptor words
  // ===========================================================================

  typedef enum logic [3:0] {
    H_IDLE,
    H_PLD_RD,
    H_PLD_DATA,
    H_PLD_WR,
    H_DSC_RD,
    H_DSC_DATA,
    H_SCAN_RD,
    H_SCAN_DATA,
    H_SCAN,
    H_COPY_A,
    H_COPY_B,
    H_RSP
  } host_state_e;

  localparam logic [4:0] W_CTRL = 5'd0;
  localparam logic [4:0] W_LAYOUT = 5'd1;
  localparam logic [4:0] W_FIELD = 5'd2;
  localparam logic [4:0] W_SUM = 5'd10;
  localparam logic [4:0] W_IN_USE = 5'd11;
  localparam logic [4:0] W_LAST = 5'd15;

  localparam logic [31:0] LAYOUT_MASK = 32'hFF7F_01FF;

  // The RAMs keep at least 256 rows, the depth of the macro, so a reduced
  // build with fewer sessions still maps them onto macros. The rows above
  // the address range are never used.
  localparam int MACRO_ROWS = 256;
  localparam int PLD_DEPTH = ((1 << TPL_ADDR_W) < MACRO_ROWS) ? MACRO_ROWS : (1 << TPL_ADDR_W);
  localparam int DSC_DEPTH = (TEMPLATES < MACRO_ROWS) ? MACRO_ROWS : TEMPLATES;
  localparam int PLD_AW = $clog2(PLD_DEPTH);
  localparam int DSC_AW = $clog2(DSC_DEPTH);

  // Host cycles from the request to the response, which bounds the APB wait
  // states at this figure plus two
  localparam int HOST_BOUND = 38;

  // Descriptor and field sums share one RAM word
  typedef struct packed {
    tmb_spec_fsum_t fsum;
    tmb_spec_desc_t desc;
  } tpl_entry_t;

  host_state_e                    state_q;
  // verilator lint_off UNUSEDSIGNAL
  tmb_tpl_req_t                   req_q;
  // verilator lint_on UNUSEDSIGNAL
  logic           [        255:0] word_q;
  tmb_spec_desc_t                 desc_q;
  tmb_spec_fsum_t                 fsum_q;
  logic           [         15:0] psum_q;
  logic                           overlap_q;
  logic                           publish_q;
  logic           [          1:0] scan_word_q;
  logic           [          1:0] scan_chunk_q;
  logic                           rsp_error_q;
  logic           [         31:0] rsp_data_q;
  logic           [TEMPLATES-1:0] valid_q;

  logic           [ TPL_ID_W-1:0] req_tpl;
  logic           [          2:0] in_use;
  logic                           locked;
  logic                           word_field;
  logic           [          2:0] field_index;

  assign req_tpl     = {req_q.session, req_q.tpl};
  assign tpl_valid   = valid_q;
  assign word_field  = (req_q.word >= W_FIELD) && (req_q.word < W_SUM);
  assign field_index = 3'(req_q.word - W_FIELD);

  // ===========================================================================
  // In-use count from the live contexts
  // ===========================================================================

  always_comb begin
    in_use = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_live[c] && (ctx_tpl[c] == req_tpl)) in_use = in_use + 3'd1;
    end
  end

  assign locked = valid_q[req_tpl] || (in_use != '0);

  // ===========================================================================
  // Payload RAM
  // ===========================================================================

  logic                  pld_ce;
  logic                  pld_we;
  logic [TPL_ADDR_W-1:0] pld_addr;
  logic [         255:0] pld_rdata;
  logic                  host_pld_want;
  logic                  host_pld_write;
  logic                  host_pld_go;
  logic [         255:0] merged_word;

  // Payload merge of one 32-bit word
  always_comb begin
    merged_word = word_q;
    merged_word[req_q.word[2:0]*32+:32] = req_q.wdata;
  end

  assign host_pld_want  = (state_q == H_PLD_RD) || (state_q == H_PLD_WR) || (state_q == H_SCAN_RD);
  assign host_pld_write = (state_q == H_PLD_WR);
  assign host_pld_go    = host_pld_want && !bld_rd;

  always_comb begin
    pld_ce = bld_rd || host_pld_want;
    pld_we = !bld_rd && host_pld_write;
    pld_addr = bld_rd ? bld_addr : {req_tpl, (state_q == H_SCAN_RD) ? scan_word_q : req_q.word[4:3]};
  end

  tmb_ram_sp #(
      .WIDTH(256),
      .DEPTH(PLD_DEPTH)
  ) u_payload_ram (
      .clk  (clk),
      .ce   (pld_ce),
      .we   (pld_we),
      .addr (PLD_AW'(pld_addr)),
      .wdata(merged_word),
      .rdata(pld_rdata)
  );

  assign bld_data = pld_rdata;

  // ===========================================================================
  // Descriptor RAM copies
  // ===========================================================================

  // Two copies hold the same entries. The host reads copy B and writes copy A
  // and then copy B, and admission reads whichever copy the host leaves free,
  // so neither side ever waits for the other.
  logic                      host_on_a;
  logic                      host_on_b;
  logic                      entry_a_ce;
  logic       [TPL_ID_W-1:0] entry_a_addr;
  logic                      entry_b_ce;
  logic                      entry_b_we;
  logic       [TPL_ID_W-1:0] entry_b_addr;
  tpl_entry_t                entry_wdata;
  tpl_entry_t                entry_a_rdata;
  tpl_entry_t                entry_b_rdata;
  tpl_entry_t                adm_entry;
  logic                      adm_from_a_q;
  logic                      adm_from_a_copy_q;

  assign host_on_a = (state_q == H_COPY_A);
  assign host_on_b = (state_q == H_DSC_RD) || (state_q == H_COPY_B);

  always_comb begin
    entry_a_ce = host_on_a || adm_rd;
    entry_a_addr = host_on_a ? req_tpl : adm_addr;
    entry_b_ce = host_on_b || (host_on_a && adm_rd);
    entry_b_we = (state_q == H_COPY_B);
    entry_b_addr = host_on_b ? req_tpl : adm_addr;
    entry_wdata.desc = desc_q;
    entry_wdata.fsum = fsum_q;
    if (publish_q) entry_wdata.desc.sum = psum_q;
  end

  tmb_ram_sp #(
      .WIDTH(256),
      .DEPTH(DSC_DEPTH)
  ) u_entry_a_ram (
      .clk  (clk),
      .ce   (entry_a_ce),
      .we   (host_on_a),
      .addr (DSC_AW'(entry_a_addr)),
      .wdata(entry_wdata),
      .rdata(entry_a_rdata)
  );

  tmb_ram_sp #(
      .WIDTH(256),
      .DEPTH(DSC_DEPTH)
  ) u_entry_b_ram (
      .clk  (clk),
      .ce   (entry_b_ce),
      .we   (entry_b_we),
      .addr (DSC_AW'(entry_b_addr)),
      .wdata(entry_wdata),
      .rdata(entry_b_rdata)
  );

  // The copy select drives 256 bits, so it has two flops of its own, each
  // serving half of the entry, apart from the host state. Synthesis merges
  // flops that share their input and reset value, so the copy resets to the
  // other value. No admission reads the RAM before the reset sweep ends.
  localparam int HALF = $bits(tpl_entry_t) / 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_from_a_q      <= 1'b1;
      adm_from_a_copy_q <= 1'b0;
    end else begin
      adm_from_a_q      <= !host_on_a;
      adm_from_a_copy_q <= !host_on_a;
    end
  end

  always_comb begin
    logic [$bits(tpl_entry_t)-1:0] bits_a;
    logic [$bits(tpl_entry_t)-1:0] bits_b;
    logic [$bits(tpl_entry_t)-1:0] bits;
    bits_a = entry_a_rdata;
    bits_b = entry_b_rdata;
    bits[HALF-1:0] = adm_from_a_q ? bits_a[HALF-1:0] : bits_b[HALF-1:0];
    bits[$bits(tpl_entry_t)-1:HALF] = adm_from_a_copy_q ? bits_a[$bits(tpl_entry_t)-1:HALF] :
        bits_b[$bits(tpl_entry_t)-1:HALF];
    adm_entry = tpl_entry_t'(bits);
  end
  assign adm_desc = adm_entry.desc;
  assign adm_fsum = adm_entry.fsum;

  // ===========================================================================
  // Layout check at publish
  // ===========================================================================

  logic layout_bad;

  always_comb begin
    logic [8:0] field_end;
    layout_bad = (desc_q.plen == '0) || (desc_q.plen > PLD_W'(CFG.template_bytes));
    for (int i = 0; i < FIELDS; i++) begin
      field_end = 9'(desc_q.field[i].offset) + 9'(desc_q.field[i].len_m1) + 9'd1;
      if (desc_q.mask[i]) begin
        if (field_end > 9'(desc_q.plen)) layout_bad = 1'b1;
        if (desc_q.comp_mode && (field_end > 9'(desc_q.comp_off))) layout_bad = 1'b1;
      end
    end
    if (desc_q.comp_mode) begin
      if (desc_q.comp_off[0]) layout_bad = 1'b1;
      if (9'(desc_q.comp_off) + 9'd2 > 9'(desc_q.plen)) layout_bad = 1'b1;
    end
  end

  // ===========================================================================
  // Publish scan, eight bytes per cycle
  // ===========================================================================

  function automatic logic [3:0][15:0] chunk_words(input logic [63:0] bytes);
    for (int w = 0; w < 4; w++) chunk_words[w] = {bytes[16*w+:8], bytes[16*w+8+:8]};
  endfunction

  logic           [63:0] chunk;
  logic           [63:0] chunk_pld;
  logic           [ 7:0] chunk_base;
  tmb_spec_fsum_t        fsum_next;
  logic           [15:0] psum_next;
  logic                  overlap_next;

  // The scan shifts the word down by one chunk per cycle, so the chunk needs
  // no select
  assign chunk      = word_q[63:0];
  assign chunk_base = {1'b0, scan_word_q, scan_chunk_q, 3'd0};

  always_comb begin
    logic [FIELDS-1:0][63:0] in_field;
    logic [7:0] offset;
    logic [7:0] field_last;
    logic [3:0] owners;
    chunk_pld    = '0;
    in_field     = '0;
    overlap_next = overlap_q;
    for (int j = 0; j < 8; j++) begin
      offset = chunk_base + 8'(unsigned'(j));
      owners = '0;
      if (offset < desc_q.plen) chunk_pld[j*8+:8] = chunk[j*8+:8];
      for (int i = 0; i < FIELDS; i++) begin
        field_last = 8'(desc_q.field[i].offset) + 8'(desc_q.field[i].len_m1);
        if (desc_q.mask[i] && (offset >= 8'(desc_q.field[i].offset)) && (offset <= field_last)) begin
          in_field[i][j*8+:8] = chunk[j*8+:8];
          owners = owners + 4'd1;
        end
      end
      if (owners > 4'd1) overlap_next = 1'b1;
    end
    // One carry-save tree per sum, with the words in network order
    psum_next = oc_sum6({psum_q, chunk_words(chunk_pld), 16'd0});
    for (int i = 0; i < FIELDS; i++) begin
      fsum_next[i] = oc_sum6({fsum_q[i], chunk_words(in_field[i]), 16'd0});
    end
  end

  // ===========================================================================
  // Host sequencer
  // ===========================================================================

  logic [1:0] last_word;

  assign last_word = 2'((desc_q.plen - 8'd1) >> 5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= H_IDLE;
      req_q         <= '0;
      valid_q       <= '0;
      rsp_error_q   <= 1'b0;
      rsp_data_q    <= '0;
      scan_word_q   <= '0;
      scan_chunk_q  <= '0;
      psum_q        <= '0;
      desc_q        <= '0;
      fsum_q        <= '0;
      overlap_q     <= 1'b0;
      publish_q     <= 1'b0;
      tpl_rsp_valid <= 1'b0;
      tpl_rsp       <= '0;
    end else begin
      tpl_rsp_valid <= 1'b0;
      case (state_q)
        H_IDLE: begin
          if (tpl_req_valid) begin
            req_q       <= tpl_req;
            rsp_error_q <= 1'b0;
            rsp_data_q  <= '0;
            publish_q   <= 1'b0;
            case (tpl_req.space)
              TPL_PAYLOAD:    state_q <= H_PLD_RD;
              TPL_DESCRIPTOR: state_q <= H_DSC_RD;
              default: begin
                rsp_error_q <= 1'b1;
                state_q     <= H_RSP;
              end
            endcase
          end
        end

        // Payload words
        H_PLD_RD: begin
          if (req_q.write && locked) begin
            rsp_error_q <= 1'b1;
            state_q     <= H_RSP;
          end else if (host_pld_go) begin
            state_q <= H_PLD_DATA;
          end
        end
        H_PLD_DATA: begin
          rsp_data_q <= pld_rdata[req_q.word[2:0]*32+:32];
          state_q    <= req_q.write ? H_PLD_WR : H_RSP;
        end
        H_PLD_WR: begin
          if (locked) begin
            rsp_error_q <= 1'b1;
            state_q     <= H_RSP;
          end else if (host_pld_go) begin
            state_q <= H_RSP;
          end
        end

        // Descriptor words, read from copy B in this cycle
        H_DSC_RD: begin
          state_q <= H_RSP;
          if (req_q.word > W_LAST) begin
            rsp_error_q <= 1'b1;
          end else if (req_q.word == W_CTRL) begin
            if (!req_q.write) begin
              rsp_data_q <= {31'd0, valid_q[req_tpl]};
            end else if (!req_q.wdata[0]) begin
              valid_q[req_tpl] <= 1'b0;
            end else begin
              publish_q <= 1'b1;
              state_q   <= H_DSC_DATA;
            end
          end else if (req_q.word == W_IN_USE) begin
            rsp_error_q <= req_q.write;
            rsp_data_q  <= req_q.write ? '0 : 32'(in_use);
          end else if (req_q.word > W_IN_USE) begin
            rsp_error_q <= 1'b1;
          end else if (req_q.write && ((req_q.word == W_SUM) || locked)) begin
            rsp_error_q <= 1'b1;
          end else begin
            state_q <= H_DSC_DATA;
          end
        end
        H_DSC_DATA: begin
          desc_q       <= entry_b_rdata.desc;
          fsum_q       <= publish_q ? '0 : entry_b_rdata.fsum;
          psum_q       <= '0;
          overlap_q    <= 1'b0;
          scan_word_q  <= '0;
          scan_chunk_q <= '0;
          if (req_q.word == W_LAYOUT) begin
            rsp_data_q <= entry_b_rdata.desc[31:0];
            if (req_q.write) desc_q[31:0] <= req_q.wdata & LAYOUT_MASK;
          end else if (word_field) begin
            rsp_data_q <= {
              21'd0,
              entry_b_rdata.desc.field[field_index].len_m1,
              1'b0,
              entry_b_rdata.desc.field[field_index].offset
            };
            if (req_q.write) desc_q.field[field_index] <= {req_q.wdata[10:8], req_q.wdata[6:0]};
          end else if (req_q.word == W_SUM) begin
            rsp_data_q <= {16'd0, entry_b_rdata.desc.sum};
          end
          if (publish_q) state_q <= H_SCAN_RD;
          else state_q <= req_q.write ? H_COPY_A : H_RSP;
        end

        // Publish
        H_SCAN_RD: begin
          if (layout_bad) begin
            rsp_error_q <= 1'b1;
            state_q     <= H_RSP;
          end else if (host_pld_go) begin
            state_q <= H_SCAN_DATA;
          end
        end
        H_SCAN_DATA: begin
          scan_chunk_q <= '0;
          state_q      <= H_SCAN;
        end
        H_SCAN: begin
          psum_q       <= psum_next;
          fsum_q       <= fsum_next;
          overlap_q    <= overlap_next;
          scan_chunk_q <= scan_chunk_q + 2'd1;
          if (scan_chunk_q == 2'd3) begin
            if (scan_word_q != last_word) begin
              scan_word_q <= scan_word_q + 2'd1;
              state_q     <= H_SCAN_RD;
            end else if (overlap_next) begin
              rsp_error_q <= 1'b1;
              state_q     <= H_RSP;
            end else begin
              state_q <= H_COPY_A;
            end
          end
        end

        // Entry write, copy A then copy B
        H_COPY_A: begin
          state_q <= H_COPY_B;
        end
        H_COPY_B: begin
          if (publish_q) valid_q[req_tpl] <= 1'b1;
          state_q <= H_RSP;
        end

        H_RSP: begin
          tpl_rsp_valid <= 1'b1;
          tpl_rsp.error <= rsp_error_q;
          tpl_rsp.rdata <= rsp_data_q;
          state_q       <= H_IDLE;
        end
        default: state_q <= H_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == H_PLD_DATA) || (state_q == H_SCAN_DATA)) word_q <= pld_rdata;
    if (state_q == H_SCAN) word_q <= word_q >> 64;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned host_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_cycles_q <= 0;
    else if (state_q == H_IDLE) host_cycles_q <= 0;
    else host_cycles_q <= host_cycles_q + 1;
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_req_valid |-> state_q == H_IDLE)
  else $error("tmb_spec_tpl: template request while busy");

  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_rsp_valid |=> !tpl_rsp_valid)
  else $error("tmb_spec_tpl: response longer than one cycle");

  a_host_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q != H_IDLE |-> host_cycles_q < unsigned'(HOST_BOUND))
  else $error("tmb_spec_tpl: template access past its bound");

  a_payload_wait_one :
  assert property (@(posedge clk) disable iff (!rst_n) host_pld_want && bld_rd |=> !bld_rd)
  else $error("tmb_spec_tpl: host payload access waited two cycles");

  a_copies_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_on_a && host_on_b))
  else $error("tmb_spec_tpl: host on both descriptor copies");

  a_no_write_locked_payload :
  assert property (@(posedge clk) disable iff (!rst_n) pld_we |-> !locked)
  else $error("tmb_spec_tpl: payload write to a valid or in-use template");

  a_no_write_locked_desc :
  assert property (@(posedge clk) disable iff (!rst_n) host_on_a && !publish_q |-> !locked)
  else $error("tmb_spec_tpl: descriptor write to a valid or in-use template");
`endif

endmodule
