// Widths, flit layouts and encodings shared by every unit of the home node.
//
// Included inside a module body after its parameter list. Every including
// module declares NUM_CA, NUM_IO, NUM_PTRS, NUM_TRK, NUM_SETS, NUM_WAYS and
// MAX_RD.

// ADDRESS
localparam ADDR_W = 48;
localparam OFFSET_W = 6;
localparam SLICE_W = 4;
localparam LINE_W = ADDR_W - OFFSET_W;
localparam SET_W = $clog2(NUM_SETS);
localparam TAG_W = LINE_W - SLICE_W - SET_W;
localparam WAY_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1;

// line address fields
localparam LINE_SLICE_LSB = 0;
localparam LINE_SET_LSB = SLICE_W;
localparam LINE_TAG_LSB = SLICE_W + SET_W;

// AGENTS AND TRACKERS
localparam NUM_AGENTS = NUM_CA + NUM_IO;
localparam AGENT_W = $clog2(NUM_AGENTS);
localparam PTR_W = $clog2(NUM_CA);
localparam CNT_W = $clog2(NUM_CA + 1);
localparam TRK_W = $clog2(NUM_TRK);
localparam TXN_W = 8;
localparam NUM_VIC = 2;
localparam NUM_REQ_TRK = NUM_TRK - NUM_VIC;

// DIRECTORY ENTRY
localparam STATE_W = 3;
localparam SLOT_W = PTR_W + 1;
localparam LIST_W = NUM_PTRS * SLOT_W;  // pointer slots
localparam SHR_W = (LIST_W > CNT_W + 2) ? LIST_W : CNT_W + 2;  // room for two coarse groups
localparam ENTRY_W = STATE_W + SHR_W + TAG_W;
localparam ECC_R = (ENTRY_W <= 4) ? 3 :
                   (ENTRY_W <= 11) ? 4 :
                   (ENTRY_W <= 26) ? 5 :
                   (ENTRY_W <= 57) ? 6 :
                   (ENTRY_W <= 120) ? 7 : 8;
localparam ECC_W = ECC_R + 1;
localparam CODE_W = ENTRY_W + ECC_W;
localparam PLRU_W = NUM_WAYS - 1;
localparam ROW_W = NUM_WAYS * CODE_W + PLRU_W;

// coarse groups: G is the largest power of two within SHR_W - CNT_W and 2^PTR_W
localparam GROUP_LOG_FIT = $clog2(SHR_W - CNT_W + 1) - 1;
localparam GROUP_LOG = (GROUP_LOG_FIT < PTR_W) ? GROUP_LOG_FIT : PTR_W;
localparam NUM_GROUPS = 1 << GROUP_LOG;
localparam GROUP_SHIFT = PTR_W - GROUP_LOG;
localparam GROUP_SIZE = 1 << GROUP_SHIFT;  // agent IDs per group
localparam GROUPS_USED = ((NUM_CA - 1) >> GROUP_SHIFT) + 1;

// entry fields, sharers at the bottom
localparam ENT_SHR_LSB = 0;
localparam ENT_TAG_LSB = SHR_W;
localparam ENT_STATE_LSB = SHR_W + TAG_W;

// a slot is {valid, pointer}; counted and coarse modes keep the count in the low bits
localparam SLOT_VALID_BIT = PTR_W;
localparam SHR_GROUP_LSB = CNT_W;  // coarse group vector above the count

// row fields, way w at w * CODE_W, PLRU bits on top
localparam ROW_PLRU_LSB = NUM_WAYS * CODE_W;

// entry states
localparam [STATE_W-1:0] DIR_INV = 3'd0;
localparam [STATE_W-1:0] DIR_PTR = 3'd1;
localparam [STATE_W-1:0] DIR_CNT = 3'd2;
localparam [STATE_W-1:0] DIR_OWN = 3'd3;
localparam [STATE_W-1:0] DIR_HOME = 3'd4;
localparam [STATE_W-1:0] DIR_STASH = 3'd5;  // stash offered, owner slot holds the target
localparam [STATE_W-1:0] DIR_COARSE = 3'd6;  // count and group vector

// REQUEST OPCODES
localparam REQ_OP_W = 4;
localparam [REQ_OP_W-1:0] REQ_READ_SHARED = 4'd0;
localparam [REQ_OP_W-1:0] REQ_READ_UNIQUE = 4'd1;
localparam [REQ_OP_W-1:0] REQ_UPGRADE = 4'd2;
localparam [REQ_OP_W-1:0] REQ_WRITE_BACK = 4'd3;
localparam [REQ_OP_W-1:0] REQ_EVICT = 4'd4;
localparam [REQ_OP_W-1:0] REQ_READ_ONCE = 4'd5;
localparam [REQ_OP_W-1:0] REQ_WRITE_PARTIAL = 4'd6;
localparam [REQ_OP_W-1:0] REQ_ATOMIC_ALU = 4'd7;
localparam [REQ_OP_W-1:0] REQ_ATOMIC_CAS = 4'd8;
localparam [REQ_OP_W-1:0] REQ_WRITE_STASH = 4'd9;

