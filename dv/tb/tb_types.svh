// MESSAGES
// one record for every flit kind; fields a channel lacks stay zero
typedef struct {
  int op;
  int src;
  int tgt;
  int txn;
  int htxn;
  longint line;
  longint addr;
  int state;
  int status;
  int qos;
  int granted;
  int fwd;
  int evicting;
  int beat;
  bit [31:0] be;
  bit [255:0] data;
  int fwd_id;
  int fwd_txn;
  int amo_op;
  int amo_size;
  int stash_tgt;
  int forwarded;  // CompData sent by an owner, not by the home
  longint stamp;  // cycle the flit was on the home's port
  longint due;  // cycle it reaches its destination
  longint seq;
} msg_t;

// REQUESTS
localparam int RQ_QUEUED = 0;
localparam int RQ_SENT = 1;
localparam int RQ_RETRIED = 2;
localparam int RQ_DONE = 3;

typedef struct {
  int agent;
  int txn;
  int op;
  longint line;
  longint addr;
  int qos;
  int phase;
  int granted;
  int retries;
  int retry_rank;  // place among the agent's retried requests of its class at the last RetryAck
  int beats;  // bit mask of CompData beats received
  bit [511:0] rdata;
  int rstate;
  int rstatus;
  int rhtxn;
  int rforwarded;
  int got_data;
  int got_comp;
  int got_dbid;
  int wb_reply;  // 1 Comp, 2 CompDBIDResp
  bit [63:0] wmask;
  bit [511:0] wdata;
  longint issue_cycle;
  longint first_send;
  longint send_cycle;
  longint retry_cycle;
  longint done_cycle;
  longint once_start;
  int amo_op;
  int amo_size;
  int expect_error;  // expected to end with Comp STS_REQ_ERR
  int snoops;  // snoops of the line sent while outstanding
  int snoop_base;  // snoops of the line before it was sent
  int data_delay;  // cycles between DBIDResp and WriteData
  int beat_gap;  // extra cycles between WriteData beat 0 and beat 1
  int stash_tgt;
  int stash_seen;  // SnpStash of this WriteStash on the port
  int stash_outcome;  // STASH_NONE, STASH_ACCEPTED or STASH_DECLINED
  int stash_acked;  // the target's CompAck has left
  int stash_htxn;  // htxn of the SnpStash, and of the target's CompData and CompAck
  int stash_disabled;  // STASH_EN was clear when the request left
  int stash_epoch;  // FEATURE_CTRL writes seen before the request left
  int stash_entry;  // entry kind at the lookup as the snoops showed it, -1 before
  int stash_home;  // the line was home owned as far as the ports show
  int stash_read_error;  // the tracker's memory read failed
  int stash_writes;  // memory writes of the line by the tracker
  bit [63:0] stash_wstrb;  // WSTRB of the last of them
} req_t;

// stash outcomes of a WriteStash
localparam int STASH_NONE = 0;
localparam int STASH_ACCEPTED = 1;
localparam int STASH_DECLINED = 2;

// a target's own record of an accepted stash takes this opcode, which no flit carries
localparam int OP_STASH_FILL = 16;

// entry kinds at a WriteStash lookup, as its snoops show them
localparam int STASH_ENTRY_NONE = 0;
localparam int STASH_ENTRY_SHARED_OTHER = 1;  // pointer S without the target
localparam int STASH_ENTRY_SHARED_TARGET = 2;
localparam int STASH_ENTRY_COUNTED = 3;
localparam int STASH_ENTRY_OWNER_CLEAN = 4;
localparam int STASH_ENTRY_OWNER_DIRTY = 5;
localparam int STASH_ENTRY_TARGET_OWNER = 6;

// why a WriteStash made no offer
localparam int STASH_FALLBACK_READ_ERROR = 0;
localparam int STASH_FALLBACK_DISABLED = 1;
localparam int STASH_FALLBACK_HOME = 2;

// CACHING AGENT LINES
typedef struct {
  int state;
  bit [511:0] data;
  int busy_txn;  // outstanding request on the line, or -1
  int evict_out;
  int wb_out;
  int wb_snooped;
  int wb_snoop_op;
  bit [511:0] wb_data;
  int held;  // snoop answer held behind an Evict
  msg_t held_snoop;
  int held_fwd;
  longint comp_stamp;  // cycle the last Evict or WriteBack reply left the home
} cline_t;

// snoop-time view of an agent, for coverage
localparam int VIEW_I = 0;
localparam int VIEW_S = 1;
localparam int VIEW_E = 2;
localparam int VIEW_M = 3;
localparam int VIEW_EVICT = 4;
localparam int VIEW_WB = 5;
localparam int VIEW_UPGRADE = 6;
