// Directory D2: correct, patch newer writes, tag compare and busy ways.
// The shared include and parameter list carry values this unit does not use.
// verilator lint_off UNUSEDPARAM
module mkh_dir_match #(
    parameter NUM_CA   = 64,
    parameter NUM_IO   = 16,
    parameter NUM_PTRS = 4,
    parameter NUM_TRK  = 64,
    parameter NUM_SETS = 4096,
    parameter NUM_WAYS = 16,
    parameter MAX_RD   = 48
) (
    clk,
    rst,
    d2_valid,
    d2_read,
    d2_kind,
    d2_trk,
    d2_opcode,
    d2_line,
    d2_agent,
    d2_txn,
    d2_row,
    d2_syndrome,
    d2_busy,
    d2_held,
    d2_own_wait,
    win0_set_wait,
    win1_set_wait,
    win2_set_wait,
    win0_way_write,
    win0_claim,
    win0_plru_touch,
    win0_set,
    win0_way,
    win0_entry,
    win0_plru,
    win0_fix,
    win1_way_write,
    win1_claim,
    win1_plru_touch,
    win1_set,
    win1_way,
    win1_entry,
    win1_plru,
    win1_fix,
    win2_way_write,
    win2_claim,
    win2_plru_touch,
    win2_set,
    win2_way,
    win2_entry,
    win2_plru,
    win2_fix,
    d3_valid,
    d3_kind,
    d3_trk,
    d3_opcode,
    d3_line,
    d3_agent,
    d3_txn,
    d3_agent_ca,
    d3_hit,
    d3_hit_way,
    d3_hit_state,
    d3_hit_shr,
    d3_valid_mask,
    d3_busy,
    d3_plru,
    d3_code_row,
    d3_fix,
    d3_fatal,
    d3_report,
    d3_syndrome,
    d3_same_set_ahead,
    d3_same_line_ahead,
    d3_held,
    d3_own_wait
);
  `include "mkh_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // D2 op and row
  input wire d2_valid;
  input wire d2_read;
  input wire [DOP_W-1:0] d2_kind;
  input wire [TRK_W-1:0] d2_trk;
  input wire [REQ_OP_W-1:0] d2_opcode;
  input wire [LINE_W-1:0] d2_line;
  input wire [AGENT_W-1:0] d2_agent;
  input wire [TXN_W-1:0] d2_txn;
  input wire [ROW_W-1:0] d2_row;
  input wire [NUM_WAYS*ECC_W-1:0] d2_syndrome;
  input wire [NUM_WAYS-1:0] d2_busy;
  input wire d2_held;  // another tracker heads the queue of this set
  input wire d2_own_wait;  // the op's tracker waits in a set queue
  // joins to a set queue in the window, which the query did not see
  input wire win0_set_wait;
  input wire win1_set_wait;
  input wire win2_set_wait;

  // write window, 0 is the op in D4, 1 and 2 wrote one and two cycles ago
  input wire win0_way_write;
  input wire win0_claim;
  input wire win0_plru_touch;
  input wire [SET_W-1:0] win0_set;
  input wire [WAY_W-1:0] win0_way;
  input wire [ENTRY_W-1:0] win0_entry;
  input wire [PLRU_W-1:0] win0_plru;
  input wire [NUM_WAYS-1:0] win0_fix;
  input wire win1_way_write;
  input wire win1_claim;
  input wire win1_plru_touch;
  input wire [SET_W-1:0] win1_set;
  input wire [WAY_W-1:0] win1_way;
  input wire [ENTRY_W-1:0] win1_entry;
  input wire [PLRU_W-1:0] win1_plru;
  input wire [NUM_WAYS-1:0] win1_fix;
  input wire win2_way_write;
  input wire win2_claim;
  input wire win2_plru_touch;
  input wire [SET_W-1:0] win2_set;
  input wire [WAY_W-1:0] win2_way;
  input wire [ENTRY_W-1:0] win2_entry;
  input wire [PLRU_W-1:0] win2_plru;
  input wire [NUM_WAYS-1:0] win2_fix;

  // D3 registers
  output reg d3_valid;
  output reg [DOP_W-1:0] d3_kind;
  output reg [TRK_W-1:0] d3_trk;
  output reg [REQ_OP_W-1:0] d3_opcode;
  output reg [LINE_W-1:0] d3_line;
  output reg [AGENT_W-1:0] d3_agent;
  output reg [TXN_W-1:0] d3_txn;
  output reg d3_agent_ca;
  output reg d3_hit;
  output reg [WAY_W-1:0] d3_hit_way;
  output reg [STATE_W-1:0] d3_hit_state;
  output reg [SHR_W-1:0] d3_hit_shr;
  output reg [NUM_WAYS-1:0] d3_valid_mask;
  output reg [NUM_WAYS-1:0] d3_busy;
  output reg [PLRU_W-1:0] d3_plru;
  output reg [NUM_WAYS*CODE_W-1:0] d3_code_row;
  output reg [NUM_WAYS-1:0] d3_fix;
  output reg [NUM_WAYS-1:0] d3_fatal;
  output reg [NUM_WAYS-1:0] d3_report;
  output reg [NUM_WAYS*ECC_W-1:0] d3_syndrome;
  output reg d3_same_set_ahead;
  output reg d3_same_line_ahead;
  output reg d3_held;
  output reg d3_own_wait;

  wire [SET_W-1:0] set = d2_line[LINE_SET_LSB+:SET_W];
  wire [TAG_W-1:0] tag = d2_line[LINE_TAG_LSB+:TAG_W];

  // WINDOW SET MATCH
  wire win0_same = (win0_set == set);
  wire win1_same = (win1_set == set);
  wire win2_same = (win2_set == set);

  // PER WAY CORRECT AND PATCH
  wire [NUM_WAYS*CODE_W-1:0] code_row;
  wire [NUM_WAYS-1:0] valid_mask;
  wire [NUM_WAYS-1:0] hit_vec;
  wire [NUM_WAYS-1:0] fix;
  wire [NUM_WAYS-1:0] fatal;
  wire [NUM_WAYS-1:0] report;
  wire [NUM_WAYS-1:0] busy;

  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : gen_way
      localparam [WAY_W-1:0] WAY = way;
      wire [CODE_W-1:0] corrected;
      wire way_error;
      wire way_fatal;

      mkh_secded_cor #(
          .DATA_W(ENTRY_W)
      ) u_cor (
          .code     (d2_row[way*CODE_W+:CODE_W]),
          .syndrome (d2_syndrome[way*ECC_W+:ECC_W]),
          .corrected(corrected),
          .error    (way_error),
          .fatal    (way_fatal)
      );

      // youngest write wins
      wire patch0 = win0_way_write & win0_same & (win0_way == WAY);
      wire patch1 = win1_way_write & win1_same & (win1_way == WAY);
      wire patch2 = win2_way_write & win2_same & (win2_way == WAY);
      wire patched = patch0 | patch1 | patch2;
      wire [ENTRY_W-1:0] patch_entry = patch0 ? win0_entry : patch1 ? win1_entry : win2_entry;

      // An uncorrectable way reads as an invalid entry with a clean code.
      assign code_row[way*CODE_W+:CODE_W] =
          patched ? {{ECC_W{1'b0}}, patch_entry} :
          way_fatal ? {CODE_W{1'b0}} : corrected;

      wire [STATE_W-1:0] way_state = code_row[way*CODE_W+ENT_STATE_LSB+:STATE_W];
      wire [  TAG_W-1:0] way_tag = code_row[way*CODE_W+ENT_TAG_LSB+:TAG_W];
      assign valid_mask[way] = (way_state >= DIR_PTR) && (way_state <= DIR_COARSE);  // code 7 reads as invalid
      assign hit_vec[way] = valid_mask[way] & (way_tag == tag);

      // error ways, less those a window write already repaired
      assign fix[way] = d2_read & ~patched & way_error;
      assign fatal[way] = fix[way] & way_fatal;
      assign report[way] = fix[way] & ~(win0_same & win0_fix[way]) &
          ~(win1_same & win1_fix[way]) & ~(win2_same & win2_fix[way]);

      // claims made after the tracker mask was read
      assign busy[way] = d2_busy[way] | (win0_claim & win0_same & (win0_way == WAY)) |
          (win1_claim & win1_same & (win1_way == WAY)) |
          (win2_claim & win2_same & (win2_way == WAY));
    end
  endgenerate

  // PLRU PATCH
  wire [PLRU_W-1:0] plru = (win0_plru_touch & win0_same) ? win0_plru :
                           (win1_plru_touch & win1_same) ? win1_plru :
                           (win2_plru_touch & win2_same) ? win2_plru :
                           d2_row[ROW_PLRU_LSB+:PLRU_W];

  // HIT SELECT
  reg [WAY_W-1:0] hit_way;
  reg [ENTRY_W-1:0] hit_entry;
  integer index;
  always @* begin
    hit_way   = {WAY_W{1'b0}};
    hit_entry = {ENTRY_W{1'b0}};
    for (index = 0; index < NUM_WAYS; index = index + 1) begin
      if (hit_vec[index]) begin
        hit_way   = hit_way | index[WAY_W-1:0];
        hit_entry = hit_entry | code_row[index*CODE_W+:ENTRY_W];
      end
    end
  end

  // LINE MATCH WITH THE OP ONE STAGE AHEAD
  wire same_set_ahead = d3_valid & (d3_line[LINE_SET_LSB+:SET_W] == set);
  wire same_line_ahead = same_set_ahead & (d3_line[LINE_TAG_LSB+:TAG_W] == tag);

  // HELD SET
  // A lookup bounced in the window for want of a way or a victim tracker joins its
  // set's queue, so the set counts as held for an op whose tracker waits in none.
  wire win_set_wait = (win0_set_wait & win0_same) | (win1_set_wait & win1_same) |
      (win2_set_wait & win2_same);
  wire held = d2_held | (win_set_wait & ~d2_own_wait);

  // D3 REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      d3_valid <= 1'b0;
    end else begin
      d3_valid <= d2_valid;
    end
  end

  always @(posedge clk) begin
    d3_kind <= d2_kind;
    d3_trk <= d2_trk;
    d3_opcode <= d2_opcode;
    d3_line <= d2_line;
    d3_agent <= d2_agent;
    d3_txn <= d2_txn;
    d3_agent_ca <= ({1'b0, d2_agent} < NUM_CA[AGENT_W:0]);
    d3_hit <= d2_read & (|hit_vec);
    d3_hit_way <= hit_way;
    d3_hit_state <= hit_entry[ENT_STATE_LSB+:STATE_W];
    d3_hit_shr <= hit_entry[ENT_SHR_LSB+:SHR_W];
    d3_valid_mask <= valid_mask;
    d3_busy <= busy;
    d3_plru <= plru;
    d3_code_row <= code_row;
    d3_fix <= fix;
    d3_fatal <= fatal;
    d3_report <= report;
    d3_syndrome <= d2_syndrome;
    d3_same_set_ahead <= same_set_ahead;
    d3_same_line_ahead <= same_line_ahead;
    d3_held <= held;
    d3_own_wait <= d2_own_wait;
  end

endmodule
