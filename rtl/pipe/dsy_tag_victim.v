// Victim way choice: lowest eligible invalid way, else tree PLRU among the eligible ways
module dsy_tag_victim (
    eligible,
    invalid,
    plru,
    victim_valid,
    victim_way
);

  parameter NUM_WAYS = 16;
  localparam PLRU_W = NUM_WAYS - 1;
  localparam WAY_W = $clog2(NUM_WAYS);

  input [NUM_WAYS-1:0] eligible;
  input [NUM_WAYS-1:0] invalid;
  input [PLRU_W-1:0] plru;
  output victim_valid;
  output [WAY_W-1:0] victim_way;

  wire [NUM_WAYS-1:0] free_ways = eligible & invalid;

  // Lowest eligible invalid way
  reg [WAY_W-1:0] free_way;
  integer w;

  always @(*) begin
    free_way = {WAY_W{1'b0}};
    for (w = NUM_WAYS - 1; w >= 0; w = w - 1) begin
      if (free_ways[w]) begin
        free_way = w[WAY_W-1:0];
      end
    end
  end

  // Subtree occupancy, leaves at heap positions NUM_WAYS..2*NUM_WAYS-1
  reg [2*NUM_WAYS-1:0] any_eligible;
  integer n;

  always @(*) begin
    any_eligible = {2 * NUM_WAYS{1'b0}};
    for (n = 0; n < NUM_WAYS; n = n + 1) begin
      any_eligible[NUM_WAYS+n] = eligible[n];
    end
    for (n = NUM_WAYS - 1; n >= 1; n = n - 1) begin
      any_eligible[n] = any_eligible[2*n] | any_eligible[2*n+1];
    end
  end

  // Tree walk, turning away from a subtree with no eligible way
  reg [WAY_W-1:0] plru_way;
  reg go_right;
  integer level;
  integer node;

  always @(*) begin
    node = 1;
    go_right = 1'b0;
    for (level = 0; level < WAY_W; level = level + 1) begin
      go_right = any_eligible[2*node+1] & (plru[node-1] | ~any_eligible[2*node]);
      node = 2 * node + {31'd0, go_right};
    end
    plru_way = node[WAY_W-1:0];
  end

  assign victim_valid = |eligible;
  assign victim_way   = (|free_ways) ? free_way : plru_way;

endmodule
