/* =============================================================================
 * tmb_regs.h : Tombolo-TOE APB register map for software
 * =============================================================================
 */

#ifndef TMB_REGS_H
#define TMB_REGS_H

/* Byte addresses on the 16-bit APB space. Every register is 32 bits wide and
 * must be accessed at a word-aligned address. */

#define TMB_ID_VALUE                0x544D0100u

/* =============================================================================
 * Global registers
 * =============================================================================
 */

#define TMB_REG_ID                  0x0000u
#define TMB_REG_CTRL                0x0004u
#define TMB_REG_LOCAL_MAC_LO        0x0008u
#define TMB_REG_LOCAL_MAC_HI        0x000Cu
#define TMB_REG_LOCAL_IP            0x0010u
#define TMB_REG_PORT_BASE           0x0014u
#define TMB_REG_MSS                 0x0018u
#define TMB_REG_RCV_WINDOW          0x001Cu
#define TMB_REG_TICK                0x0020u
#define TMB_REG_RTO_INIT            0x0024u
#define TMB_REG_RTO_MIN             0x0028u
#define TMB_REG_RTO_MAX             0x002Cu
#define TMB_REG_DELACK              0x0030u
#define TMB_REG_KEEPALIVE           0x0034u
#define TMB_REG_PERSIST             0x0038u
#define TMB_REG_TIME_WAIT           0x003Cu
#define TMB_REG_STALE               0x0040u
#define TMB_REG_PAUSE               0x0044u
#define TMB_REG_PAUSE_MARKS         0x0048u
#define TMB_REG_IRQ_STATUS          0x0050u
#define TMB_REG_IRQ_ENABLE          0x0054u
#define TMB_REG_SESS_EVENT          0x0058u
#define TMB_REG_URGENCY_BASE        0x0060u
#define TMB_REG_URGENCY(c)          (0x0060u + 4u * (unsigned)(c))
#define TMB_REG_BUCKET_BASE         0x0080u
#define TMB_REG_BUCKET_RATE(b)      (0x0080u + 8u * (unsigned)(b))
#define TMB_REG_BUCKET_BURST(b)     (0x0084u + 8u * (unsigned)(b))
#define TMB_REG_LFSR_LO             0x00A0u
#define TMB_REG_LFSR_HI             0x00A4u
#define TMB_REG_SUBNET_MASK         0x00B0u
#define TMB_REG_GATEWAY             0x00B4u
#define TMB_REG_ARP_RETRY           0x00B8u
#define TMB_REG_ARP_LIFETIME        0x00BCu
#define TMB_REG_ARP_REFRESH         0x00C0u

#define TMB_URGENCY_CLASSES         8u

/* Token bucket index b */
#define TMB_BUCKET_RETX             0u
#define TMB_BUCKET_CTRL             1u
#define TMB_BUCKET_HOST             2u
#define TMB_BUCKETS                 3u

/* ID (read-only) */
#define TMB_ID_RESET                TMB_ID_VALUE
#define TMB_ID_WMASK                0x00000000u

/* CTRL */
#define TMB_CTRL_PAUSE_MODE_SHIFT   0u
#define TMB_CTRL_PAUSE_MODE_MASK    0x00000003u
#define TMB_CTRL_DSCP_EN_SHIFT      4u
#define TMB_CTRL_DSCP_EN_MASK       0x00000010u
#define TMB_CTRL_CTRL_URGENCY_SHIFT 8u
#define TMB_CTRL_CTRL_URGENCY_MASK  0x00000700u
#define TMB_CTRL_RESET              0x00000000u
#define TMB_CTRL_WMASK              0x00000713u

#define TMB_PAUSE_OFF               0u
#define TMB_PAUSE_X                 1u
#define TMB_PAUSE_PFC               2u

/* LOCAL_MAC_LO, LOCAL_MAC_HI: address bits 47:40 are the first octet sent */
#define TMB_LOCAL_MAC_LO_MAC_SHIFT  0u
#define TMB_LOCAL_MAC_LO_MAC_MASK   0xFFFFFFFFu
#define TMB_LOCAL_MAC_LO_RESET      0x00000000u
#define TMB_LOCAL_MAC_LO_WMASK      0xFFFFFFFFu
#define TMB_LOCAL_MAC_HI_MAC_SHIFT  0u
#define TMB_LOCAL_MAC_HI_MAC_MASK   0x0000FFFFu
#define TMB_LOCAL_MAC_HI_RESET      0x00000000u
#define TMB_LOCAL_MAC_HI_WMASK      0x0000FFFFu

