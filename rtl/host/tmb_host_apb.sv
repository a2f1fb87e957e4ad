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
    output logic                           glb_rd,
    output logic                           glb_wr,
    input  tmb_host_rsp_t                  glb_rsp,
    output logic                           stat_rd,
    input  tmb_host_rsp_t                  stat_rsp,
    output logic                           sess_sel,
    output logic          [ SESSION_W-1:0] sess_port,
    input  logic                           sess_error,
    input  logic                           sess_cmd_hold,
    input  CMD_T                           sess_cmd,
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

  typedef enum logic [2:0] {
    APB_IDLE      = 3'd0,
    APB_ACCESS    = 3'd1,
    APB_SESS_READ = 3'd2,
    APB_WAIT_CMD  = 3'd3,
    APB_WAIT_TPL  = 3'd4,
    APB_DONE      = 3'd5
  } apb_state_e;

  typedef enum logic [2:0] {
    REGION_NONE     = 3'd0,
    REGION_GLOBAL   = 3'd1,
    REGION_STATS    = 3'd2,
    REGION_SESSION  = 3'd3,
    REGION_TPL_DESC = 3'd4,
    REGION_TPL_DATA = 3'd5
  } region_e;

  apb_state_e           state_q;
  region_e              region;
  region_e              region_q;
  logic                 aligned;
  logic                 aligned_q;
  logic                 start;
  tmb_host_req_t        req_q;

  logic          [31:0] rdata_q;
  logic                 error_q;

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

  // The transfer is registered at its start, so the register blocks decode
  // and select from flops in the first access cycle and no path runs from
  // paddr through a read select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q     <= '0;
      region_q  <= REGION_NONE;
      aligned_q <= 1'b0;
    end else if (start) begin
      req_q     <= '{write: pwrite, addr: paddr, wdata: pwdata};
      region_q  <= region;
      aligned_q <= aligned;
    end
  end

  // The session of the owners' read ports has its own flops, loaded only by
  // session transfers, so the output ports are not on the fanout tree of the
  // session selects inside the unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_port <= '0;
    end else if (start && (region == REGION_SESSION)) begin
      sess_port <= paddr[SESSION_W+5:6];
    end
  end

  logic first_access;

  assign first_access = (state_q == APB_ACCESS) && aligned_q;
  assign reg_req = req_q;
  assign glb_rd = first_access && (region_q == REGION_GLOBAL) && !req_q.write;
  assign stat_rd = first_access && (region_q == REGION_STATS) && !req_q.write;
  assign sess_sel = first_access && (region_q == REGION_SESSION);

  // Global writes are applied at the edge that ends the transfer
  assign glb_wr = (state_q == APB_DONE) && aligned_q && (region_q == REGION_GLOBAL) &&
      req_q.write && !error_q;

  // ===========================================================================
  // Template request
  // ===========================================================================

  localparam int TPL_INDEX_W = SESSION_W + TPL_W;

  logic                       tpl_start;
  TPL_REQ_T                   tpl_next;
  logic     [TPL_INDEX_W-1:0] tpl_index;

  assign tpl_start = start && aligned &&
      ((region == REGION_TPL_DESC) || (region == REGION_TPL_DATA));

  always_comb begin
    tpl_next       = '0;
    tpl_next.write = pwrite;
    tpl_next.wdata = pwdata;
    if (region == REGION_TPL_DATA) begin
      tpl_index      = paddr[TPL_INDEX_W+6:7];
      tpl_next.space = TPL_PAYLOAD;
      tpl_next.word  = paddr[6:2];
    end else begin
      tpl_index      = paddr[TPL_INDEX_W+5:6];
      tpl_next.space = TPL_DESCRIPTOR;
      tpl_next.word  = {1'b0, paddr[5:2]};
    end
    tpl_next.session = tpl_index[TPL_INDEX_W-1:TPL_W];
    tpl_next.tpl     = tpl_index[TPL_W-1:0];
  end

  // ===========================================================================
  // Response of the first access cycle
  // ===========================================================================

  tmb_host_rsp_t reg_rsp;

  // Session data comes later from the read ports, so the session error,
  // which depends on the idle state, never gates read data
  always_comb begin
    reg_rsp = '{error: 1'b1, rdata: '0};
    if (aligned_q) begin
      case (region_q)
        REGION_GLOBAL: begin
          reg_rsp = glb_rsp;
          if (glb_rsp.error) reg_rsp.rdata = '0;
        end
        REGION_STATS: begin
          reg_rsp = stat_rsp;
          if (stat_rsp.error) reg_rsp.rdata = '0;
        end
        REGION_SESSION: reg_rsp = '{error: sess_error, rdata: '0};
        default:        ;
      endcase
    end
    if (req_q.write) reg_rsp.rdata = '0;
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
          end else if (start) begin
            state_q <= APB_ACCESS;
          end
        end
        APB_ACCESS: begin
          rdata_q <= reg_rsp.rdata;
          error_q <= reg_rsp.error;
          if (sess_sel && sess_cmd_hold) begin
            state_q   <= APB_WAIT_CMD;
            cmd_valid <= 1'b1;
            cmd       <= sess_cmd;
          end else if (sess_sel && !req_q.write && !sess_error) begin
            state_q <= APB_SESS_READ;
          end else begin
            state_q <= APB_DONE;
          end
        end
        APB_SESS_READ: begin
          state_q <= APB_DONE;
          rdata_q <= sess_rd_data;
        end
        APB_WAIT_CMD: begin
          if (cmd_ready) begin
            state_q   <= APB_DONE;
            cmd_valid <= 1'b0;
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

  assign pready  = (state_q == APB_DONE);
  assign pslverr = pready && error_q;
  assign prdata  = pready ? rdata_q : '0;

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

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == APB_ACCESS) && !(sess_sel && sess_cmd_hold) &&
      !(sess_sel && !req_q.write && !sess_error) |=> pready)
  else $error("tmb_host_apb: register access without pready after one wait state");

  a_port_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q != APB_IDLE) && (region_q == REGION_SESSION) |-> sess_port == req_q.addr[SESSION_W+5:6])
  else $error("tmb_host_apb: read port session differs from the transfer");

  a_registered_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q != APB_IDLE) && psel |-> (paddr == req_q.addr) && (pwrite == req_q.write))
  else $error("tmb_host_apb: registered request differs from the bus");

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

  // Commands
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else $error("tmb_host_apb: command dropped before ready");

  a_cmd_only_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> state_q == APB_WAIT_CMD)
  else $error("tmb_host_apb: command outside its transfer");
`endif

endmodule
