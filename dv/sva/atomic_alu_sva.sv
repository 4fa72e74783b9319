// Checker bound into every dsy_atomic_alu instance
module dsy_atomic_alu_sva (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [3:0] in_aop,
    input logic [2:0] in_atype,
    input logic [2:0] in_offset,
    input logic [63:0] in_old,
    input logic [63:0] in_operand,
    input logic out_valid,
    input logic [63:0] out_word
);

  localparam int LATENCY = 4;

  // The checks start once reset has been seen low at a clock edge
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // Fixed latency, both ways
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      in_valid |-> ##LATENCY out_valid)
  else $error("atomic_alu: no result %0d cycles after an operation", LATENCY);
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      out_valid |-> $past(in_valid, LATENCY))
  else $error("atomic_alu: result without an operation %0d cycles earlier", LATENCY);

  // Known control and data
  assert property (@(posedge clk) disable iff (!armed) rst_n |-> !$isunknown(out_valid))
  else $error("atomic_alu: out_valid unknown");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      in_valid |-> !$isunknown({in_aop, in_atype, in_offset, in_old, in_operand}))
  else $error("atomic_alu: unknown operation or operand");
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      out_valid |-> !$isunknown(out_word))
  else $error("atomic_alu: unknown result");

  // Well-formed operations only: the port rejects every other pair
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      in_valid |-> ((in_aop <= 4'd9 && in_atype <= 3'd1) ||
                    (in_aop inside {4'd10, 4'd11, 4'd12} && in_atype inside {3'd2, 3'd3, 3'd4})))
  else $error("atomic_alu: malformed operation %0d on type %0d", in_aop, in_atype);

  // Operand offset aligned to its size
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      in_valid |-> ((in_atype == 3'd1) ? (in_offset == 3'd0) :
                    (in_atype inside {3'd0, 3'd2}) ? (in_offset[1:0] == 2'd0) : !in_offset[0]))
  else $error("atomic_alu: offset %0d not aligned for type %0d", in_offset, in_atype);

endmodule

bind dsy_atomic_alu dsy_atomic_alu_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_aop(in_aop),
    .in_atype(in_atype),
    .in_offset(in_offset),
    .in_old(in_old),
    .in_operand(in_operand),
    .out_valid(out_valid),
    .out_word(out_word)
);