/* LOCAL_IP: bits 31:24 are the first octet sent */
#define TMB_LOCAL_IP_IP_SHIFT       0u
#define TMB_LOCAL_IP_IP_MASK        0xFFFFFFFFu
#define TMB_LOCAL_IP_RESET          0x00000000u
#define TMB_LOCAL_IP_WMASK          0xFFFFFFFFu

/* PORT_BASE */
#define TMB_PORT_BASE_BASE_SHIFT    0u
#define TMB_PORT_BASE_BASE_MASK     0x0000FFFFu
#define TMB_PORT_BASE_RESET         0x0000C000u
#define TMB_PORT_BASE_WMASK         0x0000FFFFu

/* MSS */
#define TMB_MSS_MSS_SHIFT           0u
#define TMB_MSS_MSS_MASK            0x0000FFFFu
#define TMB_MSS_WSCALE_SHIFT        16u
#define TMB_MSS_WSCALE_MASK         0x000F0000u
#define TMB_MSS_RESET               0x000705B4u
#define TMB_MSS_WMASK               0x000FFFFFu

/* RCV_WINDOW */
#define TMB_RCV_WINDOW_WINDOW_SHIFT 0u
#define TMB_RCV_WINDOW_WINDOW_MASK  0x0000FFFFu
#define TMB_RCV_WINDOW_RESET        0x0000FFFFu
#define TMB_RCV_WINDOW_WMASK        0x0000FFFFu

/* TICK */
#define TMB_TICK_CYCLES_SHIFT       0u
#define TMB_TICK_CYCLES_MASK        0x0000FFFFu
#define TMB_TICK_RESET              0x00000F42u
#define TMB_TICK_WMASK              0x0000FFFFu

/* RTO_INIT, RTO_MIN, RTO_MAX (ticks) */
#define TMB_RTO_INIT_TICKS_SHIFT    0u
#define TMB_RTO_INIT_TICKS_MASK     0x00FFFFFFu
#define TMB_RTO_INIT_RESET          0x000186A0u
#define TMB_RTO_INIT_WMASK          0x00FFFFFFu
#define TMB_RTO_MIN_TICKS_SHIFT     0u
#define TMB_RTO_MIN_TICKS_MASK      0x00FFFFFFu
#define TMB_RTO_MIN_RESET           0x00004E20u
#define TMB_RTO_MIN_WMASK           0x00FFFFFFu
#define TMB_RTO_MAX_TICKS_SHIFT     0u
#define TMB_RTO_MAX_TICKS_MASK      0x00FFFFFFu
#define TMB_RTO_MAX_BACKOFF_LIMIT_SHIFT 24u
#define TMB_RTO_MAX_BACKOFF_LIMIT_MASK  0x0F000000u
#define TMB_RTO_MAX_RESET           0x085B8D80u
#define TMB_RTO_MAX_WMASK           0x0FFFFFFFu

/* DELACK */
#define TMB_DELACK_TICKS_SHIFT      0u
#define TMB_DELACK_TICKS_MASK       0x00FFFFFFu
#define TMB_DELACK_SEGS_SHIFT       24u
#define TMB_DELACK_SEGS_MASK        0x0F000000u
#define TMB_DELACK_RESET            0x02000FA0u
#define TMB_DELACK_WMASK            0x0FFFFFFFu

