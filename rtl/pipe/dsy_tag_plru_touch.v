// Tree PLRU update for an access to one way
module dsy_tag_plru_touch (
    plru_in,
    way,
    plru_out
);

  parameter NUM_WAYS = 16;
  localparam PLRU_W = NUM_WAYS - 1;
  localparam WAY_W = $clog2(NUM_WAYS);

  input [PLRU_W-1:0] plru_in;
  input [WAY_W-1:0] way;
  output reg [PLRU_W-1:0] plru_out;

  // Node n in 1-based heap order is bit n-1, and a set bit points the next victim right
  integer level;
  integer node;

  always @(*) begin
    plru_out = plru_in;
    node = 1;
    for (level = 0; level < WAY_W; level = level + 1) begin
      plru_out[node-1] = ~way[WAY_W-1-level];
      node = 2 * node + {31'd0, way[WAY_W-1-level]};
    end
  end

endmodule