// atomic operations
localparam AMO_OP_W = 4;
localparam [AMO_OP_W-1:0] AMO_SWAP = 4'd0;
localparam [AMO_OP_W-1:0] AMO_ADD = 4'd1;
localparam [AMO_OP_W-1:0] AMO_AND = 4'd2;
localparam [AMO_OP_W-1:0] AMO_OR = 4'd3;
localparam [AMO_OP_W-1:0] AMO_XOR = 4'd4;
localparam [AMO_OP_W-1:0] AMO_MIN = 4'd5;
localparam [AMO_OP_W-1:0] AMO_MAX = 4'd6;
localparam [AMO_OP_W-1:0] AMO_MINU = 4'd7;
localparam [AMO_OP_W-1:0] AMO_MAXU = 4'd8;

// atomic operand sizes
localparam AMO_SIZE_W = 2;
localparam [AMO_SIZE_W-1:0] AMO_SIZE_32 = 2'd0;
localparam [AMO_SIZE_W-1:0] AMO_SIZE_64 = 2'd1;
localparam [AMO_SIZE_W-1:0] AMO_SIZE_128 = 2'd2;

// QoS classes
localparam [0:0] QOS_LOW = 1'b0;
localparam [0:0] QOS_HIGH = 1'b1;

// SNOOP TYPES
localparam SNP_OP_W = 3;
localparam [SNP_OP_W-1:0] SNP_INV = 3'd0;
localparam [SNP_OP_W-1:0] SNP_INV_DATA = 3'd1;
localparam [SNP_OP_W-1:0] SNP_FWD_SHARED = 3'd2;
localparam [SNP_OP_W-1:0] SNP_FWD_UNIQUE = 3'd3;
localparam [SNP_OP_W-1:0] SNP_FWD_ONCE = 3'd4;
localparam [SNP_OP_W-1:0] SNP_STASH = 3'd5;

// LINE STATES carried in responses and data
localparam LST_W = 2;
localparam [LST_W-1:0] LST_I = 2'd0;
localparam [LST_W-1:0] LST_S = 2'd1;
localparam [LST_W-1:0] LST_E = 2'd2;
localparam [LST_W-1:0] LST_M = 2'd3;

// RESPONSE OPCODES, agent to home
localparam RSPI_OP_W = 1;
localparam [RSPI_OP_W-1:0] RSPI_SNP_RESP = 1'd0;
localparam [RSPI_OP_W-1:0] RSPI_COMP_ACK = 1'd1;

// RESPONSE OPCODES, home to agent
localparam RSPO_OP_W = 3;
localparam [RSPO_OP_W-1:0] RSPO_COMP = 3'd0;
localparam [RSPO_OP_W-1:0] RSPO_DBID = 3'd1;
localparam [RSPO_OP_W-1:0] RSPO_COMP_DBID = 3'd2;
localparam [RSPO_OP_W-1:0] RSPO_RETRY = 3'd3;
localparam [RSPO_OP_W-1:0] RSPO_GRANT = 3'd4;

// status codes
localparam STS_W = 2;
localparam [STS_W-1:0] STS_OK = 2'd0;
localparam [STS_W-1:0] STS_DATA_ERR = 2'd1;
localparam [STS_W-1:0] STS_REQ_ERR = 2'd2;

// DATA OPCODES, agent to home
localparam DATI_OP_W = 1;
localparam [DATI_OP_W-1:0] DATI_WRITE = 1'd0;
localparam [DATI_OP_W-1:0] DATI_SNP_RESP = 1'd1;

// data beats
localparam DATA_W = 256;
localparam BE_W = DATA_W / 8;
localparam BEATS = 2;
localparam LINE_BYTES = 64;