/* KEEPALIVE (TICKS 0 disables, PROBES 0 has no limit), PERSIST, TIME_WAIT (ticks) */
#define TMB_KEEPALIVE_TICKS_SHIFT   0u
#define TMB_KEEPALIVE_TICKS_MASK    0x00FFFFFFu
#define TMB_KEEPALIVE_PROBES_SHIFT  24u
#define TMB_KEEPALIVE_PROBES_MASK   0x0F000000u
#define TMB_KEEPALIVE_RESET         0x09000000u
#define TMB_KEEPALIVE_WMASK         0x0FFFFFFFu
#define TMB_PERSIST_TICKS_SHIFT     0u
#define TMB_PERSIST_TICKS_MASK      0x00FFFFFFu
#define TMB_PERSIST_RESET           0x00004E20u
#define TMB_PERSIST_WMASK           0x00FFFFFFu
#define TMB_TIME_WAIT_TICKS_SHIFT   0u
#define TMB_TIME_WAIT_TICKS_MASK    0x00FFFFFFu
#define TMB_TIME_WAIT_RESET         0x005B8D80u
#define TMB_TIME_WAIT_WMASK         0x00FFFFFFu

/* STALE (cycles, 0 disables) */
#define TMB_STALE_CYCLES_SHIFT      0u
#define TMB_STALE_CYCLES_MASK       0x0000FFFFu
#define TMB_STALE_RESET             0x00000000u
#define TMB_STALE_WMASK             0x0000FFFFu

/* PAUSE */
#define TMB_PAUSE_QUANTA_SHIFT      0u
#define TMB_PAUSE_QUANTA_MASK       0x0000FFFFu
#define TMB_PAUSE_RESET             0x0000FFFFu
#define TMB_PAUSE_WMASK             0x0000FFFFu

/* PAUSE_MARKS (ingress buffer units of 32 bytes) */
#define TMB_PAUSE_MARKS_XOFF_SHIFT  0u
#define TMB_PAUSE_MARKS_XOFF_MASK   0x00001FFFu
#define TMB_PAUSE_MARKS_XON_SHIFT   16u
#define TMB_PAUSE_MARKS_XON_MASK    0x1FFF0000u
#define TMB_PAUSE_MARKS_RESET       0x006000A0u
#define TMB_PAUSE_MARKS_WMASK       0x1FFF1FFFu

/* IRQ_STATUS (write 1 to clear), IRQ_ENABLE */
#define TMB_IRQ_ESTABLISHED_SHIFT   0u
#define TMB_IRQ_ESTABLISHED_MASK    0x00000001u
#define TMB_IRQ_CLOSED_SHIFT        1u
#define TMB_IRQ_CLOSED_MASK         0x00000002u
#define TMB_IRQ_RESET_RCVD_SHIFT    2u
#define TMB_IRQ_RESET_RCVD_MASK     0x00000004u
#define TMB_IRQ_TIMEOUT_SHIFT       3u
#define TMB_IRQ_TIMEOUT_MASK        0x00000008u
#define TMB_IRQ_EVENT_OVERFLOW_SHIFT 4u
#define TMB_IRQ_EVENT_OVERFLOW_MASK 0x00000010u
#define TMB_IRQ_ARP_FAILED_SHIFT    5u
#define TMB_IRQ_ARP_FAILED_MASK     0x00000020u
#define TMB_IRQ_KEEPALIVE_SHIFT     6u
#define TMB_IRQ_KEEPALIVE_MASK      0x00000040u
#define TMB_IRQ_STATUS_RESET        0x00000000u
#define TMB_IRQ_STATUS_WMASK        0x0000007Fu
#define TMB_IRQ_ENABLE_RESET        0x00000000u
#define TMB_IRQ_ENABLE_WMASK        0x0000007Fu

/* SESS_EVENT (read-only, a read removes the oldest event) */
#define TMB_SESS_EVENT_SESSION_SHIFT     0u
#define TMB_SESS_EVENT_SESSION_MASK      0x0000003Fu
#define TMB_SESS_EVENT_ESTABLISHED_SHIFT 8u
#define TMB_SESS_EVENT_ESTABLISHED_MASK  0x00000100u
#define TMB_SESS_EVENT_CLOSED_SHIFT      9u
#define TMB_SESS_EVENT_CLOSED_MASK       0x00000200u
#define TMB_SESS_EVENT_RESET_RCVD_SHIFT  10u
#define TMB_SESS_EVENT_RESET_RCVD_MASK   0x00000400u
#define TMB_SESS_EVENT_TIMEOUT_SHIFT     11u
#define TMB_SESS_EVENT_TIMEOUT_MASK      0x00000800u
#define TMB_SESS_EVENT_ARP_FAILED_SHIFT  12u
#define TMB_SESS_EVENT_ARP_FAILED_MASK   0x00001000u
#define TMB_SESS_EVENT_KEEPALIVE_SHIFT   13u
#define TMB_SESS_EVENT_KEEPALIVE_MASK    0x00002000u
#define TMB_SESS_EVENT_EMPTY_SHIFT       31u
#define TMB_SESS_EVENT_EMPTY_MASK        0x80000000u
#define TMB_SESS_EVENT_RESET             0x80000000u
#define TMB_SESS_EVENT_WMASK             0x00000000u
#define TMB_SESS_EVENT_DEPTH             64u

