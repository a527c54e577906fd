module mkh_rsp_turn_sva #(
    parameter SOURCES = 3
) (
    input wire               clk,
    input wire               rst,
    input wire [SOURCES-1:0] rsp_req,
    input wire [SOURCES-1:0] rsp_pop
);

  // SERVED OVER A WAITING SOURCE
  // passed_reg[i*SOURCES+j] is set once j is served while i waits, and clears when
  // i is served or stops waiting. Round robin serves i before j comes round again.
  reg [SOURCES*SOURCES-1:0] passed_reg;
  reg                       twice;
  integer i;
  integer j;

  always @(*) begin
    twice = 1'b0;
    for (i = 0; i < SOURCES; i = i + 1) begin
      for (j = 0; j < SOURCES; j = j + 1) begin
        if (i != j && rsp_req[i] && rsp_pop[j] && passed_reg[i*SOURCES+j]) twice = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      passed_reg <= {SOURCES * SOURCES{1'b0}};
    end else begin
      for (i = 0; i < SOURCES; i = i + 1) begin
        for (j = 0; j < SOURCES; j = j + 1) begin
          if (!rsp_req[i] || rsp_pop[i]) begin
            passed_reg[i*SOURCES+j] <= 1'b0;
          end else if (i != j && rsp_pop[j]) begin
            passed_reg[i*SOURCES+j] <= 1'b1;
          end
        end
      end
    end
  end

  a_rsp_round_robin :
  assert property (@(posedge clk) disable iff (rst) !twice);

endmodule

`ifndef GATE_LEVEL
bind mkh_mesh_port mkh_rsp_turn_sva #(
    .SOURCES(RSP_SOURCES)
) u_mkh_rsp_turn_sva (
    .clk    (clk),
    .rst    (rst),
    .rsp_req(rsp_req),
    .rsp_pop(rsp_pop)
);
`endif
