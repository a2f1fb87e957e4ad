// =============================================================================
// tmb_hdr_pkg.sv : Ethernet, IPv4 and TCP header placement
// =============================================================================

package tmb_hdr_pkg;

  localparam int HDR_BASE_BYTES = 54;  // Ethernet, IPv4 and TCP without options

  // Fixed IPv4 words: version and IHL, DF, TTL 64 with protocol 6
  localparam logic [15:0] IP_FIXED_SUM = 16'hC506;  // 0x4500 + 0x4000 + 0x4006

  // Header fields of one engine frame
  typedef struct packed {
    logic [47:0] peer_mac;
    logic [47:0] local_mac;
    logic [15:0] ip_len;
    logic [15:0] ip_csum;
    logic [31:0] local_ip;
    logic [31:0] peer_ip;
    logic [15:0] local_port;
    logic [15:0] peer_port;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [3:0]  doff;
    logic [7:0]  flags;
    logic [15:0] window;
    logic [15:0] tcp_csum;
  } tmb_hdr_t;

  // Bytes 0 to 53 of the frame, byte 0 first. Identification, fragment
  // offset and the urgent pointer are 0.
  function automatic logic [HDR_BASE_BYTES-1:0][7:0] hdr_place(input tmb_hdr_t snap);
    logic [HDR_BASE_BYTES-1:0][7:0] hdr;
    hdr = '0;
    for (int i = 0; i < 6; i++) begin
      hdr[i]   = snap.peer_mac[8*(5-i)+:8];
      hdr[6+i] = snap.local_mac[8*(5-i)+:8];
    end
    hdr[12] = 8'h08;
    hdr[14] = 8'h45;
    hdr[16] = snap.ip_len[15:8];
    hdr[17] = snap.ip_len[7:0];
    hdr[20] = 8'h40;
    hdr[22] = 8'd64;
    hdr[23] = 8'd6;
    hdr[24] = snap.ip_csum[15:8];
    hdr[25] = snap.ip_csum[7:0];
    for (int i = 0; i < 4; i++) begin
      hdr[26+i] = snap.local_ip[8*(3-i)+:8];
      hdr[30+i] = snap.peer_ip[8*(3-i)+:8];
      hdr[38+i] = snap.seq[8*(3-i)+:8];
      hdr[42+i] = snap.ack[8*(3-i)+:8];
    end
    hdr[34] = snap.local_port[15:8];
    hdr[35] = snap.local_port[7:0];
    hdr[36] = snap.peer_port[15:8];
    hdr[37] = snap.peer_port[7:0];
    hdr[46] = {snap.doff, 4'd0};
    hdr[47] = snap.flags;
    hdr[48] = snap.window[15:8];
    hdr[49] = snap.window[7:0];
    hdr[50] = snap.tcp_csum[15:8];
    hdr[51] = snap.tcp_csum[7:0];
    return hdr;
  endfunction

endpackage