/* SUBNET_MASK, GATEWAY */
#define TMB_SUBNET_MASK_RESET       0x00000000u
#define TMB_SUBNET_MASK_WMASK       0xFFFFFFFFu
#define TMB_GATEWAY_RESET           0x00000000u
#define TMB_GATEWAY_WMASK           0xFFFFFFFFu

/* ARP_RETRY (interval in ticks, retries after the first request) */
#define TMB_ARP_RETRY_INTERVAL_SHIFT 0u
#define TMB_ARP_RETRY_INTERVAL_MASK 0x0000FFFFu
#define TMB_ARP_RETRY_COUNT_SHIFT   16u
#define TMB_ARP_RETRY_COUNT_MASK    0x000F0000u
#define TMB_ARP_RETRY_RESET         0x00030064u
#define TMB_ARP_RETRY_WMASK         0x000FFFFFu

/* ARP_LIFETIME, ARP_REFRESH (ticks) */
#define TMB_ARP_LIFETIME_RESET      0x005B8D80u
#define TMB_ARP_LIFETIME_WMASK      0x00FFFFFFu
#define TMB_ARP_REFRESH_RESET       0x004C4B40u
#define TMB_ARP_REFRESH_WMASK       0x00FFFFFFu
#define TMB_ARP_ENTRIES             16u

/* URGENCY(c): reset PCP is the class index c */
#define TMB_URGENCY_PCP_SHIFT       0u
#define TMB_URGENCY_PCP_MASK        0x00000007u
#define TMB_URGENCY_DEI_SHIFT       3u
#define TMB_URGENCY_DEI_MASK        0x00000008u
#define TMB_URGENCY_DSCP_SHIFT      8u
#define TMB_URGENCY_DSCP_MASK       0x00003F00u
#define TMB_URGENCY_RESET(c)        ((unsigned)(c) & 0x7u)
#define TMB_URGENCY_WMASK           0x00003F0Fu

/* BUCKET_RATE(b) (bytes per cycle, 16.16, 0 = unlimited), BUCKET_BURST(b) */
#define TMB_BUCKET_RATE_RATE_SHIFT  0u
#define TMB_BUCKET_RATE_RATE_MASK   0xFFFFFFFFu
#define TMB_BUCKET_RATE_RESET       0x00000000u
#define TMB_BUCKET_RATE_WMASK       0xFFFFFFFFu
#define TMB_BUCKET_BURST_BYTES_SHIFT 0u
#define TMB_BUCKET_BURST_BYTES_MASK 0x0000FFFFu
#define TMB_BUCKET_BURST_RESET      0x00000000u
#define TMB_BUCKET_BURST_WMASK      0x0000FFFFu

/* LFSR_LO, LFSR_HI (read-only, a read of LO latches HI) */
#define TMB_LFSR_LO_RESET           0x00000000u
#define TMB_LFSR_LO_WMASK           0x00000000u
#define TMB_LFSR_HI_RESET           0x00000000u
#define TMB_LFSR_HI_WMASK           0x00000000u

/* =============================================================================
 * Statistics counters (read-only, a read of LO latches HI)
 * =============================================================================
 */

#define TMB_REG_STATS               0x0200u
#define TMB_STAT_LO(i)              (0x0200u + 8u * (unsigned)(i))
#define TMB_STAT_HI(i)              (0x0204u + 8u * (unsigned)(i))
#define TMB_STAT_RESET              0x00000000u

