// Victim way choice: lowest eligible invalid way, else tree PLRU among the eligible ways
module dsy_tag_victim (
    eligible,
    invalid,
    plru,
    victim_valid,
    victim_onehot,
    victim_way
);

  parameter NUM_WAYS = 16;
  localparam PLRU_W = NUM_WAYS - 1;
  localparam WAY_W = $clog2(NUM_WAYS);

  input [NUM_WAYS-1:0] eligible;
  input [NUM_WAYS-1:0] invalid;
  input [PLRU_W-1:0] plru;
  output victim_valid;
  output [NUM_WAYS-1:0] victim_onehot;
  output [WAY_W-1:0] victim_way;

  wire [NUM_WAYS-1:0] free_ways = eligible & invalid;

  // Lowest eligible invalid way
  reg [NUM_WAYS-1:0] free_onehot;
  reg free_below;
  integer w;

  always @(*) begin
    free_below = 1'b0;
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      free_onehot[w] = free_ways[w] & ~free_below;
      free_below = free_below | free_ways[w];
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

  // Every node decides its turn at once, turning away from a subtree with no eligible
  // way. A leaf is the victim when each node above it turns towards it, which gives
  // the same leaf as walking down from the root.
  reg [NUM_WAYS-1:0] go_right;
  reg [NUM_WAYS-1:0] plru_onehot;
  integer parent;
  integer leaf;
  integer level;
  integer node;

  always @(*) begin
    go_right = {NUM_WAYS{1'b0}};
    for (parent = 1; parent < NUM_WAYS; parent = parent + 1) begin
      go_right[parent] = any_eligible[2*parent+1] & (plru[parent-1] | ~any_eligible[2*parent]);
    end
    for (leaf = 0; leaf < NUM_WAYS; leaf = leaf + 1) begin
      plru_onehot[leaf] = 1'b1;
      node = NUM_WAYS + leaf;
      for (level = 0; level < WAY_W; level = level + 1) begin
        plru_onehot[leaf] = plru_onehot[leaf] & (go_right[node>>1] == node[0]);
        node = node >> 1;
      end
    end
  end

  assign victim_valid  = |eligible;
  assign victim_onehot = (|free_ways) ? free_onehot : plru_onehot;

  // Way number of the one-hot choice
  reg [WAY_W-1:0] way_number;
  integer k;

  always @(*) begin
    way_number = {WAY_W{1'b0}};
    for (k = 0; k < NUM_WAYS; k = k + 1) begin
      if (victim_onehot[k]) begin
        way_number = way_number | k[WAY_W-1:0];
      end
    end
  end

  assign victim_way = way_number;

endmodule
