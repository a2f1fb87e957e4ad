// =============================================================================
// tmb_host_pkg.sv : register bus and FIFO types of tmb_host
// =============================================================================

package tmb_host_pkg;

  import tmb_pkg::*;

  // ===========================================================================
  // Register bus between the APB slave and the register blocks
  // ===========================================================================

  // One access, presented in the first cycle of an APB transfer.
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } tmb_host_req_t;

  // Answer of the selected block, combinational from the request.
  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } tmb_host_rsp_t;

  // Entry of the session event queue
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic                 established;
    logic                 closed;
    logic                 reset_rcvd;
    logic                 timeout;
    logic                 arp_failed;
    logic                 keepalive;
  } tmb_host_ev_t;

  // ===========================================================================
  // Host frame FIFOs
  // ===========================================================================

  localparam int HOST_ADDR_W = 9;
  localparam int HOST_PREFETCH = 4;

  localparam int HTX_MAX_BYTES = 1514;  // untagged, without FCS
  localparam int HTX_MIN_BYTES = 60;
  localparam int HTX_INFO_DEPTH = 32;
  localparam int HRX_INFO_DEPTH = 64;

  // Frame held in the transmit FIFO.
  typedef struct packed {
    logic [FLEN_W-1:0] len;
    tmb_htx_user_t     user;
  } tmb_htx_info_t;

  // Frame held in the receive FIFO.
  typedef struct packed {
    logic [HOST_ADDR_W:0] beats;
    logic [7:0]           last_keep;
    tmb_hrx_user_t        user;
  } tmb_hrx_info_t;

  // Prefetched receive beat.
  typedef struct packed {
    logic [63:0]   data;
    logic [7:0]    keep;
    logic          last;
    tmb_hrx_user_t user;
  } tmb_hrx_entry_t;

endpackage
