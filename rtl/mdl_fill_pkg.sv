// Types private to the link and the fill unit
package mdl_fill_pkg;
  import mdl_pkg::*;

  // Life of a transaction ID. A retired ID waits in ID_QUAR for its late response or for
  // software to release it.
  typedef enum logic [2:0] {
    ID_FREE = 3'd0,
    ID_SENT = 3'd1,
    ID_DATA = 3'd2,
    ID_ACKQ = 3'd3,
    ID_QUAR = 3'd4
  } id_state_e;

  // ID table entry, written when the header is sent
  typedef struct packed {
    line_t     line;
    owner_e    owner;
    mshr_idx_t entry;
    logic      demand;
    logic      want_unique;
    logic      read;
  } id_entry_t;

  // CMO header from the AMO sequencer and its CmoAck, laid out as the sequencer's own
  // request and answer types so that the two connect directly
  typedef struct packed {
    logic    valid;
    req_op_e op;
    line_t   line;
  } link_cmo_t;

  typedef struct packed {
    logic valid;
    logic error;
  } link_cmo_ack_t;

  // A response flit of a retired ID, taken off the channel and dropped
  typedef struct packed {
    logic valid;
    id_t  id;
    logic data;
    logic first;
  } late_rsp_t;

  // Life of a fill-buffer slot
  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_BEAT1  = 3'd1,
    SLOT_READY  = 3'd2,
    SLOT_PASS   = 3'd3,
    SLOT_MOVE   = 3'd4,
    SLOT_LOADS  = 3'd5,
    SLOT_ACK    = 3'd6,
    SLOT_FINISH = 3'd7
  } slot_state_e;

  // What the slot tells the MSHR file once it is done
  typedef enum logic [1:0] {
    FINISH_NONE    = 2'd0,
    FINISH_RETIRE  = 2'd1,
    FINISH_REISSUE = 2'd2
  } finish_e;

  // Response header kept per slot from beat 0
  typedef struct packed {
    id_t       id;
    owner_e    owner;
    mshr_idx_t entry;
    logic      demand;
    line_t     line;
    logic      grant_unique;
    logic      error;
  } slot_meta_t;

  // A merged load picked for return, on its way to the fill-buffer read
  typedef struct packed {
    logic       valid;
    merged_ld_t ld;
  } ret_pick_t;

endpackage