#define TMB_STAT_TX_FRAMES          0u
#define TMB_STAT_TX_SPEC_FRAMES     1u
#define TMB_STAT_TX_ABORTED         2u
#define TMB_STAT_TX_PAUSE           3u
#define TMB_STAT_RX_FRAMES          4u
#define TMB_STAT_RX_FCS_ERR         5u
#define TMB_STAT_RX_ERR_CHAR        6u
#define TMB_STAT_RX_RUNT            7u
#define TMB_STAT_RX_OVERSIZE        8u
#define TMB_STAT_RX_PAUSE           9u
#define TMB_STAT_RX_IP_CSUM         10u
#define TMB_STAT_RX_TCP_CSUM        11u
#define TMB_STAT_RX_NOT_IPV4        12u
#define TMB_STAT_RX_INGRESS_DROP    13u
#define TMB_STAT_RX_HOST_DROP       14u
#define TMB_STAT_RX_CTL_DROP        15u
#define TMB_STAT_RX_CAM_MISS        16u
#define TMB_STAT_RX_SEGMENTS        17u
#define TMB_STAT_RX_UNACCEPTABLE    18u
#define TMB_STAT_RX_REORDER_DROP    19u
#define TMB_STAT_RX_OUT_OF_ORDER    20u
#define TMB_STAT_ORD_ACCEPTED       21u
#define TMB_STAT_ORD_REFUSED        22u
#define TMB_STAT_ORD_COMMITTED      23u
#define TMB_STAT_ORD_ABORTED        24u
#define TMB_STAT_RETX_FAST          25u
#define TMB_STAT_RETX_TIMEOUT       26u
#define TMB_STAT_RETX_FRAMES        27u
#define TMB_STAT_ACKS_SENT          28u
#define TMB_STAT_DUP_ACKS_SENT      29u
#define TMB_STAT_RST_RCVD           30u
#define TMB_STAT_RST_SENT           31u
#define TMB_STAT_HOST_TX_DROP       32u
#define TMB_STAT_ARP_REPLIES        33u
#define TMB_STAT_ICMP_REPLIES       34u
#define TMB_STAT_RX_PAYLOAD_DROP    35u
#define TMB_STAT_ICMP_UNANSWERED    36u
#define TMB_STAT_N                  37u

/* =============================================================================
 * Session blocks
 * =============================================================================
 */

#define TMB_SESSIONS                64u

/* After reset the session tables are written for TMB_SESSIONS cycles. APB
 * and order requests are taken from the cycle after (interface section 8). */
#define TMB_RESET_SWEEP_CYCLES      TMB_SESSIONS
#define TMB_REG_SESSION             0x1000u
#define TMB_SESS_BASE(s)            (0x1000u + 64u * (unsigned)(s))

#define TMB_SREG_PEER_MAC_LO        0x00u
#define TMB_SREG_PEER_MAC_HI        0x04u
#define TMB_SREG_PEER_IP            0x08u
#define TMB_SREG_PORTS              0x0Cu
#define TMB_SREG_VLAN               0x10u
#define TMB_SREG_MODE               0x14u
#define TMB_SREG_CMD                0x18u
#define TMB_SREG_STATE              0x1Cu
#define TMB_SREG_SND_UNA            0x20u
#define TMB_SREG_SND_MAX            0x24u
#define TMB_SREG_RCV_NXT            0x28u
#define TMB_SREG_CREDIT             0x2Cu

/* PEER_MAC_LO, PEER_MAC_HI */
#define TMB_SESS_PEER_MAC_LO_MAC_SHIFT 0u
#define TMB_SESS_PEER_MAC_LO_MAC_MASK  0xFFFFFFFFu
#define TMB_SESS_PEER_MAC_LO_RESET     0x00000000u
#define TMB_SESS_PEER_MAC_LO_WMASK     0xFFFFFFFFu
#define TMB_SESS_PEER_MAC_HI_MAC_SHIFT 0u
#define TMB_SESS_PEER_MAC_HI_MAC_MASK  0x0000FFFFu
#define TMB_SESS_PEER_MAC_HI_RESET     0x00000000u
#define TMB_SESS_PEER_MAC_HI_WMASK     0x0000FFFFu

