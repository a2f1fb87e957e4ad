// =============================================================================
// tmb_host_apb.sv : APB3 slave, address decode and forwarding
// =============================================================================

module tmb_host_apb
  import tmb_pkg::*;
  import tmb_host_pkg::*;
#(
    parameter type TPL_REQ_T = tmb_tpl_req_t,
    parameter type TPL_RSP_T = tmb_tpl_rsp_t,
    parameter type CMD_T     = tmb_cmd_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic          [APB_ADDR_W-1:0] paddr,
    input  logic          [          31:0] pwdata,
    output logic          [          31:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output tmb_host_req_t                  reg_req,
    output logic                           glb_sel,
    input  tmb_host_rsp_t                  glb_rsp,
    output logic                           stat_sel,
    input  tmb_host_rsp_t                  stat_rsp,
    output logic                           sess_sel,
    input  tmb_host_rsp_t                  sess_rsp,
    input  logic                           sess_cmd_hold,
    input  CMD_T                           sess_cmd,
    input  logic                           sess_rd_valid,
    input  logic          [          31:0] sess_rd_data,
    output logic                           tpl_req_valid,
    output TPL_REQ_T                       tpl_req,
    input  logic                           tpl_rsp_valid,
    input  TPL_RSP_T                       tpl_rsp,
    output logic                           cmd_valid,
    input  logic                           cmd_ready,
    output CMD_T                           cmd
);

  // ===========================================================================
  // Transfer state
  // ===========================================================================

  typedef enum logic [1:0] {
    APB_IDLE     = 2'd0,
    APB_WAIT_CMD = 2'd1,
    APB_WAIT_TPL = 2'd2,
    APB_DONE     = 2'd3
  } apb_state_e;

  typedef enum logic [2:0] {
    REGION_NONE     = 3'd0,
    REGION_GLOBAL   = 3'd1,
    REGION_STATS    = 3'd2,
    REGION_SESSION  = 3'd3,
    REGION_TPL_DESC = 3'd4,
    REGION_TPL_DATA = 3'd5
  } region_e;

  apb_state_e        state_q;
  region_e           region;
  logic              aligned;
  logic              start;
  logic              reg_start;

  logic       [31:0] rdata_q;
  logic              error_q;

  // A transfer starts in the first cycle of psel while the slave is idle.
  // That is the setup cycle, or the access cycle of a transfer whose setup
  // cycle fell in reset.
  assign start   = psel && (state_q == APB_IDLE);
  assign aligned = (paddr[1:0] == 2'b00);

  // Region decode
  always_comb begin
    if (paddr[15]) region = REGION_TPL_DATA;
    else if (paddr[15:14] == 2'b01) region = REGION_TPL_DESC;
    else if (paddr[15:12] == 4'h1) region = REGION_SESSION;
    else if (paddr[15:9] == 7'd1) region = REGION_STATS;
    else if (paddr[15:9] == 7'd0) region = REGION_GLOBAL;
    else region = REGION_NONE;
  end

  assign reg_start     = start && aligned;
  assign reg_req.write = pwrite;
  assign reg_req.addr  = paddr;
  assign reg_req.wdata = pwdata;
  assign glb_sel       = reg_start && (region == REGION_GLOBAL);
  assign stat_sel      = reg_start && (region == REGION_STATS);
  assign sess_sel      = reg_start && (region == REGION_SESSION);

  // ===========================================================================
  // Template request
  // ===========================================================================

  localparam int TPL_INDEX_W = SESSION_W + TPL_W;

  logic                       tpl_start;
  TPL_REQ_T                   tpl_next;
  logic     [TPL_INDEX_W-1:0] tpl_index;

  assign tpl_start = reg_start && ((region == REGION_TPL_DESC) || (region == REGION_TPL_DATA));

  always_comb begin
    tpl_next       = '0;
    tpl_next.write = pwrite;
    tpl_next.wdata = pwdata;
    if (region == REGION_TPL_DATA) begin
      tpl_index      = paddr[14:7];
      tpl_next.space = TPL_PAYLOAD;
      tpl_next.word  = paddr[6:2];
    end else begin
      tpl_index      = paddr[13:6];
      tpl_next.space = TPL_DESCRIPTOR;
      tpl_next.word  = {1'b0, paddr[5:2]};
    end
    tpl_next.session = tpl_index[TPL_INDEX_W-1:TPL_W];
    tpl_next.tpl     = tpl_index[TPL_W-1:0];
  end

  // ===========================================================================
  // Response of the first cycle
  // ===========================================================================

  tmb_host_rsp_t reg_rsp;

  always_comb begin
    reg_rsp = '{error: 1'b1, rdata: '0};
    if (aligned) begin
      case (region)
        REGION_GLOBAL:  reg_rsp = glb_rsp;
        REGION_STATS:   reg_rsp = stat_rsp;
        REGION_SESSION: reg_rsp = sess_rsp;
        default:        ;
      endcase
    end
    if (reg_rsp.error || pwrite) reg_rsp.rdata = '0;
  end

  // ===========================================================================
  // Transfer sequencing
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= APB_IDLE;
      rdata_q       <= '0;
      error_q       <= 1'b0;
      tpl_req_valid <= 1'b0;
      tpl_req       <= '0;
      cmd_valid     <= 1'b0;
      cmd           <= '0;
    end else begin
      tpl_req_valid <= 1'b0;
      case (state_q)
        APB_IDLE: begin
          if (tpl_start) begin
            state_q       <= APB_WAIT_TPL;
            tpl_req_valid <= 1'b1;
            tpl_req       <= tpl_next;
          end else if (sess_sel && sess_cmd_hold) begin
            state_q   <= APB_WAIT_CMD;
            cmd_valid <= 1'b1;
            cmd       <= sess_cmd;
          end else if (start) begin
            state_q <= APB_DONE;
            rdata_q <= reg_rsp.rdata;
            error_q <= reg_rsp.error;
          end
        end
        APB_WAIT_CMD: begin
          if (cmd_ready) begin
            state_q   <= APB_DONE;
            cmd_valid <= 1'b0;
            rdata_q   <= '0;
            error_q   <= 1'b0;
          end
        end
        APB_WAIT_TPL: begin
          if (tpl_rsp_valid) begin
            state_q <= APB_DONE;
            rdata_q <= tpl_rsp.error ? '0 : tpl_rsp.rdata;
            error_q <= tpl_rsp.error;
          end
        end
        default: begin
          state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // Session reads take their data from registered read ports in the access
  // cycle, behind a word select only.
  assign pready  = (state_q == APB_DONE);
  assign pslverr = pready && error_q;
  assign prdata  = !pready ? '0 : sess_rd_valid ? sess_rd_data : rdata_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Master side of APB3
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("tmb_host_apb: setup not followed by access");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("tmb_host_apb: penable without psel");

  a_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("tmb_host_apb: transfer changed before pready");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("tmb_host_apb: penable held after pready");

  // Slave side
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("tmb_host_apb: pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("tmb_host_apb: pslverr without pready");

  // Template requests
  a_tpl_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      tpl_req_valid |-> (state_q == APB_WAIT_TPL) && ($past(
      state_q
  ) == APB_IDLE))
  else $error("tmb_host_apb: template request while one is outstanding");

  a_tpl_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_rsp_valid |-> state_q == APB_WAIT_TPL)
  else $error("tmb_host_apb: template response without a request");

  // Session reads
  a_session_read_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sess_rd_valid |-> pready && !error_q && (rdata_q == '0))
  else $error("tmb_host_apb: session read data outside its access cycle");

  // Commands
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else $error("tmb_host_apb: command dropped before ready");
`endif

endmodule
