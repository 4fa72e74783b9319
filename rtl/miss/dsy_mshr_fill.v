// Read data from memory and deferred answers, turned into data-array fills and reads
module dsy_mshr_fill (
    clk,
    rst_n,
    mr_valid,
    mr_ready,
    mr_id,
    mr_data,
    mr_poison,
    mr_err,
    rw_valid,
    rw_entry,
    rw_half,
    rw_err,
    rw_ready,
    ans_space,
    ld_valid,
    ld_entry,
    ld_half,
    ld_err,
    ld_quiet,
    mrs_valid,
    loc_valid,
    loc_entry,
    loc_half,
    ent_line,
    ent_way,
    kp_we,
    kp_entry,
    kp_data,
    mop_valid,
    mop_ready,
    mop_kind,
    mop_tag,
    mop_set,
    mop_way,
    mop_line,
    mop_half,
    mop_data,
    mop_poison,
    mop_keep,
    err_valid,
    err_addr
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter FILL_DEPTH = 4;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam BEAT_REC_W = MEM_ID_W + 1 + POISON_W + MEM_DATA_W;
  localparam FILL_CNT_W = $clog2(FILL_DEPTH + 1);

  input clk;
  input rst_n;

  // Read data from memory
  input mr_valid;
  output mr_ready;
  input [MEM_ID_W-1:0] mr_id;
  input [MEM_DATA_W-1:0] mr_data;
  input [POISON_W-1:0] mr_poison;
  input mr_err;

  // Deferred answers
  input rw_valid;
  input [MSHR_W-1:0] rw_entry;
  input rw_half;
  input rw_err;
  output rw_ready;

  // Answer slots and job start
  input ans_space;
  output ld_valid;
  output [MSHR_W-1:0] ld_entry;
  output ld_half;
  output ld_err;
  output ld_quiet;
  input mrs_valid;
  output loc_valid;
  output [MSHR_W-1:0] loc_entry;
  output loc_half;

  // Entry fields and kept-byte masks
  input [NUM_MSHRS*LINE_W-1:0] ent_line;
  input [NUM_MSHRS*WAY_W-1:0] ent_way;
  input [4-1:0] kp_we;
  input [MSHR_W-1:0] kp_entry;
  input [128-1:0] kp_data;

  // Data-array fills and reads
  output mop_valid;
  input mop_ready;
  output mop_kind;
  output [MSHR_W-1:0] mop_tag;
  output [SET_W-1:0] mop_set;
  output [WAY_W-1:0] mop_way;
  output [LINE_W-1:0] mop_line;
  output mop_half;
  output [HALF_W-1:0] mop_data;
  output [POISON_W-1:0] mop_poison;
  output [64-1:0] mop_keep;

  // Memory read error event
  output err_valid;
  output [ADDR_W-1:0] err_addr;

  // Read data buffer
  wire beat_empty;
  wire beat_full;
  wire [FILL_CNT_W-1:0] beat_count;
  wire [BEAT_REC_W-1:0] beat_head;
  wire beat_pop;

  dsy_fifo #(
      .DEPTH(FILL_DEPTH),
      .WIDTH(BEAT_REC_W)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push(mr_valid & ~beat_full),
      .push_data({mr_id, mr_err, mr_poison, mr_data}),
      .pop(beat_pop),
      .pop_data(beat_head),
      .empty(beat_empty),
      .full(beat_full),
      .count(beat_count)
  );

  assign mr_ready = ~beat_full;

  wire [MEM_ID_W-1:0] head_id = beat_head[BEAT_REC_W-1-:MEM_ID_W];
  wire [MSHR_W-1:0] head_entry = head_id[MSHR_W:1];
  wire head_half = head_id[0];
  wire head_err = beat_head[MEM_DATA_W+POISON_W];
  wire [POISON_W-1:0] head_poison = beat_head[MEM_DATA_W+:POISON_W];
  wire [MEM_DATA_W-1:0] head_data = beat_head[MEM_DATA_W-1:0];

  // Job register
  reg job_valid_q;
  reg job_local_q;
  reg job_quiet_q;
  reg job_kind_q;
  reg [MSHR_W-1:0] job_entry_q;
  reg job_half_q;
  reg [LINE_W-1:0] job_line_q;
  reg [WAY_W-1:0] job_way_q;
  reg [HALF_W-1:0] job_data_q;
  reg [POISON_W-1:0] job_poison_q;
  reg turn_q;
  reg err_valid_q;

  // An error job answers its readers without a data-array access. It is handed to
  // the answer slots in a cycle without a data-array return, which always wins.
  wire job_free = ~job_valid_q | (job_local_q ? (job_quiet_q | ~mrs_valid) : mop_ready);

  // A beat never waits for an answer slot, so that R is not held back by answers.
  // Without a free slot it loads quiet: the fill is written but answers nobody, and
  // its readers are answered later by a deferred-answer read. A quiet error job
  // only raises its event.
  wire head_valid = ~beat_empty;
  wire rw_can = rw_valid & ans_space;
  wire pick_head = head_valid & (~rw_can | ~turn_q);
  wire load = job_free & (head_valid | rw_can);

  assign beat_pop = load & pick_head;
  assign rw_ready = load & ~pick_head;

  assign ld_valid = load;
  assign ld_entry = pick_head ? head_entry : rw_entry;
  assign ld_half  = pick_head ? head_half : rw_half;
  assign ld_err   = pick_head ? head_err : rw_err;
  assign ld_quiet = pick_head & ~ans_space;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_local_q <= 1'b0;
      job_quiet_q <= 1'b0;
      turn_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      if (load) begin
        job_valid_q <= 1'b1;
        job_local_q <= ld_err;
        job_quiet_q <= ld_quiet;
      end else if (job_free) begin
        job_valid_q <= 1'b0;
      end
      if (load && head_valid && rw_can) begin
        turn_q <= ~turn_q;
      end
      err_valid_q <= load & pick_head & head_err;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      job_kind_q <= pick_head ? MOP_FILL : MOP_READ;
      job_entry_q <= ld_entry;
      job_half_q <= ld_half;
      job_line_q <= ent_line[ld_entry*LINE_W+:LINE_W];
      job_way_q <= ent_way[ld_entry*WAY_W+:WAY_W];
      job_data_q <= head_data;
      job_poison_q <= head_poison;
    end
  end

  // Kept-byte masks, one RAM per sector
  wire [128-1:0] keep_rdata;
  genvar gs;

  generate
    for (gs = 0; gs < 4; gs = gs + 1) begin : g_keep
      dsy_ram_1r1w #(
          .DEPTH(NUM_MSHRS),
          .WIDTH(32)
      ) u_keep (
          .clk(clk),
          .we(kp_we[gs]),
          .waddr(kp_entry),
          .wdata(kp_data[gs*32+:32]),
          .re(load & pick_head & ~head_err),
          .raddr(head_entry),
          .rdata(keep_rdata[gs*32+:32])
      );
    end
  endgenerate

  // Outputs
  assign mop_valid = job_valid_q & ~job_local_q;
  assign mop_kind = job_kind_q;
  assign mop_tag = job_entry_q;
  assign mop_set = job_line_q[SET_W-1:0];
  assign mop_way = job_way_q;
  assign mop_line = job_line_q;
  assign mop_half = job_half_q;
  assign mop_data = job_data_q;
  assign mop_poison = job_poison_q;
  assign mop_keep = job_half_q ? keep_rdata[127:64] : keep_rdata[63:0];

  assign loc_valid = job_valid_q & job_local_q & ~job_quiet_q & ~mrs_valid;
  assign loc_entry = job_entry_q;
  assign loc_half = job_half_q;

  assign err_valid = err_valid_q;
  assign err_addr = {job_line_q, job_half_q, 6'b0};

  // Buffer count and spare ID bits not needed here
  wire unused_count = &{1'b0, beat_count, head_id};

endmodule
