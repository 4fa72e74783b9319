// Host-ownership directory RAM with its lookup shadow of the tag pipeline. The set is read
// in the RAM stage, and every directory write of the commit stage is applied to the copies
// held for the two younger stages, so the commit stage always decides on the set as its
// older operations left it. Writes reach the RAM one cycle after commit, from registers.
// The reset walk clears one set of every way per cycle.
module dsy_hod_dir (
    clk,
    rst_n,
    walk_done,
    lk_valid,
    lk_line,
    wr_valid,
    wr_set,
    wr_way,
    wr_entry,
    view_entries,
    view_match,
    view_use,
    view_rcl,
    view_gpend,
    view_bad
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  input clk;
  input rst_n;
  output walk_done;

  // Lookup in the RAM stage of the tag pipeline
  input lk_valid;
  input [LINE_W-1:0] lk_line;

  // Directory write of the commit stage
  input wr_valid;
  input [DIR_SET_W-1:0] wr_set;
  input [DIR_WAY_W-1:0] wr_way;
  input [DE_W-1:0] wr_entry;

  // Set as seen by the operation in the mask-read stage
  output [DIR_WAYS*DE_W-1:0] view_entries;
  output [DIR_WAYS-1:0] view_match;
  output [DIR_WAYS-1:0] view_use;
  output [DIR_WAYS-1:0] view_rcl;
  output [DIR_WAYS-1:0] view_gpend;
  output [DIR_WAYS-1:0] view_bad;

  genvar gw;

  // Reset walk. Its writes reach the RAM a cycle later, like every other write, so
  // the walk is done one cycle after its last set.
  reg dir_walk_busy_q;
  reg dir_walk_done_q;
  reg [DIR_SET_W-1:0] dir_walk_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_walk_busy_q <= 1'b1;
      dir_walk_done_q <= 1'b0;
      dir_walk_set_q  <= {DIR_SET_W{1'b0}};
    end else begin
      dir_walk_done_q <= ~dir_walk_busy_q;
      if (dir_walk_busy_q) begin
        dir_walk_set_q <= dir_walk_set_q + 1'b1;
        if (&dir_walk_set_q) begin
          dir_walk_busy_q <= 1'b0;
        end
      end
    end
  end

  assign walk_done = dir_walk_done_q;

  // Directory RAM, one per way. The commit stage decides the write late in its cycle
  // and every data bit goes to all the macros of the directory, so each way registers
  // its own copy of the write and puts it into the RAM in the next cycle. The keep
  // attribute stops synthesis from merging the copies.
  wire [DIR_WAYS*DE_W-1:0] dir_rdata;

  generate
    for (gw = 0; gw < DIR_WAYS; gw = gw + 1) begin : g_way
      reg ram_we_q;
      reg [DIR_SET_W-1:0] ram_set_q;
      reg [DE_W-1:0] ram_entry_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_we_q <= 1'b0;
          ram_set_q <= {DIR_SET_W{1'b0}};
          ram_entry_q <= {DE_W{1'b0}};
        end else begin
          ram_we_q <= dir_walk_busy_q | (wr_valid & (wr_way == gw));
          ram_set_q <= dir_walk_busy_q ? dir_walk_set_q : wr_set;
          ram_entry_q <= dir_walk_busy_q ? {DE_W{1'b0}} : wr_entry;
        end
      end

      dsy_ram_1r1w #(
          .DEPTH(DIR_SETS),
          .WIDTH(DE_W)
      ) u_ram (
          .clk(clk),
          .we(ram_we_q),
          .waddr(ram_set_q),
          .wdata(ram_entry_q),
          .re(lk_valid),
          .raddr(lk_line[DIR_SET_W-1:0]),
          .rdata(dir_rdata[gw*DE_W+:DE_W])
      );
    end
  endgenerate

  // The last two writes are not in the RAM output yet: the one of the read cycle
  // (lw) and the one before it (pw), which was still in the write registers
  reg dir_lw_valid_q;
  reg [DIR_SET_W-1:0] dir_lw_set_q;
  reg [DIR_WAY_W-1:0] dir_lw_way_q;
  reg [DE_W-1:0] dir_lw_entry_q;
  reg dir_pw_valid_q;
  reg [DIR_SET_W-1:0] dir_pw_set_q;
  reg [DIR_WAY_W-1:0] dir_pw_way_q;
  reg [DE_W-1:0] dir_pw_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_lw_valid_q <= 1'b0;
      dir_pw_valid_q <= 1'b0;
    end else begin
      dir_lw_valid_q <= wr_valid;
      dir_pw_valid_q <= dir_lw_valid_q;
    end
  end

  always @(posedge clk) begin
    dir_lw_set_q   <= wr_set;
    dir_lw_way_q   <= wr_way;
    dir_lw_entry_q <= wr_entry;
    dir_pw_set_q   <= dir_lw_set_q;
    dir_pw_way_q   <= dir_lw_way_q;
    dir_pw_entry_q <= dir_lw_entry_q;
  end

  // Compare stage copy
  reg [LINE_W-1:0] dir_line_s2;

  always @(posedge clk) begin
    dir_line_s2 <= lk_line;
  end

  wire [DIR_SET_W-1:0] dir_set_s2 = dir_line_s2[DIR_SET_W-1:0];
  wire dir_lw_hit_s2 = dir_lw_valid_q & (dir_lw_set_q == dir_set_s2);
  wire dir_pw_hit_s2 = dir_pw_valid_q & (dir_pw_set_q == dir_set_s2);
  wire dir_wr_hit_s2 = wr_valid & (wr_set == dir_set_s2);
  wire [DIR_WAYS*DE_W-1:0] dir_view_s2;

  generate
    for (gw = 0; gw < DIR_WAYS; gw = gw + 1) begin : g_view_s2
      assign dir_view_s2[gw*DE_W+:DE_W] = (dir_wr_hit_s2 & (wr_way == gw)) ? wr_entry :
          (dir_lw_hit_s2 & (dir_lw_way_q == gw)) ? dir_lw_entry_q :
          (dir_pw_hit_s2 & (dir_pw_way_q == gw)) ? dir_pw_entry_q : dir_rdata[gw*DE_W+:DE_W];
    end
  endgenerate

  // Mask-read stage copy
  reg [LINE_W-1:0] dir_line_s3;
  reg [DIR_WAYS*DE_W-1:0] dir_view_s3;

  always @(posedge clk) begin
    dir_line_s3 <= dir_line_s2;
    dir_view_s3 <= dir_view_s2;
  end

  wire [DIR_SET_W-1:0] dir_set_s3 = dir_line_s3[DIR_SET_W-1:0];
  wire [DIR_TAG_W-1:0] dir_tag_s3 = dir_line_s3[LINE_W-1:DIR_SET_W];
  wire dir_wr_hit_s3 = wr_valid & (wr_set == dir_set_s3);

  // Attributes of the forwarded entry are worked out beside those of the stored one
  wire dir_wr_use = (wr_entry[DE_STATE_LO+:DST_W] != DST_NONE) | wr_entry[DE_RCL] |
      wr_entry[DE_GPEND];
  wire dir_wr_match = dir_wr_use & (wr_entry[DIR_TAG_W-1:0] == dir_tag_s3);

  generate
    for (gw = 0; gw < DIR_WAYS; gw = gw + 1) begin : g_view_s3
      wire [DE_W-1:0] stored = dir_view_s3[gw*DE_W+:DE_W];
      wire fwd = dir_wr_hit_s3 & (wr_way == gw);
      wire stored_bad = ^stored;
      wire stored_use = (stored[DE_STATE_LO+:DST_W] != DST_NONE) | stored[DE_RCL] |
          stored[DE_GPEND];
      wire stored_match = stored_use & ~stored_bad & (stored[DIR_TAG_W-1:0] == dir_tag_s3);

      assign view_entries[gw*DE_W+:DE_W] = fwd ? wr_entry : stored;
      assign view_match[gw] = fwd ? dir_wr_match : stored_match;
      assign view_use[gw] = fwd ? dir_wr_use : stored_use;
      assign view_rcl[gw] = fwd ? wr_entry[DE_RCL] : stored[DE_RCL];
      assign view_gpend[gw] = fwd ? wr_entry[DE_GPEND] : stored[DE_GPEND];
      assign view_bad[gw] = ~fwd & stored_bad;
    end
  endgenerate

endmodule