/* PEER_IP (writable only while the session is idle) */
#define TMB_SESS_PEER_IP_IP_SHIFT   0u
#define TMB_SESS_PEER_IP_IP_MASK    0xFFFFFFFFu
#define TMB_SESS_PEER_IP_RESET      0x00000000u
#define TMB_SESS_PEER_IP_WMASK      0xFFFFFFFFu

/* PORTS (writable only while the session is idle, LOCAL_PORT read-only) */
#define TMB_SESS_PORTS_PEER_PORT_SHIFT  0u
#define TMB_SESS_PORTS_PEER_PORT_MASK   0x0000FFFFu
#define TMB_SESS_PORTS_LOCAL_PORT_SHIFT 16u
#define TMB_SESS_PORTS_LOCAL_PORT_MASK  0xFFFF0000u
#define TMB_SESS_PORTS_RESET            0x00000000u
#define TMB_SESS_PORTS_WMASK            0x0000FFFFu

/* VLAN */
#define TMB_SESS_VLAN_VID_SHIFT     0u
#define TMB_SESS_VLAN_VID_MASK      0x00000FFFu
#define TMB_SESS_VLAN_SVID_SHIFT    16u
#define TMB_SESS_VLAN_SVID_MASK     0x0FFF0000u
#define TMB_SESS_VLAN_TAG_MODE_SHIFT 28u
#define TMB_SESS_VLAN_TAG_MODE_MASK 0x30000000u
#define TMB_SESS_VLAN_RESET         0x00000000u
#define TMB_SESS_VLAN_WMASK         0x3FFF0FFFu

#define TMB_TAG_NONE                0u
#define TMB_TAG_CTAG                1u
#define TMB_TAG_STAG                2u

/* MODE */
#define TMB_SESS_MODE_SPEC_EN_SHIFT 0u
#define TMB_SESS_MODE_SPEC_EN_MASK  0x00000001u
#define TMB_SESS_MODE_TS_EN_SHIFT   1u
#define TMB_SESS_MODE_TS_EN_MASK    0x00000002u
#define TMB_SESS_MODE_WS_EN_SHIFT   2u
#define TMB_SESS_MODE_WS_EN_MASK    0x00000004u
#define TMB_SESS_MODE_ARP_EN_SHIFT  4u
#define TMB_SESS_MODE_ARP_EN_MASK   0x00000010u
#define TMB_SESS_MODE_URGENCY_SHIFT 8u
#define TMB_SESS_MODE_URGENCY_MASK  0x00000700u
#define TMB_SESS_MODE_RESET         0x00000007u
#define TMB_SESS_MODE_WMASK         0x00000717u

/* CMD (write-only, reads return 0) */
#define TMB_SESS_CMD_OP_SHIFT       0u
#define TMB_SESS_CMD_OP_MASK        0x00000003u
#define TMB_SESS_CMD_RESET          0x00000000u
#define TMB_SESS_CMD_WMASK          0x00000003u

#define TMB_CMD_OPEN                0u
#define TMB_CMD_CLOSE               1u
#define TMB_CMD_RESET               2u

/* STATE (read-only) */
#define TMB_SESS_STATE_STATE_SHIFT    0u
#define TMB_SESS_STATE_STATE_MASK     0x0000000Fu
#define TMB_SESS_STATE_FIN_RCVD_SHIFT 8u
#define TMB_SESS_STATE_FIN_RCVD_MASK  0x00000100u
#define TMB_SESS_STATE_EPOCH_SHIFT    16u
#define TMB_SESS_STATE_EPOCH_MASK     0xFFFF0000u
#define TMB_SESS_STATE_RESET          0x00000000u
#define TMB_SESS_STATE_WMASK          0x00000000u

#define TMB_TCP_CLOSED              0u
#define TMB_TCP_SYN_SENT            1u
#define TMB_TCP_ESTABLISHED         2u
#define TMB_TCP_FIN_WAIT_1          3u
#define TMB_TCP_FIN_WAIT_2          4u
#define TMB_TCP_CLOSING             5u
#define TMB_TCP_TIME_WAIT           6u
#define TMB_TCP_CLOSE_WAIT          7u
#define TMB_TCP_LAST_ACK            8u