// REQUEST FLIT, agent to home
localparam REQ_OP_LSB = 0;
localparam REQ_SRC_LSB = REQ_OP_LSB + REQ_OP_W;
localparam REQ_TXN_LSB = REQ_SRC_LSB + AGENT_W;
localparam REQ_ADDR_LSB = REQ_TXN_LSB + TXN_W;
localparam REQ_QOS_LSB = REQ_ADDR_LSB + ADDR_W;
localparam REQ_GRANTED_LSB = REQ_QOS_LSB + 1;
localparam REQ_AMO_OP_LSB = REQ_GRANTED_LSB + 1;
localparam REQ_AMO_SIZE_LSB = REQ_AMO_OP_LSB + AMO_OP_W;
localparam REQ_STASH_TGT_LSB = REQ_AMO_SIZE_LSB + AMO_SIZE_W;
localparam REQ_FLIT_W = REQ_STASH_TGT_LSB + AGENT_W;

// SNOOP FLIT, home to caching agent
localparam SNP_OP_LSB = 0;
localparam SNP_TGT_LSB = SNP_OP_LSB + SNP_OP_W;
localparam SNP_HTXN_LSB = SNP_TGT_LSB + AGENT_W;
localparam SNP_LINE_LSB = SNP_HTXN_LSB + TRK_W;
localparam SNP_FWD_ID_LSB = SNP_LINE_LSB + LINE_W;
localparam SNP_FWD_TXN_LSB = SNP_FWD_ID_LSB + AGENT_W;
localparam SNP_FLIT_W = SNP_FWD_TXN_LSB + TXN_W;

// RESPONSE FLIT, agent to home
localparam RSPI_OP_LSB = 0;
localparam RSPI_SRC_LSB = RSPI_OP_LSB + RSPI_OP_W;
localparam RSPI_HTXN_LSB = RSPI_SRC_LSB + AGENT_W;
localparam RSPI_STATE_LSB = RSPI_HTXN_LSB + TRK_W;
localparam RSPI_FWD_LSB = RSPI_STATE_LSB + LST_W;
localparam RSPI_EVICTING_LSB = RSPI_FWD_LSB + 1;
localparam RSPI_TXN_LSB = RSPI_EVICTING_LSB + 1;
localparam RSPI_FLIT_W = RSPI_TXN_LSB + TXN_W;

// RESPONSE FLIT, home to agent
localparam RSPO_OP_LSB = 0;
localparam RSPO_TGT_LSB = RSPO_OP_LSB + RSPO_OP_W;
localparam RSPO_TXN_LSB = RSPO_TGT_LSB + AGENT_W;
localparam RSPO_HTXN_LSB = RSPO_TXN_LSB + TXN_W;
localparam RSPO_STATE_LSB = RSPO_HTXN_LSB + TRK_W;
localparam RSPO_STATUS_LSB = RSPO_STATE_LSB + LST_W;
localparam RSPO_QOS_LSB = RSPO_STATUS_LSB + STS_W;
localparam RSPO_FLIT_W = RSPO_QOS_LSB + 1;

// DATA FLIT, agent to home
localparam DATI_OP_LSB = 0;
localparam DATI_SRC_LSB = DATI_OP_LSB + DATI_OP_W;
localparam DATI_HTXN_LSB = DATI_SRC_LSB + AGENT_W;
localparam DATI_BEAT_LSB = DATI_HTXN_LSB + TRK_W;
localparam DATI_STATE_LSB = DATI_BEAT_LSB + 1;
localparam DATI_FWD_LSB = DATI_STATE_LSB + LST_W;
localparam DATI_EVICTING_LSB = DATI_FWD_LSB + 1;
localparam DATI_BE_LSB = DATI_EVICTING_LSB + 1;
localparam DATI_DATA_LSB = DATI_BE_LSB + BE_W;
localparam DATI_FLIT_W = DATI_DATA_LSB + DATA_W;

// DATA FLIT, home to agent
localparam DATO_TGT_LSB = 0;
localparam DATO_TXN_LSB = DATO_TGT_LSB + AGENT_W;
localparam DATO_HTXN_LSB = DATO_TXN_LSB + TXN_W;
localparam DATO_BEAT_LSB = DATO_HTXN_LSB + TRK_W;
localparam DATO_STATE_LSB = DATO_BEAT_LSB + 1;
localparam DATO_STATUS_LSB = DATO_STATE_LSB + LST_W;
localparam DATO_BE_LSB = DATO_STATUS_LSB + STS_W;
localparam DATO_DATA_LSB = DATO_BE_LSB + BE_W;
localparam DATO_FLIT_W = DATO_DATA_LSB + DATA_W;

// MESH PORT BUFFERS
localparam REQ_DEPTH = 8;
localparam RSP_DEPTH = 8;
localparam DAT_DEPTH = 8;
localparam CRD_W = 5;
localparam ECOMP_DEPTH = 8;

