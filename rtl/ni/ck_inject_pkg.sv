// Records passed between the stages of the injection side.
package ck_inject_pkg;

  import ck_pkg::*;

  localparam int unsigned LINE_ADDR_W = ADDR_W - 5;  // 32-byte aligned address
  localparam int unsigned BEAT_CNT_W = 4;  // beats of one packet, 1 to 8
  localparam int unsigned PKT_IDX_W = 12;  // packets of a 1 MiB message

  // Command held in a queue, already checked.
  typedef struct packed {
    logic                   rdv;          // sent by rendezvous
    logic [MSG_LEN_W-2:0]   last_byte;    // length minus one
    logic [IMM_W-1:0]       imm;
    logic [TAG_W-1:0]       tag;
    logic [MSG_LEN_W-1:0]   length;
    logic [LINE_ADDR_W-1:0] remote_addr;
    logic [LINE_ADDR_W-1:0] local_addr;
    logic [CONN_W-1:0]      conn;
  } ck_cmd_t;

  // Issued message on its way to packetization.
  typedef struct packed {
    logic [XFER_W-1:0]      entry;        // message table entry
    logic                   rdv;          // RTS now, DATA after the CTS
    logic [MSG_SEQ_W-1:0]   seq;
    logic [GEN_W-1:0]       gen;
    logic [CONN_W-1:0]      remote_conn;
    ck_xyz_t                dst;
    logic                   host;         // H1 when set
    logic [PKT_IDX_W-1:0]   last_idx;
    logic [BEAT_CNT_W-1:0]  last_beats;
    logic [IMM_W-1:0]       imm;
    logic [MSG_LEN_W-1:0]   length;
    logic [LINE_ADDR_W-1:0] remote_addr;
    logic [LINE_ADDR_W-1:0] local_addr;
  } ck_msg_t;

  // Packet whose reads are under way, waiting for its header slot.
  typedef struct packed {
    ck_hdr_t               hdr;
    logic                  host;
    logic [BEAT_CNT_W-1:0] beats;
    logic [XFER_W-1:0]     entry;
    logic                  last;   // last packet of its message
    logic                  rts;    // header only
    logic                  data;   // adaptive DATA packet
  } ck_pkt_t;

  // Rendezvous transfer between its CTS and its last DATA packet.
  typedef struct packed {
    logic [XFER_W-1:0]      entry;
    logic [TRACKER_W-1:0]   tracker;
    logic [MSG_SEQ_W-1:0]   seq;
    logic [GEN_W-1:0]       gen;
    logic [CONN_W-1:0]      remote_conn;
    ck_xyz_t                dst;
    logic [PKT_IDX_W-1:0]   pkt_idx;      // next packet
    logic [PKT_IDX_W-1:0]   last_idx;
    logic [BEAT_CNT_W-1:0]  last_beats;
    logic [LINE_ADDR_W-1:0] line;         // local line of the next packet
  } ck_xfer_t;

  // Response header ready to inject.
  typedef struct packed {
    ck_hdr_t hdr;
    logic    host;
    ck_vc_t  vc;
  } ck_rsp_pkt_t;

endpackage
