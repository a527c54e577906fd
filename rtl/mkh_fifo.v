// Synchronous FIFO with valid/ready on both sides.
module mkh_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter HEAD_REG = 0  // 1: m_data comes from a register of its own
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_WORD[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL = DEPTH_WORD[COUNT_W-1:0];

  reg [WIDTH-1:0] store_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  wire push;
  wire pop;

  // HANDSHAKE
  assign s_ready = !rst && (count_reg != FULL);
  assign m_valid = !rst && (count_reg != {COUNT_W{1'b0}});
  assign count   = count_reg;

  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // POINTERS AND COUNT
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      store_reg[wr_ptr_reg] <= s_data;
    end
  end

  // HEAD
  // With HEAD_REG the oldest entry is copied into a register as it becomes the
  // head, so the consumer sees no read mux and no pointer fanout. The copy is
  // loaded from the input when the FIFO is empty or holds only the entry that
  // leaves, and from the next storage entry otherwise.
  generate
    if (HEAD_REG) begin : g_head_reg
      wire [PTR_W-1:0] rd_ptr_step = (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      wire head_from_input = (count_reg == {COUNT_W{1'b0}}) ||
          (pop && (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}));
      reg [WIDTH-1:0] head_reg;

      always @(posedge clk) begin
        if (push && head_from_input) begin
          head_reg <= s_data;
        end else if (pop) begin
          head_reg <= store_reg[rd_ptr_step];
        end
      end

      assign m_data = head_reg;
    end else begin : g_head_mux
      assign m_data = store_reg[rd_ptr_reg];
    end
  endgenerate

endmodule