// DIRECTORY OPS presented at D0
localparam DOP_W = 4;
localparam [DOP_W-1:0] DOP_LOOKUP = 4'd0;
localparam [DOP_W-1:0] DOP_EVICT = 4'd1;
localparam [DOP_W-1:0] DOP_REMOVE = 4'd2;
localparam [DOP_W-1:0] DOP_CLEAR = 4'd3;
localparam [DOP_W-1:0] DOP_SCRUB = 4'd4;
localparam [DOP_W-1:0] DOP_INIT = 4'd5;
localparam [DOP_W-1:0] DOP_FLUSH = 4'd6;
localparam [DOP_W-1:0] DOP_REPLACE = 4'd7;  // home buffer replacement, 4'd6 is the flush walk's
localparam [DOP_W-1:0] DOP_STASH_CONFIRM = 4'd8;  // stash offered to owner target
localparam [DOP_W-1:0] DOP_STASH_FREE = 4'd9;  // stash offered to invalid

// reply the tracker owes its requester after a lookup
localparam RPL_W = 3;
localparam [RPL_W-1:0] RPL_NONE = 3'd0;
localparam [RPL_W-1:0] RPL_COMP_DATA = 3'd1;
localparam [RPL_W-1:0] RPL_COMP = 3'd2;
localparam [RPL_W-1:0] RPL_COMP_DBID = 3'd3;
localparam [RPL_W-1:0] RPL_FWD = 3'd4;
localparam [RPL_W-1:0] RPL_AMO_FILL = 3'd5;
localparam [RPL_W-1:0] RPL_AMO_HIT = 3'd6;
localparam [RPL_W-1:0] RPL_RECALL = 3'd7;

// reasons for a bounce
localparam BNC_W = 2;
localparam [BNC_W-1:0] BNC_NO_VICTIM = 2'd0;
localparam [BNC_W-1:0] BNC_SET_BUSY = 2'd1;
localparam [BNC_W-1:0] BNC_VICTIM_MATCH = 2'd2;

// snoop job modes; a coarse job carries its group vector in the list field
localparam SJOB_MODE_W = 2;
localparam [SJOB_MODE_W-1:0] SJOB_LIST = 2'd0;
localparam [SJOB_MODE_W-1:0] SJOB_BCAST = 2'd1;
localparam [SJOB_MODE_W-1:0] SJOB_COARSE = 2'd2;

// snoop summary bits
localparam SUM_W = 4;
localparam SUM_DATA = 0;
localparam SUM_NOT_FWD = 1;
localparam SUM_EVICTING = 2;
localparam SUM_KEPT = 3;

// MEMORY PORT
localparam AXI_ID_W = TRK_W;
localparam AXI_LEN = 8'd1;
localparam AXI_SIZE = 3'd5;
localparam AXI_BURST_INCR = 2'b01;
localparam AXI_RESP_OKAY = 2'b00;
localparam AXI_RESP_EXOKAY = 2'b01;
localparam AXI_RESP_SLVERR = 2'b10;
localparam AXI_RESP_DECERR = 2'b11;

// FAR-ATOMIC ENGINE
localparam AMO_LINES = 32;
localparam AMO_SLOT_W = $clog2(AMO_LINES);
localparam AMO_LANE_W = 128;  // widest operand, CAS 128
localparam AMO_BLOCK_W = 8;  // carry block of the far-atomic ALU

// engine jobs asked for by trackers
localparam AJOB_W = 3;
localparam [AJOB_W-1:0] AJOB_BIND = 3'd0;
localparam [AJOB_W-1:0] AJOB_FILL = 3'd1;
localparam [AJOB_W-1:0] AJOB_COPY = 3'd2;
localparam [AJOB_W-1:0] AJOB_COPY_RELEASE = 3'd3;
localparam [AJOB_W-1:0] AJOB_MERGE = 3'd4;

// CONFIGURATION
localparam QOS_WEIGHT_W = 4;
localparam [QOS_WEIGHT_W-1:0] QOS_LOW_WEIGHT_RESET = 4'd4;
localparam HIGH_RESERVE_RESET = 2;
localparam AERR_W = 2;
localparam [AERR_W-1:0] AERR_ADDR = 2'd0;
localparam [AERR_W-1:0] AERR_OPCODE = 2'd1;
localparam [AERR_W-1:0] AERR_ATOMIC = 2'd2;
localparam [AERR_W-1:0] AERR_STASH = 2'd3;  // WriteStash source or target
localparam SCRUB_INTERVAL_W = 8;
localparam STASH_EN_RESET = 1'b1;
localparam OVERFLOW_MODE_RESET = 1'b0;  // counted broadcast
localparam SCRUB_PASS_W = 16;
localparam NUM_IRQ = 6;

// APB
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;