/* SND_UNA, SND_MAX, RCV_NXT, CREDIT (read-only mirrors) */
#define TMB_SESS_SND_UNA_RESET      0x00000000u
#define TMB_SESS_SND_UNA_WMASK      0x00000000u
#define TMB_SESS_SND_MAX_RESET      0x00000000u
#define TMB_SESS_SND_MAX_WMASK      0x00000000u
#define TMB_SESS_RCV_NXT_RESET      0x00000000u
#define TMB_SESS_RCV_NXT_WMASK      0x00000000u
#define TMB_SESS_CREDIT_RESET       0x00000000u
#define TMB_SESS_CREDIT_WMASK       0x00000000u

/* =============================================================================
 * Template descriptor blocks (index session * 4 + template)
 * =============================================================================
 */

#define TMB_TEMPLATES               4u
#define TMB_TEMPLATE_BYTES          128u
#define TMB_TEMPLATE_FIELDS         8u
#define TMB_REG_TPL_DESC            0x4000u
#define TMB_TPL_DESC_BASE(s, t)     (0x4000u + 64u * (4u * (unsigned)(s) + (unsigned)(t)))

#define TMB_TREG_CTRL               0x00u
#define TMB_TREG_LAYOUT             0x04u
#define TMB_TREG_FIELD(i)           (0x08u + 4u * (unsigned)(i))
#define TMB_TREG_SUM                0x28u
#define TMB_TREG_IN_USE             0x2Cu

/* CTRL: write 1 publishes, write 0 retracts */
#define TMB_TPL_CTRL_VALID_SHIFT    0u
#define TMB_TPL_CTRL_VALID_MASK     0x00000001u
#define TMB_TPL_CTRL_RESET          0x00000000u
#define TMB_TPL_CTRL_WMASK          0x00000001u

/* LAYOUT (contents kept across reset, not reset) */
#define TMB_TPL_LAYOUT_LEN_SHIFT         0u
#define TMB_TPL_LAYOUT_LEN_MASK          0x000000FFu
#define TMB_TPL_LAYOUT_CSUM_MODE_SHIFT   8u
#define TMB_TPL_LAYOUT_CSUM_MODE_MASK    0x00000100u
#define TMB_TPL_LAYOUT_COMP_OFFSET_SHIFT 16u
#define TMB_TPL_LAYOUT_COMP_OFFSET_MASK  0x007F0000u
#define TMB_TPL_LAYOUT_FIELD_EN_SHIFT    24u
#define TMB_TPL_LAYOUT_FIELD_EN_MASK     0xFF000000u
#define TMB_TPL_LAYOUT_WMASK             0xFF7F01FFu

#define TMB_CSUM_IN_TIME            0u
#define TMB_CSUM_COMPENSATION       1u

/* FIELD(i) (contents kept across reset, not reset) */
#define TMB_TPL_FIELD_OFFSET_SHIFT  0u
#define TMB_TPL_FIELD_OFFSET_MASK   0x0000007Fu
#define TMB_TPL_FIELD_LEN_M1_SHIFT  8u
#define TMB_TPL_FIELD_LEN_M1_MASK   0x00000700u
#define TMB_TPL_FIELD_WMASK         0x0000077Fu

/* SUM, IN_USE (read-only) */
#define TMB_TPL_SUM_SUM_SHIFT       0u
#define TMB_TPL_SUM_SUM_MASK        0x0000FFFFu
#define TMB_TPL_SUM_WMASK           0x00000000u
#define TMB_TPL_IN_USE_COUNT_SHIFT  0u
#define TMB_TPL_IN_USE_COUNT_MASK   0x00000007u
#define TMB_TPL_IN_USE_RESET        0x00000000u
#define TMB_TPL_IN_USE_WMASK        0x00000000u

/* =============================================================================
 * Template payload blocks (index session * 4 + template)
 * =============================================================================
 */

/* Payload byte 4w+i of a template is bits 8i+7:8i of word w. */
#define TMB_REG_TPL_DATA            0x8000u
#define TMB_TPL_DATA_BASE(s, t)     (0x8000u + 128u * (4u * (unsigned)(s) + (unsigned)(t)))
#define TMB_TPL_DATA_WORDS          32u

#endif /* TMB_REGS_H */
