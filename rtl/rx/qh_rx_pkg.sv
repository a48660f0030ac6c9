// Slot formats shared by the receive modules
package qh_rx_pkg;
  import qh_pkg::*;

  localparam int unsigned LINK_W = $clog2(N_LINKS);
  localparam int unsigned LINK_SLOTS = 4;
  localparam int unsigned LOCAL_W = $clog2(LINK_SLOTS);
  localparam int unsigned N_SLOTS = N_LINKS * LINK_SLOTS;
  localparam int unsigned SLOT_W = $clog2(N_SLOTS);
  localparam int unsigned SEGS = 2;

  typedef enum logic [1:0] {
    PH_DECIDE,
    PH_WAIT_CHK,
    PH_CHECKED,
    PH_SECOND
  } phase_e;

  // Header fields kept per slot
  typedef struct packed {
    logic [7:0]         opcode;
    logic               cmark;
    logic               nak;
    logic               last;
    logic               chain_valid;
    logic [CHAIN_W-1:0] chain;
    logic [PATH_W-1:0]  path;
    logic [NODE_W-1:0]  src_node;
    logic [CONN_W-1:0]  src_conn;
    logic [CONN_W-1:0]  dst_conn;
    logic [PSN_W-1:0]   psn;
    logic [PLEN_W-1:0]  len;
    logic [31:0]        aux;
  } packet_t;

  // Drop causes in check order
  typedef enum logic [2:0] {
    CAUSE_NONE,
    CAUSE_CRC,
    CAUSE_FRAMING,
    CAUSE_FIELD,
    CAUSE_NODE,
    CAUSE_CONN,
    CAUSE_BUSY,
    CAUSE_SOURCE
  } cause_e;

  // What dispatch sees of a slot
  typedef struct packed {
    packet_t                     pkt;
    cause_e                      cause;
    logic                        pinned;
    logic                        is_ack;
    logic                        waiting;
    logic [CTX_IDX_W-1:0]        idx;
    logic [CQ_W-1:0]             rcq;
    logic [RRING_W-1:0]          rring;
    logic                        at_epsn;
    logic                        fault;
    logic                        second;
    logic [SEGS-1:0][AXI_AW-1:0] seg_paddr;
    logic [SEGS-1:0][PLEN_W-1:0] seg_len;
    phase_e                      phase;
    qh_chk_result_e              result;
  } slot_view_t;

endpackage
