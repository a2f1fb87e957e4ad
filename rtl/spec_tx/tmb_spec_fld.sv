// =============================================================================
// tmb_spec_fld.sv : late-field registers and checksum deltas
// =============================================================================

module tmb_spec_fld
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG,
    parameter type fld_t = tmb_ord_fld_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Late-field channel
    input  logic                                            ord_fld_tvalid,
    input  fld_t                                            ord_fld_tdata,
    // Context state
    input  logic           [CONTEXTS-1:0]                   ctx_open,
    input  logic           [CONTEXTS-1:0][ TAG_W-1:0]       ctx_tag,
    input  logic           [CONTEXTS-1:0]                   ctx_started,
    input  logic           [CONTEXTS-1:0][ POS_W-1:0]       ctx_pos,
    // Field map load at admission
    input  logic                                            load_valid,
    input  logic           [   CTX_W-1:0]                   load_ctx,
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_spec_desc_t                                  load_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  tmb_spec_fsum_t                                  load_fsum,
    input  logic                                            load_ts,
    // Late field abort
    output logic           [CONTEXTS-1:0]                   late_hit,
    output logic           [CONTEXTS-1:0]                   fld_hit,
    // Merge sources, written one cycle after the field is taken
    output logic           [CONTEXTS-1:0][FIELDS-1:0]       fld_arrived,
    output logic           [CONTEXTS-1:0][FIELDS-1:0][63:0] fld_value,
    // Field taken in the previous cycle, not yet in the field registers
    output logic           [CONTEXTS-1:0]                   byp_store,
    output logic           [         2:0]                   byp_index,
    output logic           [        63:0]                   byp_value,
    // Checksum deltas
    output logic           [CONTEXTS-1:0][      15:0]       delta_acc,
    output logic                                            pend_valid,
    output logic           [   CTX_W-1:0]                   pend_ctx,
    output logic           [         3:0][      15:0]       pend_words,
    output logic           [        15:0]                   pend_old
);

  // ===========================================================================
  // Per-context field maps
  // ===========================================================================

  tmb_spec_field_t [CONTEXTS-1:0][FIELDS-1:0]       map_q;
  logic            [CONTEXTS-1:0][FIELDS-1:0]       mask_q;
  logic            [CONTEXTS-1:0][FIELDS-1:0][ 4:0] due_q;
  logic            [CONTEXTS-1:0][FIELDS-1:0][15:0] old_sum_q;

  logic            [  FIELDS-1:0][       4:0]       load_due;

  // Beat of each field's first byte, or the checksum beat in in-time mode
  always_comb begin
    logic [7:0] first_byte;
    for (int i = 0; i < FIELDS; i++) begin
      first_byte  = 8'(tmb_hdr_pkg::hdr_bytes(load_ts)) + 8'(load_desc.field[i].offset);
      load_due[i] = load_desc.comp_mode ? 5'(first_byte >> 3) : 5'(CSUM_BEAT);
    end
  end

  // ===========================================================================
  // Port: tag match and deadline
  // ===========================================================================

  // The port meets only the tag compare and the late select by the field
  // index. The field itself is taken into a stage register and written into
  // the field registers one cycle later, so the 2,048 field flops and the
  // pending field load from registers.
  logic [CONTEXTS-1:0]             tag_hit;
  logic [CONTEXTS-1:0][FIELDS-1:0] late_ready;
  logic [CONTEXTS-1:0]             late;

  // Deadline of every field of every context, from registers only. A map is
  // loaded only into a free or queued context, so a started context is
  // checked against its own map register.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int i = 0; i < FIELDS; i++) begin
        late_ready[c][i] = ctx_open[c] && ctx_started[c] && mask_q[c][i] &&
                           (ctx_pos[c] >= POS_W'(due_q[c][i]));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      tag_hit[c] = ord_fld_tvalid && ctx_open[c] && (ctx_tag[c] == ord_fld_tdata.tag);
      late[c]    = tag_hit[c] && late_ready[c][ord_fld_tdata.index];
    end
  end

  assign late_hit = late;

  // Any field for the tag, enabled in a map or not
  assign fld_hit  = tag_hit;

  // ===========================================================================
  // Field stage
  // ===========================================================================

  logic [CONTEXTS-1:0] hit_q;
  logic [CONTEXTS-1:0] late_q;
  logic [         2:0] index_q;
  logic [        63:0] value_q;
  logic [CONTEXTS-1:0] store;
  logic [  FIELDS-1:0] stage_field;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q  <= '0;
      late_q <= '0;
    end else begin
      hit_q  <= tag_hit;
      late_q <= late;
    end
  end

  always_ff @(posedge clk) begin
    index_q <= ord_fld_tdata.index;
    value_q <= ord_fld_tdata.value;
  end

  assign store       = hit_q & ~late_q;
  assign stage_field = FIELDS'(1'b1) << index_q;
  assign byp_store   = store;
  assign byp_index   = index_q;
  assign byp_value   = value_q;

  // ===========================================================================
  // Pending field: delta against the previous value of the field
  // ===========================================================================

  // The stage is the pending field. Its byte enables, word order and enable
  // come from the map register of its context by the staged index. A map
  // loaded in the cycle of the field belongs to a change in its cycle 1, so
  // the register holds the map that the field met. The field is kept as its
  // four words, so each consumer reduces them with its other terms in one
  // carry-save tree. A field at an odd offset sums byte-swapped, and
  // swapping each word gives the same sum.
  logic [CTX_W-1:0]       stage_ctx;
  logic [      7:0]       stage_bytes;
  logic                   stage_swap;
  logic                   stage_en;
  logic [      3:0][15:0] words;
  logic [     15:0]       pend_sum;
  logic [     15:0]       acc_next;

  always_comb begin
    logic            [63:0] masked;
    tmb_spec_field_t        map_sel;
    stage_ctx = '0;
    map_sel   = '0;
    stage_en  = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (store[c]) stage_ctx = stage_ctx | CTX_W'(unsigned'(c));
      map_sel  = map_sel | (map_q[c][index_q] & {$bits(tmb_spec_field_t) {store[c]}});
      stage_en = stage_en | (mask_q[c][index_q] && store[c]);
    end
    for (int j = 0; j < 8; j++) stage_bytes[j] = (3'(unsigned'(j)) <= map_sel.len_m1);
    stage_swap = map_sel.offset[0];
    for (int j = 0; j < 8; j++) masked[j*8+:8] = stage_bytes[j] ? value_q[j*8+:8] : 8'd0;
    for (int w = 0; w < 4; w++) begin
      words[w] = {masked[16*w+:8], masked[16*w+8+:8]};
      if (stage_swap) words[w] = swap16(words[w]);
    end
  end

  assign pend_valid = stage_en;
  assign pend_ctx   = stage_ctx;
  assign pend_words = words;
  assign pend_old   = old_sum_q[stage_ctx][index_q];
  assign pend_sum   = oc_sum4(words);
  assign acc_next   = oc_sum6({delta_acc[stage_ctx], ~pend_old, words});

  // ===========================================================================
  // Registers
  // ===========================================================================

  // A map loaded in the cycle of the stage belongs to a change that entered
  // in the cycle of the staged field, and that field is discarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q       <= '0;
      mask_q      <= '0;
      due_q       <= '0;
      old_sum_q   <= '0;
      fld_arrived <= '0;
      delta_acc   <= '0;
    end else begin
      // Fold the pending field
      if (stage_en) begin
        delta_acc[stage_ctx] <= acc_next;
        old_sum_q[stage_ctx][index_q] <= pend_sum;
      end

      for (int c = 0; c < CONTEXTS; c++) begin
        if (store[c]) fld_arrived[c] <= fld_arrived[c] | stage_field;
      end

      // Load a new field map
      if (load_valid) begin
        map_q[load_ctx]       <= load_desc.field;
        mask_q[load_ctx]      <= load_desc.mask;
        due_q[load_ctx]       <= load_due;
        old_sum_q[load_ctx]   <= load_fsum;
        fld_arrived[load_ctx] <= '0;
        delta_acc[load_ctx]   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (store[c]) fld_value[c][index_q] <= value_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (CFG.fields != unsigned'(FIELDS))
      $error("tmb_spec_fld: field count differs from the package");
  end

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tag_hit))
  else $error("tmb_spec_fld: field tag matches two contexts");

  a_stage_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_q))
  else $error("tmb_spec_fld: staged field for two contexts");

  a_load_not_started :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !ctx_started[load_ctx])
  else $error("tmb_spec_fld: field map loaded into a started context");

  a_one_late :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(late))
  else $error("tmb_spec_fld: late field for two contexts");

  a_no_late_store :
  assert property (@(posedge clk) disable iff (!rst_n) (late != '0) |=> !(|store))
  else $error("tmb_spec_fld: late field stored");
`endif

endmodule
