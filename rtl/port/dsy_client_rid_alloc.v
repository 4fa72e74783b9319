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
  // Each level is a vector of its own, because Verilator takes one array that
  // holds every level for circular logic and evaluates it in a loop.
  genvar gl, gn;
  generate
    for (gl = 1; gl <= RID_W; gl = gl + 1) begin : g_level
      localparam integer NODES = NUM_RIDS >> gl;
      wire [NODES-1:0] any;
      wire [NODES*gl-1:0] low;
      for (gn = 0; gn < NODES; gn = gn + 1) begin : g_node
        if (gl == 1) begin : g_leaf
          assign any[gn] = free_q[2*gn] || free_q[2*gn+1];
          assign low[gn] = !free_q[2*gn];
        end else begin : g_inner
          wire left_any = g_level[gl-1].any[2*gn];
          wire right_any = g_level[gl-1].any[2*gn+1];
          wire [gl-2:0] left_low = g_level[gl-1].low[2*gn*(gl-1)+:gl-1];
          wire [gl-2:0] right_low = g_level[gl-1].low[(2*gn+1)*(gl-1)+:gl-1];
          assign any[gn] = left_any || right_any;
          assign low[gn*gl+:gl] = left_any ? {1'b0, left_low} : {1'b1, right_low};
        end
      end
    end
  endgenerate

  wire found = g_level[RID_W].any[0];
  wire [RID_W-1:0] found_rid = g_level[RID_W].low;

  wire refill = !pick_valid_q || take;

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
          pick_q <= found_rid;
        end
      end
      free_q <= (free_q & ~(({{(NUM_RIDS - 1) {1'b0}}, refill && found}) << found_rid)) |
          (({{(NUM_RIDS - 1) {1'b0}}, free_valid}) << free_rid);
    end
  end

  assign avail = pick_valid_q;
  assign rid   = pick_q;

endmodule
