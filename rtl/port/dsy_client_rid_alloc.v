// Free list of response identifiers with one identifier picked ahead
module dsy_client_rid_alloc (
    clk,
    rst_n,
    take,
    avail,
    rid,
    free_valid,
    free_rid
);

  parameter RID_W = 7;
  localparam NUM_RIDS = 1 << RID_W;

  input clk;
  input rst_n;
  input take;
  output avail;
  output [RID_W-1:0] rid;
  input free_valid;
  input [RID_W-1:0] free_rid;

  reg [NUM_RIDS-1:0] free_q;
  reg pick_valid_q;
  reg [RID_W-1:0] pick_q;

  // Lowest free identifier, as a tree so the depth is RID_W muxes
  wire node_any[1:2*NUM_RIDS-1];
  wire [RID_W-1:0] node_rid[1:2*NUM_RIDS-1];

  genvar gn;
  generate
    for (gn = NUM_RIDS; gn < 2 * NUM_RIDS; gn = gn + 1) begin : g_leaf
      localparam integer LEAF = gn - NUM_RIDS;
      assign node_any[gn] = free_q[LEAF];
      assign node_rid[gn] = LEAF[RID_W-1:0];
    end
    for (gn = 1; gn < NUM_RIDS; gn = gn + 1) begin : g_node
      assign node_any[gn] = node_any[2*gn] || node_any[2*gn+1];
      assign node_rid[gn] = node_any[2*gn] ? node_rid[2*gn] : node_rid[2*gn+1];
    end
  endgenerate

  wire refill = !pick_valid_q || take;
  wire found = node_any[1];

  // The picked identifier leaves the free list; a freed one returns to it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= {NUM_RIDS{1'b1}};
      pick_valid_q <= 1'b0;
      pick_q <= {RID_W{1'b0}};
    end else begin
      if (refill) begin
        pick_valid_q <= found;
        if (found) begin
          pick_q <= node_rid[1];
        end
      end
      free_q <= (free_q & ~(({{(NUM_RIDS - 1) {1'b0}}, refill && found}) << node_rid[1])) |
          (({{(NUM_RIDS - 1) {1'b0}}, free_valid}) << free_rid);
    end
  end

  assign avail = pick_valid_q;
  assign rid   = pick_q;

endmodule
